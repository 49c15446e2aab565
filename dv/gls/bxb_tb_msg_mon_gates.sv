// ============================================================================
// bxb_tb_msg_mon_gates.sv : message monitors left out at gate level
// ============================================================================

// The netlist keeps none of the decoder nets that the message monitors
// watch, so the scoreboard stops comparing message traces and checks the
// completions, decisions and soft outputs alone.
module bxb_tb_msg_mon
  import bxb_tb_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANES = 16
    /* verilator lint_on UNUSEDPARAM */
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  initial begin
    wait (tb_env != null);
    tb_env.sb.messages_on = 0;
    $display("bxb_tb_msg_mon: message traces not compared on the netlist");
  end

endmodule
