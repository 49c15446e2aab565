// ============================================================================
// bxb_perm.sv : memory shifters and multiply or divide by h
// ============================================================================

module bxb_perm
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    parameter  type         vnu_req_t  = bxb_pkg::vnu_req_t,
    parameter  type         msg_beat_t = bxb_pkg::msg_beat_t,
    parameter  type         cnp_beat_t = bxb_pkg::cnp_beat_t,
    parameter  type         rd_tag_t   = logic,
    parameter  type         mul_tag_t  = logic,
    parameter  type         div_tag_t  = logic,
    localparam int unsigned LANES      = CFG.lanes,
    localparam int unsigned LANE_W     = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  field_e                 field,
    // Read path, bank order to lane order
    input  logic                   rd_in_valid,
    input  logic      [LANE_W-1:0] rd_in_rot,
    input  rd_tag_t                rd_in_tag,
    input  rd_ctl_t                rd_in_ctl,
    input  beat_t                  rd_in_v1     [LANES],
    input  beat_t                  rd_in_v2     [LANES],
    input  count_t                 rd_in_count1 [LANES],
    input  count_t                 rd_in_count2 [LANES],
    input  beat_t                  rd_in_intr   [LANES],
    input  chan_t                  rd_in_chan   [LANES],
    output logic                   rd_out_valid,
    output rd_tag_t                rd_out_tag,
    output vnu_req_t               rd_out_req   [LANES],
    // VNU to CNP, multiply by h, except during a soft pass
    input  logic                   soft_busy,
    input  logic                   mul_in_valid,
    input  sym_t                   mul_in_h,
    input  mul_tag_t               mul_in_tag,
    input  msg_beat_t              mul_in_msg   [LANES],
    output logic                   mul_out_valid,
    output mul_tag_t               mul_out_tag,
    output msg_beat_t              mul_out_msg  [LANES],
    // CNP to memory, divide by h, lane order to bank order
    input  logic                   div_in_valid,
    input  sym_t                   div_in_h,
    input  logic      [LANE_W-1:0] div_in_rot,
    input  div_tag_t               div_in_tag,
    input  cnp_beat_t              div_in_msg   [LANES],
    output logic                   div_out_valid,
    output div_tag_t               div_out_tag,
    output cnp_beat_t              div_out_msg  [LANES]
);

  // ==========================================================================
  // VNU requests, bank order
  // ==========================================================================
  // Absent and unused slots are driven as empty messages, so stale RAM words
  // never reach the VNU.
  //
  // A soft beat merges two lists and nothing else. In pass 2 V1 is the
  // pass-1 list that the intrinsic word now holds, with its count in the low
  // bits of the channel record. The channel record is driven 0, so every
  // intrinsic-only candidate sorts after the merged list.
  localparam int unsigned SOFT_REC_W = $bits(soft_rec_t);

  vnu_req_t  bank_req[LANES];
  soft_rec_t rd_rec  [LANES];

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      rd_rec[b]             = soft_rec_t'(rd_in_chan[b][SOFT_REC_W-1:0]);
      bank_req[b].first     = rd_in_ctl.first;
      bank_req[b].last      = rd_in_ctl.last;
      bank_req[b].dv        = rd_in_ctl.dv;
      bank_req[b].absent1   = rd_in_ctl.absent1;
      bank_req[b].absent2   = rd_in_ctl.absent2;
      bank_req[b].count1    = rd_in_ctl.absent1 ? '0 : rd_in_count1[b];
      bank_req[b].count2    = (rd_in_ctl.absent2 || rd_in_ctl.dv != 2'd3) ? '0 : rd_in_count2[b];
      bank_req[b].v1        = rd_in_ctl.absent1 ? '0 : rd_in_v1[b];
      bank_req[b].v2        = (rd_in_ctl.absent2 || rd_in_ctl.dv != 2'd3) ? '0 : rd_in_v2[b];
      bank_req[b].intr      = rd_in_intr[b];
      bank_req[b].chan      = rd_in_ctl.soft_pass ? '0 : rd_in_chan[b];
      bank_req[b].soft_pass = rd_in_ctl.soft_pass;
      if (rd_in_ctl.pass2) begin
        bank_req[b].count1 = rd_rec[b].count;
        bank_req[b].v1     = rd_in_intr[b];
      end
    end
  end

  // ==========================================================================
  // Read shifter
  // ==========================================================================
  vnu_req_t rd_lane[LANES];

  bxb_perm_shift #(
      .LANES   (LANES),
      .elem_t  (vnu_req_t),
      .TO_BANKS(1'b0)
  ) u_rd_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .rot     (rd_in_rot),
      .in_data (bank_req),
      .out_data(rd_lane)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_valid <= 1'b0;
    end else begin
      rd_out_valid <= rd_in_valid;
    end
  end

  logic rd_clk;

  bxb_clk_gate u_rd_gate (
      .clk        (clk),
      .enable     (rd_in_valid),
      .test_enable(1'b0),
      .clk_gated  (rd_clk)
  );

  always_ff @(posedge rd_clk) begin
    rd_out_tag <= rd_in_tag;
    rd_out_req <= rd_lane;
  end

  // ==========================================================================
  // Multiply by h
  // ==========================================================================
  // Soft beats go to the message memory and never to the multiply
  logic mul_valid;

  assign mul_valid = mul_in_valid && !soft_busy;

  gf_matrix_t mul_matrix;
  gf_matrix_t mul_matrix_q;
  logic       mul_valid_q;
  mul_tag_t   mul_tag_q;
  msg_beat_t  mul_msg_q    [LANES];

  bxb_perm_matrix u_mul_matrix (
      .clk   (clk),
      .rst_n (rst_n),
      .field (field),
      .h     (mul_in_h),
      .invert(1'b0),
      .matrix(mul_matrix)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q   <= 1'b0;
      mul_out_valid <= 1'b0;
    end else begin
      mul_valid_q   <= mul_valid;
      mul_out_valid <= mul_valid_q;
    end
  end

  // One gate per stage bank, opened by the stage's valid
  logic mul_clk;
  logic mul_out_clk;

  bxb_clk_gate u_mul_gate (
      .clk        (clk),
      .enable     (mul_valid),
      .test_enable(1'b0),
      .clk_gated  (mul_clk)
  );

  bxb_clk_gate u_mul_out_gate (
      .clk        (clk),
      .enable     (mul_valid_q),
      .test_enable(1'b0),
      .clk_gated  (mul_out_clk)
  );

  always_ff @(posedge mul_clk) begin
    mul_matrix_q <= mul_matrix;
    mul_tag_q    <= mul_in_tag;
    mul_msg_q    <= mul_in_msg;
  end

  always_ff @(posedge mul_out_clk) begin
    mul_out_tag <= mul_tag_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mul_out_msg[lane] <= mul_msg_q[lane];
      for (int unsigned e = 0; e < BEAT_ENTRIES; e++) begin
        mul_out_msg[lane].entries[e].sym <= gf_apply(mul_matrix_q, mul_msg_q[lane].entries[e].sym);
      end
    end
  end

  // ==========================================================================
  // Divide by h, then lanes to banks
  // ==========================================================================
  gf_matrix_t              div_matrix;
  gf_matrix_t              div_matrix_q;
  logic                    div_valid_q;
  logic                    div_valid_qq;
  logic       [LANE_W-1:0] div_rot_q;
  logic       [LANE_W-1:0] div_rot_qq;
  div_tag_t                div_tag_q;
  div_tag_t                div_tag_qq;
  cnp_beat_t               div_msg_q    [LANES];
  cnp_beat_t               div_msg_qq   [LANES];
  cnp_beat_t               div_bank     [LANES];

  bxb_perm_matrix u_div_matrix (
      .clk   (clk),
      .rst_n (rst_n),
      .field (field),
      .h     (div_in_h),
      .invert(1'b1),
      .matrix(div_matrix)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_q   <= 1'b0;
      div_valid_qq  <= 1'b0;
      div_out_valid <= 1'b0;
    end else begin
      div_valid_q   <= div_in_valid;
      div_valid_qq  <= div_valid_q;
      div_out_valid <= div_valid_qq;
    end
  end

  logic div_clk;
  logic div_mid_clk;
  logic div_out_clk;

  bxb_clk_gate u_div_gate (
      .clk        (clk),
      .enable     (div_in_valid),
      .test_enable(1'b0),
      .clk_gated  (div_clk)
  );

  bxb_clk_gate u_div_mid_gate (
      .clk        (clk),
      .enable     (div_valid_q),
      .test_enable(1'b0),
      .clk_gated  (div_mid_clk)
  );

  bxb_clk_gate u_div_out_gate (
      .clk        (clk),
      .enable     (div_valid_qq),
      .test_enable(1'b0),
      .clk_gated  (div_out_clk)
  );

  always_ff @(posedge div_clk) begin
    div_matrix_q <= div_matrix;
    div_rot_q    <= div_in_rot;
    div_tag_q    <= div_in_tag;
    div_msg_q    <= div_in_msg;
  end

  always_ff @(posedge div_mid_clk) begin
    div_rot_qq <= div_rot_q;
    div_tag_qq <= div_tag_q;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      div_msg_qq[lane]          <= div_msg_q[lane];
      div_msg_qq[lane].decision <= gf_apply(div_matrix_q, div_msg_q[lane].decision);
      for (int unsigned e = 0; e < BEAT_ENTRIES; e++) begin
        div_msg_qq[lane].entries[e].sym <= gf_apply(div_matrix_q, div_msg_q[lane].entries[e].sym);
      end
    end
  end

  bxb_perm_shift #(
      .LANES   (LANES),
      .elem_t  (cnp_beat_t),
      .TO_BANKS(1'b1)
  ) u_wr_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .rot     (div_rot_qq),
      .in_data (div_msg_qq),
      .out_data(div_bank)
  );

  always_ff @(posedge div_out_clk) begin
    div_out_tag <= div_tag_qq;
    div_out_msg <= div_bank;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_in_valid, mul_in_valid, soft_busy, div_in_valid}
  ))
  else $error("bxb_perm: unknown valid");

  a_mul_h_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) mul_valid |-> (mul_in_h != '0))
  else $error("bxb_perm: multiply by zero");

  a_div_h_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) div_in_valid |-> (div_in_h != '0))
  else $error("bxb_perm: divide by zero");

  a_h_in_field :
  assert property (@(posedge clk) disable iff (!rst_n) (mul_valid |-> ((mul_in_h & ~field_mask(
      field
  )) == '0)) and(div_in_valid |-> ((div_in_h & ~field_mask(
      field
  )) == '0)))
  else $error("bxb_perm: coefficient outside the field");
  /* verilator lint_on SYNCASYNCNET */
`endif

  // Latency constants are shared with the scheduler
  if (PERM_RD_LATENCY != 1 || PERM_MUL_LATENCY != 2 || PERM_DIV_LATENCY != 3) begin : g_latency
    $error("bxb_perm: pipeline depths differ from bxb_sched_pkg");
  end

endmodule
