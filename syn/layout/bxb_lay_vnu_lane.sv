// ============================================================================
// bxb_lay_vnu_lane.sv : VNU lane at the layout configuration
// ============================================================================

module bxb_lay_vnu_lane
  import bxb_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  mode_t     mode,
    input  logic      in_valid,
    input  vnu_req_t  in_req,
    output logic      out_valid,
    output msg_beat_t out_msg,
    output ldr_t      out_gamma
);

  bxb_vnu_lane #(
      .CFG(CFG_LAYOUT)
  ) u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .mode     (mode),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_msg  (out_msg),
      .out_gamma(out_gamma)
  );

endmodule
