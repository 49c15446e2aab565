// ============================================================================
// bxb_dma_arb.sv : round-robin arbiter with one-hot grant
// ============================================================================

module bxb_dma_arb #(
    parameter  int unsigned REQUESTERS = 4,
    localparam int unsigned INDEX_W    = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REQUESTERS-1:0] request,
    input  logic                  advance,
    output logic [REQUESTERS-1:0] grant,
    output logic [   INDEX_W-1:0] grant_index,
    output logic                  granted
);

  // Requesters at or above the pointer win first
  logic [REQUESTERS-1:0] mask;
  logic [REQUESTERS-1:0] masked;
  logic [REQUESTERS-1:0] pick;

  assign masked = request & mask;
  assign pick = (masked != '0) ? masked : request;
  assign grant = pick & ~(pick - 1'b1);
  assign granted = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      if (grant[index]) begin
        grant_index = INDEX_W'(index);
      end
    end
  end

  // Pointer moves past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && granted) begin
      mask <= ~((grant << 1) - 1'b1);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("bxb_dma_arb: grant not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("bxb_dma_arb: grant without a request");

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0))
  else $error("bxb_dma_arb: requests left without a grant");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
