// ============================================================================
// bxb_vnu_tags.sv : VNU valid and tag delay line
// ============================================================================

module bxb_vnu_tags
  import bxb_pkg::*;
#(
    parameter type         tag_t   = logic,
    parameter int unsigned LATENCY = VNU_LATENCY
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  tag_t               in_tag,
    output logic [LATENCY-1:0] stage_valid,
    output logic               out_valid,
    output tag_t               out_tag
);

  // ==========================================================================
  // Valid line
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

  // ==========================================================================
  // Tag banks
  // ==========================================================================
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

  assign stage_valid = valid_line;
  assign out_valid   = valid_line[LATENCY-1];
  assign out_tag     = g_tag[LATENCY-1].tag_q;

endmodule
