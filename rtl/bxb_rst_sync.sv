// ============================================================================
// bxb_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module bxb_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The last stage drives the block's asynchronous resets by design
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] chain;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain[STAGES-1];

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (STAGES < 2) begin : g_bad_stages
    $fatal(1, "bxb_rst_sync: STAGES must be at least 2");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset at the clock is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  property p_assert_follows;
    @(posedge clk) !rst_n |-> !rst_sync_n;
  endproperty
  a_assert_follows :
  assert property (p_assert_follows)
  else $error("bxb_rst_sync: output released while the input is asserted");

  // The output can only fall through the asynchronous clear
  always @(negedge rst_sync_n) begin
    if ($time > 0) begin
      a_release_holds :
      assert (rst_n !== 1'b1)
      else $error("bxb_rst_sync: output asserted without the input");
    end
  end

  property p_release_delay;
    @(posedge clk) disable iff (!rst_n) $rose(
        rst_sync_n
    ) |-> $past(
        rst_n, STAGES
    );
  endproperty
  a_release_delay :
  assert property (p_release_delay)
  else $error("bxb_rst_sync: early release");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
