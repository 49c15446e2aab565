// ============================================================================
// bxb_cnp_beat.sv : input beat register, decode and output register
// ============================================================================

module bxb_cnp_beat
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    localparam int unsigned NM_MAX     = CFG.nm_max,
    localparam int unsigned PORTS      = CFG.ports,
    localparam int unsigned BEATS      = (NM_MAX + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,

    input  logic                       in_load,
    input  msg_beat_t                  in_msg,
    input  logic                       in_valid,
    input  logic      [    PORT_W-1:0] in_port,
    input  logic      [CNP_ADDR_W-1:0] in_ubase,
    input  logic      [BEAT_IDX_W-1:0] in_beat,
    output logic      [     PORTS-1:0] beat_valid,
    output logic      [CNP_ADDR_W-1:0] beat_addr,
    output msg_beat_t                  beat,

    input  count_t              port_count  [PORTS],
    input  beat_t               port_entries[PORTS],
    input  sym_t                port_sym    [PORTS],
    input  logic                out_load,
    input  logic   [PORT_W-1:0] out_port,
    output count_t              out_count,
    output beat_t               out_entries,
    output sym_t                out_decision
);

  // ==========================================================================
  // Input beat
  // ==========================================================================
  // The beat is written one cycle after it arrives, beside the beat record
  // that the control registers, so the U-ring row enables start at flops
  always_ff @(posedge clk) begin
    if (in_load) begin
      beat <= in_msg;
    end
  end

  // Message p of a check goes to ring U_{p+1}
  for (genvar p = 0; p < PORTS; p++) begin : g_beat
    assign beat_valid[p] = in_valid && (32'(in_port) == p);
  end

  assign beat_addr = in_ubase | CNP_ADDR_W'(32'(in_beat) * BEAT_ENTRIES);

  // ==========================================================================
  // Output register
  // ==========================================================================
  // The beat read of the lane is the output register of the CNP, loaded when
  // the CNP loads its own part of the output beat.
  logic clk_out;

  bxb_clk_gate u_out_gate (
      .clk        (clk),
      .enable     (out_load),
      .test_enable(1'b0),
      .clk_gated  (clk_out)
  );

  always_ff @(posedge clk_out) begin
    out_count    <= port_count[out_port];
    out_entries  <= port_entries[out_port];
    out_decision <= port_sym[out_port];
  end

endmodule
