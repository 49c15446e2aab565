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

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (LATENCY < 2) begin : g_bad_latency
    $error("bxb_vnu_tags: LATENCY %0d, the valid line needs 2 or more", LATENCY);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Cycles since reset, so that $past never reaches into the reset
  localparam int unsigned SINCE_W = $clog2(LATENCY + 1);

  logic [SINCE_W-1:0] since_reset;
  logic               settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (!settled) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign settled = (since_reset == SINCE_W'(LATENCY));

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("bxb_vnu_tags: unknown in_valid");

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid |-> !$isunknown(
      in_tag
  )) and(out_valid |-> !$isunknown(
      out_tag
  )))
  else $error("bxb_vnu_tags: unknown tag with its valid");

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> (out_valid == $past(
      in_valid, LATENCY
  )))
  else $error("bxb_vnu_tags: out_valid is not in_valid of %0d cycles before", LATENCY);

  a_tag_delay :
  assert property (@(posedge clk) disable iff (!rst_n) (settled && out_valid) |-> (out_tag == $past(
      in_tag, LATENCY
  )))
  else $error("bxb_vnu_tags: out_tag is not in_tag of %0d cycles before", LATENCY);

  // A bank that misses its load shows here first, under its own stage
  for (genvar stage = 0; stage < LATENCY; stage++) begin : g_stage_check
    a_stage_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled && stage_valid[stage]) |-> (g_tag[stage].tag_q == $past(
        in_tag, stage + 1
    )))
    else $error("bxb_vnu_tags: tag bank %0d holds a tag of the wrong cycle", stage);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
