// ============================================================================
// bxb_vnu.sv : variable-node units of all lanes
// ============================================================================

module bxb_vnu
  import bxb_pkg::*;
#(
    parameter cfg_t        CFG     = CFG_DEFAULT,
    parameter type         tag_t   = logic,
    parameter int unsigned LATENCY = VNU_LATENCY
) (
    input  logic      clk,
    input  logic      rst_n,
    input  mode_t     mode,
    input  logic      in_valid,
    input  tag_t      in_tag,
    input  vnu_req_t  in_req   [CFG.lanes],
    output logic      out_valid,
    output tag_t      out_tag,
    output msg_beat_t out_msg  [CFG.lanes]
);

  // ==========================================================================
  // Lanes
  // ==========================================================================
  logic [CFG.lanes-1:0] lane_valid;

  for (genvar lane = 0; lane < CFG.lanes; lane++) begin : g_lane
    bxb_vnu_lane #(
        .CFG    (CFG),
        .LATENCY(LATENCY)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .mode     (mode),
        .in_valid (in_valid),
        .in_req   (in_req[lane]),
        .out_valid(lane_valid[lane]),
        .out_msg  (out_msg[lane])
    );
  end

  // ==========================================================================
  // Tag delay line
  // ==========================================================================
  logic [LATENCY-1:0] valid_line;
  logic [LATENCY-1:0] valid_next;

  assign valid_next = {valid_line[LATENCY-2:0], in_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= valid_next;
    end
  end

  // One gated bank per stage, loaded with its tag
  for (genvar stage = 0; stage < LATENCY; stage++) begin : g_tag
    logic clk_bank;
    tag_t tag_in;
    tag_t tag_q;

    if (stage == 0) begin : g_head
      assign tag_in = in_tag;
    end else begin : g_chain
      assign tag_in = g_tag[stage-1].tag_q;
    end

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (valid_next[stage]),
        .test_enable(1'b0),
        .clk_gated  (clk_bank)
    );

    always_ff @(posedge clk_bank) begin
      tag_q <= tag_in;
    end
  end

  assign out_valid = valid_line[LATENCY-1];
  assign out_tag   = g_tag[LATENCY-1].tag_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_lanes_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid == {CFG.lanes{out_valid}})
  else $error("bxb_vnu: lane output out of step with the tag line");

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("bxb_vnu: unknown in_valid");

  a_mode_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid || (|valid_line) |-> $stable(
      mode
  ) || !$past(
      in_valid || (|valid_line)
  ))
  else $error("bxb_vnu: mode changed with messages in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
