// ============================================================================
// bxb_lay_intrinsic.sv : intrinsic unit at the layout configuration
// ============================================================================

module bxb_lay_intrinsic
  import bxb_pkg::*;
#(
    localparam cfg_t        CFG   = CFG_LAYOUT,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  mode_t                     mode,
    input  logic                      sym_valid,
    output logic                      sym_ready,
    input  logic       [SYMIDX_W-1:0] sym_index,
    input  chan_t                     sym_chan,
    input  logic                      sym_open,
    output logic                      gate_valid,
    output logic                      gate_ready,
    output logic       [SYMIDX_W-1:0] gate_index,
    output logic                      load_valid[LANES],
    output load_beat_t                load_beat [LANES],
    output logic                      idle
);

  bxb_intrinsic #(
      .CFG(CFG)
  ) u_intrinsic (
      .clk       (clk),
      .rst_n     (rst_n),
      .mode      (mode),
      .sym_valid (sym_valid),
      .sym_ready (sym_ready),
      .sym_index (sym_index),
      .sym_chan  (sym_chan),
      .sym_open  (sym_open),
      .gate_valid(gate_valid),
      .gate_ready(gate_ready),
      .gate_index(gate_index),
      .load_valid(load_valid),
      .load_beat (load_beat),
      .idle      (idle)
  );

endmodule
