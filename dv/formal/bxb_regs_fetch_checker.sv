// ============================================================================
// bxb_regs_fetch_checker.sv : descriptor fetch order of both rings
// ============================================================================

// Bound into bxb_regs_fetch in simulation and instantiated by the proof
// wrapper, where FORMAL selects the single-expression form.
module bxb_regs_fetch_checker
  import bxb_pkg::*;
  import bxb_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [RINGS-1:0] ring_enable,
    input ring_log2_t             ring_log2   [RINGS],
    input ring_idx_t              ring_prod   [RINGS],
    input logic       [RINGS-1:0] ring_clear,
    input logic       [RINGS-1:0] ring_pending,
    input logic                   alloc,
    input logic                   alloc_ring,
    input ring_idx_t              alloc_slot,
    input logic       [SEQ_W-1:0] seq_alloc,
    input logic                   desc_last,
    input logic                   out_valid,
    input logic       [SEQ_W-1:0] out_seq
);

  // ==========================================================================
  // Shadow pointers
  // ==========================================================================
  ring_idx_t             expect_slot[RINGS];
  logic      [SEQ_W-1:0] expect_seq;
  logic      [SEQ_W-1:0] delivered;
  logic      [SEQ_W-1:0] out_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_seq <= '0;
      delivered  <= '0;
      out_expect <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        expect_slot[ring] <= '0;
      end
    end else begin
      if (alloc) begin
        expect_seq <= expect_seq + 1'b1;
        expect_slot[alloc_ring] <= (expect_slot[alloc_ring] + 1'b1) & ring_mask(
            ring_log2[alloc_ring]
        );
      end
      if (desc_last) begin
        delivered  <= delivered + 1'b1;
        out_expect <= delivered;
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          expect_slot[ring] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
`ifdef FORMAL
  p_fetch_in_order :
  assert property (@(posedge clk) !rst_n || !alloc || (alloc_slot == expect_slot[alloc_ring]));

  p_fetch_posted :
  assert property (@(posedge clk)
      !rst_n || !alloc || (ring_enable[alloc_ring] && (alloc_slot != ring_prod[alloc_ring])));

  p_fetch_priority :
  assert property (@(posedge clk) !rst_n || !alloc || !alloc_ring || !ring_pending[0]);

  p_seq_alloc :
  assert property (@(posedge clk) !rst_n || (seq_alloc == expect_seq));

  p_seq_delivered :
  assert property (@(posedge clk) !rst_n || !out_valid || (out_seq == out_expect));

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_pending
    p_pending :
    assert property (@(posedge clk)
        !rst_n || (ring_pending[ring] == (ring_enable[ring]
                                          && (expect_slot[ring] != ring_prod[ring]))));

    p_clear_stopped :
    assert property (@(posedge clk) !rst_n || !ring_clear[ring] || !ring_enable[ring]);
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  p_fetch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> (alloc_slot == expect_slot[alloc_ring]))
  else $error("bxb_regs_fetch: descriptor slot fetched out of order");

  p_fetch_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> ring_enable[alloc_ring] && (alloc_slot != ring_prod[alloc_ring]))
  else $error("bxb_regs_fetch: slot fetched that the host has not posted");

  p_fetch_priority :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && alloc_ring |-> !ring_pending[0])
  else $error("bxb_regs_fetch: ring 1 served while ring 0 waits");

  p_seq_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) seq_alloc == expect_seq)
  else $error("bxb_regs_fetch: sequence number skips or repeats");

  p_seq_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_seq == out_expect))
  else $error("bxb_regs_fetch: descriptor delivered out of order");

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_pending
    p_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_pending[ring] == (ring_enable[ring] && (expect_slot[ring] != ring_prod[ring])))
    else $error("bxb_regs_fetch: posted slot of ring %0d not seen", ring);

    p_clear_stopped :
    assert property (@(posedge clk) disable iff (!rst_n) ring_clear[ring] |-> !ring_enable[ring])
    else $error("bxb_regs_fetch: ring %0d cleared while it fetches", ring);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
