// ============================================================================
// bxb_lay_vnu_tags.sv : VNU tag delay line with the decoder tag
// ============================================================================

module bxb_lay_vnu_tags
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  dec_tag_t                   in_tag,
    output logic     [VNU_LATENCY-1:0] stage_valid,
    output logic                       out_valid,
    output dec_tag_t                   out_tag
);

  bxb_vnu_tags #(
      .tag_t(dec_tag_t)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .stage_valid(stage_valid),
      .out_valid  (out_valid),
      .out_tag    (out_tag)
  );

endmodule
