// ============================================================================
// bxb_clk_gate.sv : integrated clock gate wrapper
// ============================================================================

module bxb_clk_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

`ifdef BXB_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(clk_gated),
      .ENA (enable),
      .SE  (test_enable),
      .CLK (clk)
  );
`else
  // ==========================================================================
  // Latch and AND
  // ==========================================================================
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign clk_gated = clk && enable_latched;
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  property p_enable_known;
    @(posedge clk) !$isunknown(
        enable
    ) && !$isunknown(
        test_enable
    );
  endproperty
  a_enable_known :
  assert property (p_enable_known)
  else $error("bxb_clk_gate: enable unknown at the clock edge");
`endif

endmodule
