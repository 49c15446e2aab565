// ============================================================================
// bxb_tb_msg_mon.sv : decoder message monitors and invariant checks
// ============================================================================

`include "bxb_tb_paths.svh"

module bxb_tb_msg_mon
  import bxb_pkg::*;
  import bxb_tb_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst_n
);

  logic                     frame_start;
  logic        [ SEQ_W-1:0] frame_seq;
  logic                     vnu_valid;
  logic                     vnu_soft;
  msg_beat_t                vnu_beat      [LANES];
  logic                     wr_valid;
  logic                     wr_ready;
  cnp_beat_t                wr_beat       [LANES];

  bxb_tb_msg_t              vnu_message   [   ];
  bxb_tb_msg_t              wr_message    [   ];
  /* verilator lint_off UNUSEDSIGNAL */  // read inside take_beat through ref
  int unsigned              vnu_beats;
  int unsigned              wr_beats;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [PORT_W-1:0] wr_port;
  logic        [PORT_W-1:0] wr_first_port;

  assign frame_start = `BXB_TB_FRAME_START;
  assign frame_seq   = `BXB_TB_FRAME_SEQ;
  assign vnu_valid   = `BXB_TB_VNU_OUT_VALID;
  assign vnu_soft    = `BXB_TB_VNU_OUT_SOFT;
  assign vnu_beat    = `BXB_TB_VNU_OUT_BEAT;
  assign wr_valid    = `BXB_TB_WR_MSG_VALID;
  assign wr_ready    = `BXB_TB_WR_MSG_READY;
  assign wr_beat     = `BXB_TB_WR_MSG_BEAT;
  assign wr_port     = `BXB_TB_WR_MSG_PORT;

  // ==========================================================================
  // Message assembly
  // ==========================================================================
  initial begin
    vnu_message = new[LANES];
    wr_message  = new[LANES];
  end

  function automatic void take_beat(ref bxb_tb_msg_t message[], ref int unsigned beats,
                                    input logic first, input count_t count[LANES],
                                    input beat_t entries[LANES], input sym_t decision[LANES]);
    if (first) beats = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (first) begin
        foreach (message[lane].entry[i]) message[lane].entry[i] = '0;
      end
      for (int i = 0; i < BEAT_ENTRIES; i++) begin
        if (beats * BEAT_ENTRIES + i < 32) begin
          message[lane].entry[beats*BEAT_ENTRIES+i] = {entries[lane][i].sym, entries[lane][i].ldr};
        end
      end
      message[lane].count    = 32'(count[lane]);
      message[lane].decision = 32'(decision[lane]);
    end
    beats++;
  endfunction

  // Sampled at the falling edge, where the design outputs are settled
  always @(negedge clk) begin
    if (rst_n && tb_env != null) begin
      count_t count[LANES];
      beat_t entries[LANES];
      sym_t decision[LANES];

      tb_env.sb.wr_rotated = `BXB_TB_WR_MSG_ROTATED;
      if (frame_start === 1'b1) tb_env.frame_start(32'(frame_seq));

      if (vnu_valid === 1'b1 && vnu_soft === 1'b1) begin
        if (vnu_beat[0].last) tb_env.sb.soft_message(tb_env.cycle);
      end else if (vnu_valid === 1'b1) begin
        for (int lane = 0; lane < LANES; lane++) begin
          count[lane]    = vnu_beat[lane].count;
          entries[lane]  = vnu_beat[lane].entries;
          decision[lane] = '0;
        end
        take_beat(vnu_message, vnu_beats, vnu_beat[0].first, count, entries, decision);
        if (vnu_beat[0].last) begin
          tb_env.sb.invariants("vnu_out", vnu_message, 1);
          tb_env.sb.vnu_message(vnu_message);
        end
      end

      if (wr_valid === 1'b1 && wr_ready === 1'b1) begin
        for (int lane = 0; lane < LANES; lane++) begin
          count[lane]    = wr_beat[lane].count;
          entries[lane]  = wr_beat[lane].entries;
          decision[lane] = wr_beat[lane].decision;
        end
        take_beat(wr_message, wr_beats, wr_beat[0].first, count, entries, decision);
        if (wr_beat[0].first) wr_first_port = wr_port;
        else if (wr_port !== wr_first_port) begin
          tb_env.sb.fail(
              $sformatf("wr_msg port %0d changed to %0d inside a message", wr_first_port, wr_port));
        end
        if (wr_beat[0].last) begin
          tb_env.sb.invariants("wr_msg", wr_message, 0);
          tb_env.sb.wr_message(wr_message, 32'(wr_port));
        end
      end
    end
  end

  // ==========================================================================
  // Beat invariants
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_vnu_first_ldr :
    assert property (@(posedge clk) disable iff (!rst_n)
                     vnu_valid && vnu_beat[lane].first |-> vnu_beat[lane].entries[0].ldr == 0)
    else tb_env.sb.fail($sformatf("vnu_out lane %0d: first LDR not 0", lane));

    a_wr_first_ldr :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_valid && wr_beat[lane].first |-> wr_beat[lane].entries[0].ldr == 0)
    else tb_env.sb.fail($sformatf("wr_msg lane %0d: first LDR not 0", lane));

    a_wr_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_valid |-> wr_beat[lane].count >= 1 && wr_beat[lane].count <= 32)
    else tb_env.sb.fail($sformatf("wr_msg lane %0d: count %0d", lane, wr_beat[lane].count));

    a_lanes_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
                     vnu_valid |-> vnu_beat[lane].first == vnu_beat[0].first &&
                     vnu_beat[lane].last == vnu_beat[0].last)
    else tb_env.sb.fail($sformatf("vnu_out lane %0d: beat flags differ from lane 0", lane));
  end

`endif

endmodule
