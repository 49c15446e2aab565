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
    output msg_beat_t out_msg  [CFG.lanes],
    output ldr_t      out_gamma[CFG.lanes]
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
        .out_msg  (out_msg[lane]),
        .out_gamma(out_gamma[lane])
    );
  end

  // ==========================================================================
  // Tag delay line
  // ==========================================================================
  logic [LATENCY-1:0] valid_line;

  bxb_vnu_tags #(
      .tag_t  (tag_t),
      .LATENCY(LATENCY)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .stage_valid(valid_line),
      .out_valid  (out_valid),
      .out_tag    (out_tag)
  );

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

  // The lanes work from a registered copy of the mode, so the mode must
  // already hold in the cycle before the first beat
  a_mode_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid || (|valid_line)) |-> $stable(
      mode
  ))
  else $error("bxb_vnu: mode changed with messages in flight or at the first beat");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
