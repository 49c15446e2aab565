// ============================================================================
// bxb_regs_check.sv : descriptor validation and code lookup
// ============================================================================

module bxb_regs_check
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter cfg_t CFG   = CFG_DEFAULT,
    parameter type  job_t = bxb_pkg::job_t
) (
    input logic clk,
    input logic rst_n,

    // Assembled descriptor
    input logic                       in_valid,
    input logic    [       SEQ_W-1:0] in_seq,
    input desc_t                      in_desc,
    input logic                       in_err,
    input logic    [CFG.jobs_max-1:0] aborted,
    input offset_t                    offset_table[OFFSET_BANKS][OFFSET_FIELDS][OFFSET_NM_MAX+1],

    // Code table
    output logic       [CODE_W-1:0] lookup_code,
    input  ct_lookup_t              lookup,
    output logic                    hold_valid,
    output logic       [CODE_W-1:0] hold_code,
    output logic                    hold_slot,
    output logic                    release_valid,
    output logic       [CODE_W-1:0] release_code,
    output logic                    release_slot,

    // Checked job, one cycle after the lookup
    output logic                 out_valid,
    output logic                 out_to_engine,
    output logic                 out_encode,
    output status_e              out_status,
    output job_t                 out_job,
    output logic    [      31:0] out_tag,
    output logic                 out_held,
    output logic    [CODE_W-1:0] out_code,
    output logic                 out_slot,
    output logic                 out_crc_en,
    output logic                 out_harq_out
);

  localparam int unsigned JOBS = CFG.jobs_max;
  localparam int unsigned IDX_W = $clog2(JOBS);
  localparam int unsigned SPAN_W = SYMIDX_W + 8;
  localparam int unsigned FIELD_SPAN = 4;
  localparam int unsigned NM_SPAN = 64;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // ==========================================================================
  // Step 1 and code lookup
  // ==========================================================================
  idx_t                 v1_idx;
  logic                 v1_encode;
  logic                 v1_step1_dec;
  logic                 v1_step1_enc;
  logic                 v1_step1;
  logic                 v1_hold;
  logic    [SPAN_W-1:0] v1_punct_end;
  logic    [SPAN_W-1:0] v1_short_end;
  logic    [SPAN_W-1:0] v1_removed;
  offset_t              v1_bank      [FIELD_SPAN][NM_SPAN];
  offset_t              v1_offset;

  assign v1_idx = idx_t'(in_seq);
  assign lookup_code = CODE_W'(in_desc.code);
  assign v1_encode = (in_desc.job_type == DESC_TYPE_ENCODE);
  assign v1_step1_dec = (in_desc.job_type == DESC_TYPE_DECODE)
                    && (in_desc.code[7:CODE_W] == '0)
                    && (in_desc.nm >= 8'd4) && (in_desc.nm <= 8'(CFG.nm_max))
                    && (in_desc.iter_max >= 8'd1) && (in_desc.iter_max <= 8'(CFG.iter_max))
                    && (in_desc.llr_addr[3:0] == '0)
                    && (in_desc.dec_addr[3:0] == '0)
                    && (!in_desc.harq_in || (in_desc.soft_in_addr[3:0] == '0))
                    && (!in_desc.harq_out || (in_desc.soft_out_addr[3:0] == '0));

  // An encode descriptor keeps its buffer addresses where llr_addr and dec_addr lie
  assign v1_step1_enc = v1_encode && (in_desc.code[7:CODE_W] == '0)
                     && (in_desc.llr_addr[3:0] == '0) && (in_desc.dec_addr[3:0] == '0);
  assign v1_step1 = v1_encode ? v1_step1_enc : v1_step1_dec;
  assign v1_hold  = in_valid && !in_err && v1_step1 && lookup.valid
                 && (!v1_encode || lookup.info.encodable) && !aborted[v1_idx];
  assign v1_punct_end = SPAN_W'(in_desc.punct_start) + SPAN_W'(in_desc.punct_len);
  assign v1_short_end = SPAN_W'(in_desc.short_start) + SPAN_W'(in_desc.short_len);
  assign v1_removed = SPAN_W'(in_desc.punct_len) + SPAN_W'(in_desc.short_len);

  // Select the bank on the descriptor flag first. The field arrives late
  // from the code lookup, and this keeps the mode select off its path. The
  // bank covers every field and nm index, with zeros past the table.
  for (genvar field = 0; field < FIELD_SPAN; field++) begin : g_bank_field
    for (genvar nm = 0; nm < NM_SPAN; nm++) begin : g_bank_nm
      if ((field < OFFSET_FIELDS) && (nm <= OFFSET_NM_MAX)) begin : g_kept
        assign v1_bank[field][nm] = offset_table[in_desc.min_max][field][nm];
      end else begin : g_past
        assign v1_bank[field][nm] = '0;
      end
    end
  end

  always_comb begin
    v1_offset = '0;
    if ((in_desc.nm <= 8'(OFFSET_NM_MAX)) && (lookup.info.field != 2'd3)) begin
      v1_offset = v1_bank[lookup.info.field][in_desc.nm[5:0]];
    end
  end

  assign hold_valid = v1_hold;
  assign hold_code  = lookup_code;
  assign hold_slot  = lookup.slot;

  // ==========================================================================
  // Step 2 register
  // ==========================================================================
  seq_t                    v2_seq;
  // Reserved bytes and the fields of step 1 are not looked at again
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                   v2_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    v2_err;
  logic                    v2_encode;
  logic                    v2_step1;
  logic                    v2_held;
  ct_lookup_t              v2_lookup;
  offset_t                 v2_offset;
  logic       [SPAN_W-1:0] v2_punct_end;
  logic       [SPAN_W-1:0] v2_short_end;
  logic       [SPAN_W-1:0] v2_removed;

  // The step 2 fields load only with a descriptor, behind one clock gate
  logic                    step2_clk;

  bxb_clk_gate u_gate (
      .clk        (clk),
      .enable     (in_valid),
      .test_enable(1'b0),
      .clk_gated  (step2_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge step2_clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_seq       <= '0;
      v2_desc      <= '0;
      v2_err       <= 1'b0;
      v2_encode    <= 1'b0;
      v2_step1     <= 1'b0;
      v2_held      <= 1'b0;
      v2_lookup    <= '0;
      v2_offset    <= '0;
      v2_punct_end <= '0;
      v2_short_end <= '0;
      v2_removed   <= '0;
    end else begin
      v2_seq       <= in_seq;
      v2_desc      <= in_desc;
      v2_err       <= in_err;
      v2_encode    <= v1_encode;
      v2_step1     <= v1_step1;
      v2_held      <= v1_hold;
      v2_lookup    <= lookup;
      v2_offset    <= v1_offset;
      v2_punct_end <= v1_punct_end;
      v2_short_end <= v1_short_end;
      v2_removed   <= v1_removed;
    end
  end

  // ==========================================================================
  // Step 3 and status
  // ==========================================================================
  idx_t              v2_idx;
  logic              v2_nm_ok;
  logic              v2_punct_ok;
  logic              v2_short_ok;
  logic              v2_overlap;
  logic [  SPAN_W:0] v2_tx_syms;
  logic [SPAN_W+3:0] v2_tx_bits;
  logic              v2_llr_ok;
  logic              v2_step3_dec;
  logic              v2_step3_enc;
  logic              v2_step3;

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
  assign v2_step3_dec = v2_nm_ok && v2_punct_ok && v2_short_ok && !v2_overlap && v2_llr_ok;
  assign v2_step3_enc = (v2_desc.llr_len == 32'(v2_lookup.k_sym));
  assign v2_step3 = v2_encode ? v2_step3_enc : v2_step3_dec;

  always_comb begin
    out_to_engine = 1'b0;
    if (v2_err) begin
      out_status = ST_DESC_ERR;
    end else if (aborted[v2_idx]) begin
      out_status = ST_ABORTED;
    end else if (!v2_step1) begin
      out_status = ST_INVALID;
    end else if (!v2_lookup.valid) begin
      out_status = ST_BAD_CODE;
    end else if (v2_encode && !v2_lookup.info.encodable) begin
      out_status = ST_NOT_ENCODABLE;
    end else if (!v2_step3) begin
      out_status = ST_INVALID;
    end else begin
      out_status    = ST_OK;
      out_to_engine = 1'b1;
    end
  end

  always_comb begin
    out_job = '0;
    out_job.seq = v2_seq;
    out_job.code = CODE_W'(v2_desc.code);
    out_job.slot = v2_lookup.slot;
    out_job.info = v2_lookup.info;
    out_job.nm = NM_W'(v2_desc.nm);
    out_job.offset = v2_offset;
    out_job.minmax = !v2_encode && v2_desc.min_max;
    out_job.iters = ITER_W'(v2_desc.iter_max);
    if (!v2_encode) begin
      out_job.flags = '{
          early_stop: v2_desc.early_stop,
          crc_check: v2_desc.crc_en,
          harq_in: v2_desc.harq_in,
          harq_out: v2_desc.harq_out,
          sym_out: 1'b0
      };
    end
    out_job.llr_addr = v2_desc.llr_addr;
    out_job.soft_in_addr = v2_desc.soft_in_addr;
    out_job.soft_out_addr = v2_desc.soft_out_addr;
    out_job.dec_addr = v2_desc.dec_addr;
    out_job.punct_start = SYMIDX_W'(v2_desc.punct_start);
    out_job.punct_len = SYMIDX_W'(v2_desc.punct_len);
    out_job.short_start = SYMIDX_W'(v2_desc.short_start);
    out_job.short_len = SYMIDX_W'(v2_desc.short_len);
  end

  assign out_tag       = v2_err ? '0 : v2_desc.tag;
  assign out_held      = v2_held && v2_step3;
  assign out_code      = CODE_W'(v2_desc.code);
  assign out_slot      = v2_lookup.slot;
  assign out_encode    = v2_encode;
  assign out_crc_en    = !v2_encode && v2_desc.crc_en;
  assign out_harq_out  = !v2_encode && v2_desc.harq_out;

  // A job that fails step 3 gives back the hold it took at step 2
  assign release_valid = out_valid && v2_held && !v2_step3;
  assign release_code  = CODE_W'(v2_desc.code);
  assign release_slot  = v2_lookup.slot;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  // A job in an engine must hold its code so a commit cannot change it
  a_engine_held :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_to_engine) |-> v2_held)
  else $error("bxb_regs_check: job sent on without a code hold");

  a_encode_encodable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (out_valid && out_to_engine && out_encode) |-> v2_lookup.info.encodable)
  else $error("bxb_regs_check: encode job sent on for a code that is not encodable");

  a_encode_ems :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && out_encode) |-> !out_job.minmax)
  else $error("bxb_regs_check: encode job marked min-max");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
