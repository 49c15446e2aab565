// ============================================================================
// bxb_regs_jobs.sv : descriptor fetch, validation, dispatch and completion
// ============================================================================

module bxb_regs_jobs
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter cfg_t        CFG          = CFG_DEFAULT,
    parameter int unsigned RESULT_PORTS = 2,
    parameter type         job_t        = bxb_pkg::job_t,
    parameter type         result_t     = bxb_pkg::result_t,
    parameter type         dma_cmd_t    = bxb_pkg::dma_cmd_t,
    parameter type         dma_rdata_t  = bxb_pkg::dma_rdata_t,
    parameter type         dma_wdata_t  = bxb_pkg::dma_wdata_t,
    parameter type         dma_wrsp_t   = bxb_pkg::dma_wrsp_t
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input logic       [RINGS-1:0] ring_enable,
    input logic       [     63:0] ring_base      [        RINGS],
    input ring_log2_t             ring_log2      [        RINGS],
    input ring_idx_t              ring_prod      [        RINGS],
    input logic       [RINGS-1:0] ring_clear,
    input logic       [     63:0] cq_base,
    input ring_log2_t             cq_log2,
    input ring_idx_t              cq_cons,
    input logic                   cq_clear,
    input offset_t                offset_table   [OFFSET_FIELDS][OFFSET_NM_MAX+1],
    input logic                   abort_req_valid,
    input logic                   abort_req_ring,
    input ring_idx_t              abort_req_slot,

    // Status
    output ring_idx_t             ring_cons      [RINGS],
    output logic      [RINGS-1:0] ring_active,
    output logic      [      2:0] in_flight,
    output logic                  idle,
    output ring_idx_t             cq_prod,
    output logic                  cq_full,
    output logic                  global_err,
    output logic                  cpl_event,
    output status_e               cpl_status,
    output logic                  cpl_error_event,

    // Code table
    output logic       [CODE_W-1:0] lookup_code,
    input  ct_lookup_t              lookup,
    output logic                    hold_valid,
    output logic       [CODE_W-1:0] hold_code,
    output logic                    hold_slot,
    output logic       [       1:0] release_valid,
    output logic       [CODE_W-1:0] release_code [2],
    output logic                    release_slot [2],

    // Descriptor reads
    output logic       desc_cmd_valid,
    input  logic       desc_cmd_ready,
    output dma_cmd_t   desc_cmd,
    input  logic       desc_data_valid,
    output logic       desc_data_ready,
    input  dma_rdata_t desc_data,

    // Completion record writes
    output logic       cpl_cmd_valid,
    input  logic       cpl_cmd_ready,
    output dma_cmd_t   cpl_cmd,
    output logic       cpl_data_valid,
    input  logic       cpl_data_ready,
    output dma_wdata_t cpl_data,
    input  logic       cpl_rsp_valid,
    output logic       cpl_rsp_ready,
    input  dma_wrsp_t  cpl_rsp,

    // Engines
    output logic                       job_valid,
    input  logic                       job_ready,
    output job_t                       job,
    input  logic    [RESULT_PORTS-1:0] result_valid,
    input  result_t                    result      [RESULT_PORTS],
    output logic                       abort_valid,
    output logic    [       SEQ_W-1:0] abort_seq
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned JOBS = CFG.jobs_max;
  localparam int unsigned IDX_W = $clog2(JOBS);
  localparam int unsigned SLOTS = 1 << RING_IDX_W;
  localparam int unsigned SPAN_W = SYMIDX_W + 8;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SEQ_W-1:0] seq_t;

  function automatic ring_idx_t ring_mask(input ring_log2_t log2);
    return ring_idx_t'((9'd1 << log2) - 9'd1);
  endfunction

  // ==========================================================================
  // Job table, one entry per sequence number modulo JOBS
  // ==========================================================================
  logic      [  JOBS-1:0] rob_live;
  logic      [  JOBS-1:0] rob_ring;
  ring_idx_t              rob_slot       [JOBS];
  seq_t                   rob_seq        [JOBS];
  logic      [      31:0] rob_tag        [JOBS];
  logic      [CODE_W-1:0] rob_code       [JOBS];
  logic      [  JOBS-1:0] rob_ct_slot;
  logic      [  JOBS-1:0] rob_hold;
  logic      [  JOBS-1:0] rob_crc_en;
  logic      [  JOBS-1:0] rob_harq_out;
  logic      [  JOBS-1:0] rob_aborted;
  logic      [  JOBS-1:0] rob_dispatched;
  logic      [  JOBS-1:0] rob_done;
  logic      [  JOBS-1:0] rob_abort_sent;
  status_e                rob_status     [JOBS];
  logic      [ITER_W-1:0] rob_iters      [JOBS];
  logic      [  JOBS-1:0] rob_crc_ok;
  logic      [  JOBS-1:0] rob_soft_full;

  seq_t                   seq_alloc;
  seq_t                   seq_recv;
  seq_t                   seq_retire;

  assign in_flight = 3'(seq_alloc - seq_retire);

  // ==========================================================================
  // Fetch
  // ==========================================================================
  ring_idx_t             fetch_idx       [RINGS];
  logic      [SLOTS-1:0] abort_mask      [RINGS];
  logic      [RINGS-1:0] ring_pending;
  logic                  alloc;
  logic                  alloc_ring;
  ring_idx_t             alloc_slot;
  idx_t                  alloc_idx;
  logic                  alloc_abort_now;

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_pending
    assign ring_pending[ring] = ring_enable[ring] && (fetch_idx[ring] != ring_prod[ring]);
    assign ring_active[ring]  = (fetch_idx[ring] != ring_cons[ring]);
  end

  assign alloc      = (ring_pending != '0) && (32'(in_flight) < JOBS)
                   && (!desc_cmd_valid || desc_cmd_ready);
  assign alloc_ring = !ring_pending[0];
  assign alloc_slot = fetch_idx[alloc_ring];
  assign alloc_idx = idx_t'(seq_alloc);
  assign idle = (in_flight == '0) && (ring_pending == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_cmd_valid <= 1'b0;
      desc_cmd       <= '0;
      seq_alloc      <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        fetch_idx[ring] <= '0;
      end
    end else begin
      if (desc_cmd_ready) begin
        desc_cmd_valid <= 1'b0;
      end
      if (alloc) begin
        desc_cmd_valid        <= 1'b1;
        desc_cmd.addr         <= ring_base[alloc_ring] + {50'd0, alloc_slot, 6'd0};
        desc_cmd.beats        <= DMA_BEATS_W'(DESC_BEATS);
        seq_alloc             <= seq_alloc + 1'b1;
        fetch_idx[alloc_ring] <= (alloc_slot + 1'b1) & ring_mask(ring_log2[alloc_ring]);
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          fetch_idx[ring] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Descriptor assembly
  // ==========================================================================
  logic  [           1:0] beat_count;
  logic  [AXI_DATA_W-1:0] beat_buffer[DESC_BEATS-1];
  logic                   beat_error;
  logic                   desc_last;

  logic                   v1_valid;
  seq_t                   v1_seq;
  desc_t                  v1_desc;
  logic                   v1_err;

  assign desc_data_ready = 1'b1;
  assign desc_last       = desc_data_valid && (beat_count == 2'(DESC_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
      beat_error <= 1'b0;
      seq_recv   <= '0;
      v1_valid   <= 1'b0;
      v1_seq     <= '0;
      v1_desc    <= '0;
      v1_err     <= 1'b0;
      for (int beat = 0; beat < DESC_BEATS - 1; beat++) begin
        beat_buffer[beat] <= '0;
      end
    end else begin
      v1_valid <= desc_last;
      if (desc_data_valid) begin
        beat_count <= beat_count + 1'b1;
        beat_error <= beat_error || desc_data.err;
        if (!desc_last) begin
          beat_buffer[beat_count] <= desc_data.data;
        end
      end
      if (desc_last) begin
        beat_error <= 1'b0;
        seq_recv   <= seq_recv + 1'b1;
        v1_seq     <= seq_recv;
        v1_desc    <= desc_t'({desc_data.data, beat_buffer[2], beat_buffer[1], beat_buffer[0]});
        v1_err     <= beat_error || desc_data.err;
      end
    end
  end

  // ==========================================================================
  // Validation step 1 and code lookup
  // ==========================================================================
  idx_t                 v1_idx;
  logic                 v1_step1;
  logic                 v1_hold;
  logic    [SPAN_W-1:0] v1_punct_end;
  logic    [SPAN_W-1:0] v1_short_end;
  logic    [SPAN_W-1:0] v1_removed;
  offset_t              v1_offset;

  assign v1_idx = idx_t'(v1_seq);
  assign lookup_code = CODE_W'(v1_desc.code);
  assign v1_step1    = (v1_desc.job_type == DESC_TYPE_DECODE)
                    && (v1_desc.code[7:CODE_W] == '0)
                    && (v1_desc.nm >= 8'd4) && (v1_desc.nm <= 8'(CFG.nm_max))
                    && (v1_desc.iter_max >= 8'd1) && (v1_desc.iter_max <= 8'(CFG.iter_max))
                    && (v1_desc.llr_addr[3:0] == '0)
                    && (v1_desc.dec_addr[3:0] == '0)
                    && (!v1_desc.harq_in || (v1_desc.soft_in_addr[3:0] == '0))
                    && (!v1_desc.harq_out || (v1_desc.soft_out_addr[3:0] == '0));
  assign v1_hold = v1_valid && !v1_err && v1_step1 && lookup.valid && !rob_aborted[v1_idx];
  assign v1_punct_end = SPAN_W'(v1_desc.punct_start) + SPAN_W'(v1_desc.punct_len);
  assign v1_short_end = SPAN_W'(v1_desc.short_start) + SPAN_W'(v1_desc.short_len);
  assign v1_removed = SPAN_W'(v1_desc.punct_len) + SPAN_W'(v1_desc.short_len);

  always_comb begin
    v1_offset = '0;
    if ((v1_desc.nm <= 8'(OFFSET_NM_MAX)) && (lookup.info.field != 2'd3)) begin
      v1_offset = offset_table[lookup.info.field][v1_desc.nm[5:0]];
    end
  end

  assign hold_valid = v1_hold;
  assign hold_code  = lookup_code;
  assign hold_slot  = lookup.slot;

  logic                    v2_valid;
  seq_t                    v2_seq;
  // Reserved bytes and the fields of step 1 are not looked at again
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                   v2_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    v2_err;
  logic                    v2_step1;
  logic                    v2_held;
  ct_lookup_t              v2_lookup;
  offset_t                 v2_offset;
  logic       [SPAN_W-1:0] v2_punct_end;
  logic       [SPAN_W-1:0] v2_short_end;
  logic       [SPAN_W-1:0] v2_removed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_valid     <= 1'b0;
      v2_seq       <= '0;
      v2_desc      <= '0;
      v2_err       <= 1'b0;
      v2_step1     <= 1'b0;
      v2_held      <= 1'b0;
      v2_lookup    <= '0;
      v2_offset    <= '0;
      v2_punct_end <= '0;
      v2_short_end <= '0;
      v2_removed   <= '0;
    end else begin
      v2_valid <= v1_valid;
      if (v1_valid) begin
        v2_seq       <= v1_seq;
        v2_desc      <= v1_desc;
        v2_err       <= v1_err;
        v2_step1     <= v1_step1;
        v2_held      <= v1_hold;
        v2_lookup    <= lookup;
        v2_offset    <= v1_offset;
        v2_punct_end <= v1_punct_end;
        v2_short_end <= v1_short_end;
        v2_removed   <= v1_removed;
      end
    end
  end

  // ==========================================================================
  // Validation step 3 and status
  // ==========================================================================
  idx_t                 v2_idx;
  logic                 v2_nm_ok;
  logic                 v2_punct_ok;
  logic                 v2_short_ok;
  logic                 v2_overlap;
  logic    [  SPAN_W:0] v2_tx_syms;
  logic    [SPAN_W+3:0] v2_tx_bits;
  logic                 v2_llr_ok;
  logic                 v2_step3;
  logic                 v2_to_engine;
  status_e              v2_status;

  assign v2_idx = idx_t'(v2_seq);
  assign v2_nm_ok = (v2_lookup.info.field != GF16) || (v2_desc.nm <= 8'd16);
  assign v2_punct_ok = (v2_desc.punct_len == '0) || (v2_punct_end <= SPAN_W'(v2_lookup.n_sym));
  assign v2_short_ok = (v2_desc.short_len == '0) || (v2_short_end <= SPAN_W'(v2_lookup.k_sym));
  assign v2_overlap  = (v2_desc.punct_len != '0) && (v2_desc.short_len != '0)
                    && (SPAN_W'(v2_desc.punct_start) < v2_short_end)
                    && (SPAN_W'(v2_desc.short_start) < v2_punct_end);
  assign v2_tx_syms = (SPAN_W + 1)'(v2_lookup.n_sym) - (SPAN_W + 1)'(v2_removed);

  always_comb begin
    case (v2_lookup.info.field)
      GF16:    v2_tx_bits = (SPAN_W + 4)'(v2_tx_syms) << 2;
      GF64:    v2_tx_bits = ((SPAN_W + 4)'(v2_tx_syms) << 2) + ((SPAN_W + 4)'(v2_tx_syms) << 1);
      default: v2_tx_bits = (SPAN_W + 4)'(v2_tx_syms) << 3;
    endcase
  end

  assign v2_llr_ok = !v2_tx_syms[SPAN_W] && (32'(v2_tx_bits) == v2_desc.llr_len);
  assign v2_step3  = v2_nm_ok && v2_punct_ok && v2_short_ok && !v2_overlap && v2_llr_ok;

  always_comb begin
    v2_to_engine = 1'b0;
    if (v2_err) begin
      v2_status = ST_DESC_ERR;
    end else if (rob_aborted[v2_idx]) begin
      v2_status = ST_ABORTED;
    end else if (!v2_step1) begin
      v2_status = ST_INVALID;
    end else if (!v2_lookup.valid) begin
      v2_status = ST_BAD_CODE;
    end else if (!v2_step3) begin
      v2_status = ST_INVALID;
    end else begin
      v2_status    = ST_OK;
      v2_to_engine = 1'b1;
    end
  end

  job_t v2_job;

  always_comb begin
    v2_job = '0;
    v2_job.seq = v2_seq;
    v2_job.code = CODE_W'(v2_desc.code);
    v2_job.slot = v2_lookup.slot;
    v2_job.info = v2_lookup.info;
    v2_job.nm = NM_W'(v2_desc.nm);
    v2_job.offset = v2_offset;
    v2_job.iters = ITER_W'(v2_desc.iter_max);
    v2_job.flags = '{
        early_stop: v2_desc.early_stop,
        crc_check: v2_desc.crc_en,
        harq_in: v2_desc.harq_in,
        harq_out: v2_desc.harq_out
    };
    v2_job.llr_addr = v2_desc.llr_addr;
    v2_job.soft_in_addr = v2_desc.soft_in_addr;
    v2_job.soft_out_addr = v2_desc.soft_out_addr;
    v2_job.dec_addr = v2_desc.dec_addr;
    v2_job.punct_start = SYMIDX_W'(v2_desc.punct_start);
    v2_job.punct_len = SYMIDX_W'(v2_desc.punct_len);
    v2_job.short_start = SYMIDX_W'(v2_desc.short_start);
    v2_job.short_len = SYMIDX_W'(v2_desc.short_len);
  end

  // A job that fails step 3 gives back the hold it took at step 2
  logic v2_release;

  assign v2_release = v2_valid && v2_held && !v2_step3;

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  logic fifo_in_ready;
  logic head_valid;
  job_t head_job;
  idx_t head_idx;
  logic head_pop;
  logic head_drop;
  logic presenting;
  logic harq_hazard;
  // The job table bounds the queue, so its fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(JOBS+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bxb_fifo #(
      .T    (job_t),
      .DEPTH(JOBS)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (v2_valid && v2_to_engine),
      .in_ready (fifo_in_ready),
      .in_data  (v2_job),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_job),
      .count    (fifo_count)
  );

  assign head_idx = idx_t'(head_job.seq);
  assign harq_hazard = ((rob_live & rob_dispatched & rob_harq_out & ~rob_done) != '0);
  assign head_drop = head_valid && !presenting && rob_aborted[head_idx];
  assign job_valid   = head_valid && (presenting
                    || (!rob_aborted[head_idx] && !(head_job.flags.harq_in && harq_hazard)));
  assign job = head_job;
  assign head_pop = head_drop || (job_valid && job_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presenting <= 1'b0;
    end else begin
      presenting <= job_valid && !job_ready;
    end
  end

  // ==========================================================================
  // Aborts
  // ==========================================================================
  logic                 abort_q;
  logic                 abort_ring_q;
  ring_idx_t            abort_slot_q;
  logic      [JOBS-1:0] abort_match;
  logic      [JOBS-1:0] result_hit;
  logic                 abort_in_ring;
  logic                 abort_to_mask;
  ring_idx_t            abort_offset;
  ring_idx_t            abort_count;
  ring_idx_t            abort_ring_mask;
  logic      [JOBS-1:0] abort_pending;
  logic                 abort_pick_found;
  idx_t                 abort_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q      <= 1'b0;
      abort_ring_q <= 1'b0;
      abort_slot_q <= '0;
    end else begin
      abort_q <= abort_req_valid;
      if (abort_req_valid) begin
        abort_ring_q <= abort_req_ring;
        abort_slot_q <= abort_req_slot;
      end
    end
  end

  always_comb begin
    result_hit = '0;
    for (int port = 0; port < RESULT_PORTS; port++) begin
      if (result_valid[port]) begin
        result_hit[idx_t'(result[port].seq)] = 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < JOBS; entry++) begin : g_abort_match
    assign abort_match[entry] = abort_q && rob_live[entry] && !rob_done[entry]
                             && !result_hit[entry]
                             && (rob_ring[entry] == abort_ring_q)
                             && (rob_slot[entry] == abort_slot_q);
  end

  assign abort_ring_mask = ring_mask(ring_log2[abort_ring_q]);
  assign abort_offset = (abort_slot_q - fetch_idx[abort_ring_q]) & abort_ring_mask;
  assign abort_count = (ring_prod[abort_ring_q] - fetch_idx[abort_ring_q]) & abort_ring_mask;
  assign abort_in_ring = ((abort_slot_q & ~abort_ring_mask) == '0) && (abort_offset < abort_count);
  assign alloc_abort_now = abort_q && alloc && (alloc_ring == abort_ring_q)
                        && (alloc_slot == abort_slot_q);
  assign abort_to_mask = abort_q && (abort_match == '0) && abort_in_ring && !alloc_abort_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        abort_mask[ring] <= '0;
      end
    end else begin
      if (alloc) begin
        abort_mask[alloc_ring][alloc_slot] <= 1'b0;
      end
      if (abort_to_mask) begin
        abort_mask[abort_ring_q][abort_slot_q] <= 1'b1;
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          abort_mask[ring] <= '0;
        end
      end
    end
  end

  assign abort_pending = rob_live & rob_aborted & rob_dispatched & ~rob_done & ~rob_abort_sent;

  always_comb begin
    abort_pick_found = 1'b0;
    abort_pick       = '0;
    for (int entry = JOBS - 1; entry >= 0; entry--) begin
      if (abort_pending[entry]) begin
        abort_pick_found = 1'b1;
        abort_pick       = idx_t'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid <= 1'b0;
      abort_seq   <= '0;
    end else begin
      abort_valid <= abort_pick_found;
      if (abort_pick_found) begin
        abort_seq <= rob_seq[abort_pick];
      end
    end
  end

  // ==========================================================================
  // Completion writer
  // ==========================================================================
  typedef enum logic [1:0] {
    CPL_IDLE,
    CPL_SEND,
    CPL_WAIT
  } cpl_state_e;

  cpl_state_e cpl_state;
  idx_t       retire_idx;
  logic       retire_go;
  logic       cpl_ok;
  logic       cq_phase;
  ring_idx_t  cq_mask;
  cpl_t       record;

  assign retire_idx = idx_t'(seq_retire);
  assign cq_mask = ring_mask(cq_log2);
  assign cq_full = (((cq_prod + 1'b1) & cq_mask) == cq_cons);
  assign retire_go     = (cpl_state == CPL_IDLE) && !global_err && !cq_full
                      && rob_live[retire_idx] && rob_done[retire_idx];
  assign cpl_rsp_ready = 1'b1;
  assign cpl_ok = cpl_rsp_valid && (cpl_state == CPL_WAIT) && !cpl_rsp.err;

  always_comb begin
    record = '0;
    record.tag = rob_tag[retire_idx];
    record.status = 8'(rob_status[retire_idx]);
    record.iterations = 8'(rob_iters[retire_idx]);
    record.crc_checked   = rob_crc_en[retire_idx]
                        && ((rob_status[retire_idx] == ST_OK)
                         || (rob_status[retire_idx] == ST_DECODE_FAIL)
                         || (rob_status[retire_idx] == ST_CRC_FAIL));
    record.crc_ok = record.crc_checked && rob_crc_ok[retire_idx];
    record.soft_out_full = rob_soft_full[retire_idx];
    record.ring = 8'(rob_ring[retire_idx]);
    record.slot = 16'(rob_slot[retire_idx]);
    record.seq = 16'(rob_seq[retire_idx]);
    record.phase = cq_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_state       <= CPL_IDLE;
      cpl_cmd_valid   <= 1'b0;
      cpl_cmd         <= '0;
      cpl_data_valid  <= 1'b0;
      cpl_data        <= '0;
      cq_prod         <= '0;
      cq_phase        <= 1'b1;
      global_err      <= 1'b0;
      seq_retire      <= '0;
      cpl_event       <= 1'b0;
      cpl_status      <= ST_OK;
      cpl_error_event <= 1'b0;
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_cons[ring] <= '0;
      end
    end else begin
      cpl_event       <= cpl_ok;
      cpl_error_event <= 1'b0;
      if (cpl_cmd_ready) begin
        cpl_cmd_valid <= 1'b0;
      end
      if (cpl_data_ready) begin
        cpl_data_valid <= 1'b0;
      end

      case (cpl_state)
        CPL_IDLE: begin
          if (retire_go) begin
            cpl_cmd_valid  <= 1'b1;
            cpl_cmd.addr   <= cq_base + {52'd0, cq_prod, 4'd0};
            cpl_cmd.beats  <= DMA_BEATS_W'(1);
            cpl_data_valid <= 1'b1;
            cpl_data.data  <= record;
            cpl_data.last  <= 1'b1;
            cpl_status     <= rob_status[retire_idx];
            cpl_state      <= CPL_SEND;
          end
        end

        CPL_SEND: begin
          if ((!cpl_cmd_valid || cpl_cmd_ready) && (!cpl_data_valid || cpl_data_ready)) begin
            cpl_state <= CPL_WAIT;
          end
        end

        default: begin
          if (cpl_rsp_valid) begin
            cpl_state <= CPL_IDLE;
            if (cpl_rsp.err) begin
              global_err      <= 1'b1;
              cpl_error_event <= 1'b1;
            end else begin
              seq_retire <= seq_retire + 1'b1;
              cq_prod    <= (cq_prod + 1'b1) & cq_mask;
              if (((cq_prod + 1'b1) & cq_mask) == '0) begin
                cq_phase <= !cq_phase;
              end
              ring_cons[rob_ring[retire_idx]] <=
                  (ring_cons[rob_ring[retire_idx]] + 1'b1) & ring_mask(
                  ring_log2[rob_ring[retire_idx]]
              );
            end
          end
        end
      endcase

      if (cq_clear) begin
        cq_prod  <= '0;
        cq_phase <= 1'b1;
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          ring_cons[ring] <= '0;
        end
      end
    end
  end

  assign release_valid[0] = cpl_ok && rob_hold[retire_idx];
  assign release_code[0]  = rob_code[retire_idx];
  assign release_slot[0]  = rob_ct_slot[retire_idx];
  assign release_valid[1] = v2_release;
  assign release_code[1]  = CODE_W'(v2_desc.code);
  assign release_slot[1]  = v2_lookup.slot;

  // ==========================================================================
  // Job table updates
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_live       <= '0;
      rob_ring       <= '0;
      rob_ct_slot    <= '0;
      rob_hold       <= '0;
      rob_crc_en     <= '0;
      rob_harq_out   <= '0;
      rob_aborted    <= '0;
      rob_dispatched <= '0;
      rob_done       <= '0;
      rob_abort_sent <= '0;
      rob_crc_ok     <= '0;
      rob_soft_full  <= '0;
      for (int entry = 0; entry < JOBS; entry++) begin
        rob_slot[entry]   <= '0;
        rob_seq[entry]    <= '0;
        rob_tag[entry]    <= '0;
        rob_code[entry]   <= '0;
        rob_status[entry] <= ST_OK;
        rob_iters[entry]  <= '0;
      end
    end else begin
      // Allocation at fetch
      if (alloc) begin
        rob_live[alloc_idx]       <= 1'b1;
        rob_ring[alloc_idx]       <= alloc_ring;
        rob_slot[alloc_idx]       <= alloc_slot;
        rob_seq[alloc_idx]        <= seq_alloc;
        rob_tag[alloc_idx]        <= '0;
        rob_code[alloc_idx]       <= '0;
        rob_ct_slot[alloc_idx]    <= 1'b0;
        rob_hold[alloc_idx]       <= 1'b0;
        rob_crc_en[alloc_idx]     <= 1'b0;
        rob_harq_out[alloc_idx]   <= 1'b0;
        rob_aborted[alloc_idx]    <= abort_mask[alloc_ring][alloc_slot] || alloc_abort_now;
        rob_dispatched[alloc_idx] <= 1'b0;
        rob_done[alloc_idx]       <= 1'b0;
        rob_abort_sent[alloc_idx] <= 1'b0;
        rob_status[alloc_idx]     <= ST_OK;
        rob_iters[alloc_idx]      <= '0;
        rob_crc_ok[alloc_idx]     <= 1'b0;
        rob_soft_full[alloc_idx]  <= 1'b0;
      end

      // Validation result
      if (v2_valid) begin
        rob_tag[v2_idx]      <= v2_err ? '0 : v2_desc.tag;
        rob_code[v2_idx]     <= CODE_W'(v2_desc.code);
        rob_ct_slot[v2_idx]  <= v2_lookup.slot;
        rob_hold[v2_idx]     <= v2_held && v2_step3;
        rob_crc_en[v2_idx]   <= v2_desc.crc_en;
        rob_harq_out[v2_idx] <= v2_desc.harq_out;
        if (!v2_to_engine) begin
          rob_done[v2_idx]   <= 1'b1;
          rob_status[v2_idx] <= v2_status;
        end
      end

      // Dispatch
      if (head_drop) begin
        rob_done[head_idx]   <= 1'b1;
        rob_status[head_idx] <= ST_ABORTED;
      end
      if (job_valid && job_ready) begin
        rob_dispatched[head_idx] <= 1'b1;
      end

      // Aborts
      for (int entry = 0; entry < JOBS; entry++) begin
        if (abort_match[entry]) begin
          rob_aborted[entry] <= 1'b1;
        end
      end
      if (abort_pick_found) begin
        rob_abort_sent[abort_pick] <= 1'b1;
      end

      // Results
      for (int port = 0; port < RESULT_PORTS; port++) begin
        if (result_valid[port]) begin
          rob_done[idx_t'(result[port].seq)]      <= 1'b1;
          rob_status[idx_t'(result[port].seq)]    <= result[port].status;
          rob_iters[idx_t'(result[port].seq)]     <= result[port].iters;
          rob_crc_ok[idx_t'(result[port].seq)]    <= result[port].crc_ok;
          rob_soft_full[idx_t'(result[port].seq)] <= result[port].soft_written;
        end
      end

      // Retirement
      if (cpl_ok) begin
        rob_live[retire_idx] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) <= JOBS)
  else $error("bxb_regs_jobs: more jobs in flight than entries");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !rob_live[alloc_idx])
  else $error("bxb_regs_jobs: allocation of a live entry");

  a_desc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_data_valid |-> (desc_data.last == desc_last))
  else $error("bxb_regs_jobs: descriptor burst length mismatch");

  a_desc_expected :
  assert property (@(posedge clk) disable iff (!rst_n) desc_data_valid |-> (seq_recv != seq_alloc))
  else $error("bxb_regs_jobs: descriptor data without a read");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) (v2_valid && v2_to_engine) |-> fifo_in_ready)
  else $error("bxb_regs_jobs: job queue overflow");

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_valid && !job_ready) |=> (job_valid && $stable(
      job
  )))
  else $error("bxb_regs_jobs: job changed while waiting");

  a_desc_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (desc_cmd_valid && !desc_cmd_ready) |=> (desc_cmd_valid && $stable(
      desc_cmd
  )))
  else $error("bxb_regs_jobs: descriptor read changed while waiting");

  a_cpl_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cpl_cmd_valid && !cpl_cmd_ready) |=> (cpl_cmd_valid && $stable(
      cpl_cmd
  )))
  else $error("bxb_regs_jobs: record write changed while waiting");

  a_cpl_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_rsp_valid |-> (cpl_state == CPL_WAIT))
  else $error("bxb_regs_jobs: write response without a record");

  for (genvar port = 0; port < RESULT_PORTS; port++) begin : g_result_check
    a_result_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
                     result_valid[port]
                     |-> (rob_live[idx_t'(result[port].seq)]
                          && rob_dispatched[idx_t'(result[port].seq)]
                          && !rob_done[idx_t'(result[port].seq)]
                          && (rob_seq[idx_t'(result[port].seq)] == result[port].seq)))
    else $error("bxb_regs_jobs: result for a job not in an engine");
  end

  a_in_order_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_ok |-> (rob_seq[retire_idx] == seq_retire))
  else $error("bxb_regs_jobs: retirement out of order");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
