// ============================================================================
// bxb_regs_jobs.sv : job table, dispatch and aborts
// ============================================================================

module bxb_regs_jobs
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter cfg_t        CFG          = CFG_DEFAULT,
    parameter int unsigned RESULT_PORTS = 2,
    parameter type         job_t        = bxb_pkg::job_t,
    parameter type         result_t     = bxb_pkg::result_t,
    parameter type         enc_job_t    = bxb_pkg::enc_job_t,
    parameter type         enc_result_t = bxb_pkg::enc_result_t,
    parameter type         dma_cmd_t    = bxb_pkg::dma_cmd_t,
    parameter type         dma_rdata_t  = bxb_pkg::dma_rdata_t,
    parameter type         dma_wdata_t  = bxb_pkg::dma_wdata_t,
    parameter type         dma_wrsp_t   = bxb_pkg::dma_wrsp_t
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input logic       [RINGS-1:0] ring_enable,
    input logic       [     63:0] ring_base      [       RINGS],
    input ring_log2_t             ring_log2      [       RINGS],
    input ring_idx_t              ring_prod      [       RINGS],
    input logic       [RINGS-1:0] ring_clear,
    input logic       [     63:0] cq_base,
    input ring_log2_t             cq_log2,
    input ring_idx_t              cq_cons,
    input logic                   cq_clear,
    input offset_t                offset_table   [OFFSET_BANKS][OFFSET_FIELDS][OFFSET_NM_MAX+1],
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
    output logic    [       SEQ_W-1:0] abort_seq,

    // Encoder
    output logic        enc_job_valid,
    input  logic        enc_job_ready,
    output enc_job_t    enc_job,
    output logic        enc_job_aborted,
    input  logic        enc_result_valid,
    output logic        enc_result_ready,
    input  enc_result_t enc_result
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned JOBS = CFG.jobs_max;
  localparam int unsigned IDX_W = $clog2(JOBS);
  localparam int unsigned SLOTS = 1 << RING_IDX_W;
  localparam int unsigned PORTS_ALL = RESULT_PORTS + 1;
  localparam int unsigned PORT_ENC = RESULT_PORTS;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SEQ_W-1:0] seq_t;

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
  seq_t                   seq_retire;

  assign in_flight = 3'(seq_alloc - seq_retire);

  // ==========================================================================
  // Fetch and descriptor assembly
  // ==========================================================================
  ring_idx_t             fetch_idx       [RINGS];
  logic      [SLOTS-1:0] abort_mask      [RINGS];
  logic      [RINGS-1:0] ring_pending;
  logic                  alloc;
  logic                  alloc_ring;
  ring_idx_t             alloc_slot;
  idx_t                  alloc_idx;
  logic                  alloc_abort_now;
  logic                  room;

  logic                  v1_valid;
  seq_t                  v1_seq;
  desc_t                 v1_desc;
  logic                  v1_err;

  assign room = (32'(in_flight) < JOBS);

  bxb_regs_fetch #(
      .dma_cmd_t  (dma_cmd_t),
      .dma_rdata_t(dma_rdata_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_enable    (ring_enable),
      .ring_base      (ring_base),
      .ring_log2      (ring_log2),
      .ring_prod      (ring_prod),
      .ring_clear     (ring_clear),
      .room           (room),
      .fetch_idx      (fetch_idx),
      .ring_pending   (ring_pending),
      .alloc          (alloc),
      .alloc_ring     (alloc_ring),
      .alloc_slot     (alloc_slot),
      .seq_alloc      (seq_alloc),
      .desc_cmd_valid (desc_cmd_valid),
      .desc_cmd_ready (desc_cmd_ready),
      .desc_cmd       (desc_cmd),
      .desc_data_valid(desc_data_valid),
      .desc_data_ready(desc_data_ready),
      .desc_data      (desc_data),
      .out_valid      (v1_valid),
      .out_seq        (v1_seq),
      .out_desc       (v1_desc),
      .out_err        (v1_err)
  );

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_active
    assign ring_active[ring] = (fetch_idx[ring] != ring_cons[ring]);
  end

  assign alloc_idx = idx_t'(seq_alloc);
  assign idle = (in_flight == '0) && (ring_pending == '0);

  // ==========================================================================
  // Validation and code lookup
  // ==========================================================================
  logic                 v2_valid;
  logic                 v2_to_engine;
  logic                 v2_encode;
  status_e              v2_status;
  job_t                 v2_job;
  logic    [      31:0] v2_tag;
  logic                 v2_held;
  logic    [CODE_W-1:0] v2_code;
  logic                 v2_slot;
  logic                 v2_crc_en;
  logic                 v2_harq_out;
  idx_t                 v2_idx;

  bxb_regs_check #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (v1_valid),
      .in_seq       (v1_seq),
      .in_desc      (v1_desc),
      .in_err       (v1_err),
      .aborted      (rob_aborted),
      .offset_table (offset_table),
      .lookup_code  (lookup_code),
      .lookup       (lookup),
      .hold_valid   (hold_valid),
      .hold_code    (hold_code),
      .hold_slot    (hold_slot),
      .release_valid(release_valid[1]),
      .release_code (release_code[1]),
      .release_slot (release_slot[1]),
      .out_valid    (v2_valid),
      .out_to_engine(v2_to_engine),
      .out_encode   (v2_encode),
      .out_status   (v2_status),
      .out_job      (v2_job),
      .out_tag      (v2_tag),
      .out_held     (v2_held),
      .out_code     (v2_code),
      .out_slot     (v2_slot),
      .out_crc_en   (v2_crc_en),
      .out_harq_out (v2_harq_out)
  );

  assign v2_idx = idx_t'(v2_job.seq);

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  // An encode job travels in the fields of a decode job, with the information
  // address in llr_addr and the codeword address in dec_addr as in the descriptor.
  typedef struct packed {
    logic encode;
    job_t job;
  } queue_t;

  queue_t queue_in;
  queue_t queue_head;
  logic fifo_in_ready;
  logic head_valid;
  logic head_encode;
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

  assign queue_in.encode = v2_encode;
  assign queue_in.job    = v2_job;

  bxb_fifo #(
      .T    (queue_t),
      .DEPTH(JOBS)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (v2_valid && v2_to_engine),
      .in_ready (fifo_in_ready),
      .in_data  (queue_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (queue_head),
      .count    (fifo_count)
  );

  assign head_encode = queue_head.encode;
  assign head_job = queue_head.job;
  assign head_idx = idx_t'(head_job.seq);
  assign harq_hazard = ((rob_live & rob_dispatched & rob_harq_out & ~rob_done) != '0);
  assign head_drop = head_valid && !presenting && rob_aborted[head_idx];

  // The head waits for its own engine
  assign job_valid   = head_valid && !head_encode && (presenting
                    || (!rob_aborted[head_idx] && !(head_job.flags.harq_in && harq_hazard)));
  assign job = head_job;
  assign enc_job_valid = head_valid && head_encode && (presenting || !rob_aborted[head_idx]);
  assign head_pop = head_drop || (job_valid && job_ready) || (enc_job_valid && enc_job_ready);

  always_comb begin
    enc_job           = '0;
    enc_job.seq       = head_job.seq;
    enc_job.code      = head_job.code;
    enc_job.slot      = head_job.slot;
    enc_job.info      = head_job.info;
    enc_job.info_addr = head_job.llr_addr;
    enc_job.cw_addr   = head_job.dec_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presenting <= 1'b0;
    end else begin
      presenting <= (job_valid && !job_ready) || (enc_job_valid && !enc_job_ready);
    end
  end

  // ==========================================================================
  // Results of both engines
  // ==========================================================================
  logic    [PORTS_ALL-1:0] any_valid;
  result_t                 any_result[PORTS_ALL];

  assign enc_result_ready = 1'b1;

  always_comb begin
    any_valid = {enc_result_valid, result_valid};
    for (int port = 0; port < RESULT_PORTS; port++) begin
      any_result[port] = result[port];
    end
    any_result[PORT_ENC]        = '0;
    any_result[PORT_ENC].seq    = enc_result.seq;
    any_result[PORT_ENC].status = enc_result.status;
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
  logic      [JOBS-1:0] abort_offered;
  logic                 abort_pick_found;
  idx_t                 abort_pick;
  logic                 head_abort_now;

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
    for (int port = 0; port < PORTS_ALL; port++) begin
      if (any_valid[port]) begin
        result_hit[idx_t'(any_result[port].seq)] = 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < JOBS; entry++) begin : g_abort_match
    assign abort_match[entry] = abort_q && rob_live[entry] && !rob_done[entry]
                             && !result_hit[entry]
                             && (rob_ring[entry] == abort_ring_q)
                             && (rob_slot[entry] == abort_slot_q);
  end

  // An offered encode job cannot be withdrawn, and the encoder issues its
  // read in the cycle after the take, before a sent abort would arrive. The
  // abort therefore goes with the offer, including the compare of the take
  // cycle, which marks the job aborted only at the take edge.
  assign head_abort_now  = abort_q && (rob_ring[head_idx] == abort_ring_q)
                        && (rob_slot[head_idx] == abort_slot_q);
  assign enc_job_aborted = rob_aborted[head_idx] || head_abort_now;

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

  // A decode job aborted while it is offered is still handed over, so its
  // abort is sent before the take and the load stage keeps it for the job.
  always_comb begin
    abort_offered           = '0;
    abort_offered[head_idx] = presenting && !head_encode;
  end

  assign abort_pending = rob_live & rob_aborted & (rob_dispatched | abort_offered)
                       & ~rob_done & ~rob_abort_sent;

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
  idx_t retire_idx;
  logic retire_ready;
  logic cpl_ok;

  assign retire_idx   = idx_t'(seq_retire);
  assign retire_ready = rob_live[retire_idx] && rob_done[retire_idx];

  bxb_regs_cpl #(
      .dma_cmd_t  (dma_cmd_t),
      .dma_wdata_t(dma_wdata_t),
      .dma_wrsp_t (dma_wrsp_t)
  ) u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_log2       (ring_log2),
      .ring_clear      (ring_clear),
      .cq_base         (cq_base),
      .cq_log2         (cq_log2),
      .cq_cons         (cq_cons),
      .cq_clear        (cq_clear),
      .seq_retire      (seq_retire),
      .retire_ready    (retire_ready),
      .retire_ring     (rob_ring[retire_idx]),
      .retire_slot     (rob_slot[retire_idx]),
      .retire_seq      (rob_seq[retire_idx]),
      .retire_tag      (rob_tag[retire_idx]),
      .retire_status   (rob_status[retire_idx]),
      .retire_iters    (rob_iters[retire_idx]),
      .retire_crc_en   (rob_crc_en[retire_idx]),
      .retire_crc_ok   (rob_crc_ok[retire_idx]),
      .retire_soft_full(rob_soft_full[retire_idx]),
      .retired         (cpl_ok),
      .ring_cons       (ring_cons),
      .cq_prod         (cq_prod),
      .cq_full         (cq_full),
      .global_err      (global_err),
      .cpl_event       (cpl_event),
      .cpl_status      (cpl_status),
      .cpl_error_event (cpl_error_event),
      .cpl_cmd_valid   (cpl_cmd_valid),
      .cpl_cmd_ready   (cpl_cmd_ready),
      .cpl_cmd         (cpl_cmd),
      .cpl_data_valid  (cpl_data_valid),
      .cpl_data_ready  (cpl_data_ready),
      .cpl_data        (cpl_data),
      .cpl_rsp_valid   (cpl_rsp_valid),
      .cpl_rsp_ready   (cpl_rsp_ready),
      .cpl_rsp         (cpl_rsp)
  );

  assign release_valid[0] = cpl_ok && rob_hold[retire_idx];
  assign release_code[0]  = rob_code[retire_idx];
  assign release_slot[0]  = rob_ct_slot[retire_idx];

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
    end else begin
      // Allocation at fetch
      if (alloc) begin
        rob_live[alloc_idx]       <= 1'b1;
        rob_ring[alloc_idx]       <= alloc_ring;
        rob_ct_slot[alloc_idx]    <= 1'b0;
        rob_hold[alloc_idx]       <= 1'b0;
        rob_crc_en[alloc_idx]     <= 1'b0;
        rob_harq_out[alloc_idx]   <= 1'b0;
        rob_aborted[alloc_idx]    <= abort_mask[alloc_ring][alloc_slot] || alloc_abort_now;
        rob_dispatched[alloc_idx] <= 1'b0;
        rob_done[alloc_idx]       <= 1'b0;
        rob_abort_sent[alloc_idx] <= 1'b0;
        rob_crc_ok[alloc_idx]     <= 1'b0;
        rob_soft_full[alloc_idx]  <= 1'b0;
      end

      // Validation result
      if (v2_valid) begin
        rob_ct_slot[v2_idx]  <= v2_slot;
        rob_hold[v2_idx]     <= v2_held;
        rob_crc_en[v2_idx]   <= v2_crc_en;
        rob_harq_out[v2_idx] <= v2_harq_out;
        if (!v2_to_engine) begin
          rob_done[v2_idx] <= 1'b1;
        end
      end

      // Dispatch
      if (head_drop) begin
        rob_done[head_idx] <= 1'b1;
      end
      if ((job_valid && job_ready) || (enc_job_valid && enc_job_ready)) begin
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
      for (int port = 0; port < PORTS_ALL; port++) begin
        if (any_valid[port]) begin
          rob_done[idx_t'(any_result[port].seq)]      <= 1'b1;
          rob_crc_ok[idx_t'(any_result[port].seq)]    <= any_result[port].crc_ok;
          rob_soft_full[idx_t'(any_result[port].seq)] <= any_result[port].soft_written;
        end
      end

      // Retirement
      if (cpl_ok) begin
        rob_live[retire_idx] <= 1'b0;
      end
    end
  end

  // Entry fields, one clock gate per entry
  for (genvar entry = 0; entry < JOBS; entry++) begin : g_entry
    logic                      alloc_write;
    logic                      check_write;
    logic                      drop_write;
    logic      [PORTS_ALL-1:0] result_write;
    logic                      entry_clk;
    ring_idx_t                 entry_slot;
    seq_t                      entry_seq;
    logic      [         31:0] entry_tag;
    logic      [   CODE_W-1:0] entry_code;
    status_e                   entry_status;
    logic      [   ITER_W-1:0] entry_iters;

    assign alloc_write = alloc && (alloc_idx == idx_t'(entry));
    assign check_write = v2_valid && (v2_idx == idx_t'(entry));
    assign drop_write  = head_drop && (head_idx == idx_t'(entry));
    for (genvar port = 0; port < PORTS_ALL; port++) begin : g_port
      assign result_write[port] = any_valid[port] && (idx_t'(any_result[port].seq) == idx_t'(entry));
    end

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (alloc_write || check_write || drop_write || (result_write != '0)),
        .test_enable(1'b0),
        .clk_gated  (entry_clk)
    );

    always_ff @(posedge entry_clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_slot   <= '0;
        entry_seq    <= '0;
        entry_tag    <= '0;
        entry_code   <= '0;
        entry_status <= ST_OK;
        entry_iters  <= '0;
      end else begin
        if (alloc_write) begin
          entry_slot   <= alloc_slot;
          entry_seq    <= seq_alloc;
          entry_tag    <= '0;
          entry_code   <= '0;
          entry_status <= ST_OK;
          entry_iters  <= '0;
        end
        if (check_write) begin
          entry_tag  <= v2_tag;
          entry_code <= v2_code;
          if (!v2_to_engine) begin
            entry_status <= v2_status;
          end
        end
        if (drop_write) begin
          entry_status <= ST_ABORTED;
        end
        for (int port = 0; port < PORTS_ALL; port++) begin
          if (result_write[port]) begin
            entry_status <= any_result[port].status;
            entry_iters  <= any_result[port].iters;
          end
        end
      end
    end

    assign rob_slot[entry] = entry_slot;
    assign rob_seq[entry] = entry_seq;
    assign rob_tag[entry] = entry_tag;
    assign rob_code[entry] = entry_code;
    assign rob_status[entry] = entry_status;
    assign rob_iters[entry] = entry_iters;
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

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) (v2_valid && v2_to_engine) |-> fifo_in_ready)
  else $error("bxb_regs_jobs: job queue overflow");

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_valid && !job_ready) |=> (job_valid && $stable(
      job
  )))
  else $error("bxb_regs_jobs: job changed while waiting");

  for (genvar port = 0; port < PORTS_ALL; port++) begin : g_result_check
    a_result_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
                     any_valid[port]
                     |-> (rob_live[idx_t'(any_result[port].seq)]
                          && rob_dispatched[idx_t'(any_result[port].seq)]
                          && !rob_done[idx_t'(any_result[port].seq)]
                          && (rob_seq[idx_t'(any_result[port].seq)] == any_result[port].seq)))
    else $error("bxb_regs_jobs: result for a job not in an engine");
  end

  a_enc_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (enc_job_valid && !enc_job_ready) |=> (enc_job_valid && $stable(
      enc_job
  )))
  else $error("bxb_regs_jobs: encode job changed while waiting");

  a_abort_before_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_valid && job_ready && rob_aborted[head_idx])
                   |-> (rob_abort_sent[head_idx] || (abort_pick_found && (abort_pick == head_idx))))
  else $error("bxb_regs_jobs: aborted decode job taken before its abort was sent");

  a_enc_abort_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (enc_job_valid && enc_job_aborted) |-> (presenting || head_abort_now))
  else $error("bxb_regs_jobs: aborted encode job offered that was not waiting");

  a_enc_abort_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (enc_job_valid && !enc_job_ready && abort_match[head_idx])
                   |=> (enc_job_valid && enc_job_aborted))
  else $error("bxb_regs_jobs: encode job aborted while offered was handed over without its abort");

  a_one_engine :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_valid && enc_job_valid))
  else $error("bxb_regs_jobs: head offered to both engines");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
