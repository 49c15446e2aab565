// ============================================================================
// bxb_codetab_slot.sv : header and solve fields of one code slot
// ============================================================================

module bxb_codetab_slot
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter type solve_t = bxb_pkg::enc_solve_t
) (
    input logic clk,
    input logic rst_n,

    // Host write of the header word
    input logic       header_write,
    input ct_header_t header_data,

    // End of validation of this slot
    input logic                  result_write,
    input solve_t                result_solve,
    input logic   [SYMIDX_W-1:0] result_n,
    input logic   [SYMIDX_W-1:0] result_k,

    output ct_header_t                header,
    output solve_t                    constants,
    output logic       [SYMIDX_W-1:0] n_sym,
    output logic       [SYMIDX_W-1:0] k_sym
);

  // The fields load only on a write, so they sit behind one clock gate
  logic slot_clk;

  bxb_clk_gate u_gate (
      .clk        (clk),
      .enable     (header_write || result_write),
      .test_enable(1'b0),
      .clk_gated  (slot_clk)
  );

  always_ff @(posedge slot_clk or negedge rst_n) begin
    if (!rst_n) begin
      header <= '0;
      constants <= '0;
      n_sym <= '0;
      k_sym <= '0;
    end else begin
      if (header_write) begin
        header <= header_data;
      end
      if (result_write) begin
        constants <= result_solve;
        n_sym <= result_n;
        k_sym <= result_k;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(header_write && result_write))
  else $error("bxb_codetab_slot: header written in the cycle its validation ends");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
