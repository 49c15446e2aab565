// ============================================================================
// bxb_regs_cpl_checker.sv : completion ring order and ownership
// ============================================================================

// Bound into bxb_regs_cpl in simulation and instantiated by the proof
// wrapper, where FORMAL selects the single-expression form.
module bxb_regs_cpl_checker
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter type dma_cmd_t   = bxb_pkg::dma_cmd_t,
    parameter type dma_wdata_t = bxb_pkg::dma_wdata_t
) (
    input logic clk,
    input logic rst_n,

    input ring_log2_t             ring_log2     [RINGS],
    input logic       [RINGS-1:0] ring_clear,
    input logic       [     63:0] cq_base,
    input ring_log2_t             cq_log2,
    input ring_idx_t              cq_cons,
    input logic                   cq_clear,
    input logic       [SEQ_W-1:0] seq_retire,
    input logic                   retire_ring,
    input logic                   retired,
    input ring_idx_t              ring_cons     [RINGS],
    input ring_idx_t              cq_prod,
    input logic                   global_err,
    input logic                   cpl_cmd_valid,
    input dma_cmd_t               cpl_cmd,
    input logic                   cpl_data_valid,
    input dma_wdata_t             cpl_data
);

  // ==========================================================================
  // Shadow of the completion ring
  // ==========================================================================
  ring_idx_t             written;
  logic                  lap;
  logic      [SEQ_W-1:0] seq_expect;
  ring_idx_t             cons_expect[RINGS];
  ring_idx_t             cq_mask;
  cpl_t                  record;
  logic                  room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written    <= '0;
      lap        <= 1'b1;
      seq_expect <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        cons_expect[ring] <= '0;
      end
    end else begin
      if (retired) begin
        written    <= (written + 1'b1) & cq_mask;
        seq_expect <= seq_expect + 1'b1;
        if (((written + 1'b1) & cq_mask) == '0) begin
          lap <= !lap;
        end
        cons_expect[retire_ring] <= (cons_expect[retire_ring] + 1'b1) & ring_mask(
            ring_log2[retire_ring]
        );
      end
      if (cq_clear) begin
        written <= '0;
        lap     <= 1'b1;
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          cons_expect[ring] <= '0;
        end
      end
    end
  end

  assign cq_mask = ring_mask(cq_log2);
  assign record  = cpl_t'(cpl_data.data);
  assign room    = (((written + 1'b1) & cq_mask) != cq_cons);

  // ==========================================================================
  // Rules
  // ==========================================================================
`ifdef FORMAL
  p_write_room :
  assert property (@(posedge clk) !rst_n || !cpl_cmd_valid || room);

  p_write_halted :
  assert property (@(posedge clk) !rst_n || !cpl_cmd_valid || !global_err);

  p_prod :
  assert property (@(posedge clk) !rst_n || (cq_prod == written));

  p_seq_retire :
  assert property (@(posedge clk) !rst_n || (seq_retire == seq_expect));

  p_record_addr :
  assert property (@(posedge clk)
      !rst_n || !cpl_cmd_valid || (cpl_cmd.addr == cq_base + {52'd0, written, 4'd0}));

  p_record_order :
  assert property (@(posedge clk)
      !rst_n || !cpl_data_valid || ((record.seq == 16'(seq_expect)) && (record.phase == lap)));

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_cons
    p_ring_cons :
    assert property (@(posedge clk) !rst_n || (ring_cons[ring] == cons_expect[ring]));
  end

  p_clear_idle :
  assert property (@(posedge clk) !rst_n || !cq_clear || (!cpl_cmd_valid && !cpl_data_valid));
`else
  /* verilator lint_off SYNCASYNCNET */
  p_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_cmd_valid |-> room)
  else $error("bxb_regs_cpl: record written into a full completion ring");

  p_write_halted :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_cmd_valid |-> !global_err)
  else $error("bxb_regs_cpl: record written after a bus error");

  p_prod :
  assert property (@(posedge clk) disable iff (!rst_n) cq_prod == written)
  else $error("bxb_regs_cpl: completion producer skips or repeats");

  p_seq_retire :
  assert property (@(posedge clk) disable iff (!rst_n) seq_retire == seq_expect)
  else $error("bxb_regs_cpl: retirement sequence skips or repeats");

  p_record_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_cmd_valid |-> (cpl_cmd.addr == cq_base + {52'd0, written, 4'd0}))
  else $error("bxb_regs_cpl: record written to the wrong entry");

  p_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_data_valid |-> (record.seq == 16'(seq_expect)) && (record.phase == lap))
  else $error("bxb_regs_cpl: record out of order or with the wrong phase");

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_cons
    p_ring_cons :
    assert property (@(posedge clk) disable iff (!rst_n) ring_cons[ring] == cons_expect[ring])
    else $error("bxb_regs_cpl: consumer index of ring %0d skips or repeats", ring);
  end

  p_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cq_clear |-> !cpl_cmd_valid && !cpl_data_valid)
  else $error("bxb_regs_cpl: completion ring cleared while a record is written");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
