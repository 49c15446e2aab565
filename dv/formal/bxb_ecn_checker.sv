// ============================================================================
// bxb_ecn_checker.sv : per-message output rules of the elementary step
// ============================================================================

// The same checker is bound into bxb_ecn in simulation, where the rules are
// concurrent assertions, and instantiated by the proof wrapper, where
// FORMAL selects the single-expression form that the prover accepts.
module bxb_ecn_checker
  import bxb_pkg::*;
#(
    parameter  int unsigned SLOTS   = CNP_CHECKS,
    parameter  int unsigned NM_MAX  = 32,
    parameter  int unsigned SYMBOLS = 1 << SYM_W,
    localparam int unsigned SLOT_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned IDX_W   = $clog2(NM_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic              cur_load,
    input logic [SLOT_W-1:0] next_slot,
    input logic [  NM_W-1:0] next_nm,
    input logic              next_a_done,
    input logic              next_b_done,

    input logic                wr_valid,
    input logic   [SLOT_W-1:0] wr_slot,
    input logic   [ IDX_W-1:0] wr_index,
    input entry_t              wr_entry,
    input logic                fin_valid,
    input logic   [SLOT_W-1:0] fin_slot,
    input count_t              fin_count
);

  localparam int unsigned EXTRA = 4;
  localparam int unsigned AGE_W = NM_W + 1;

  // ==========================================================================
  // Shadow of each slot's message
  // ==========================================================================
  logic   [  SLOTS-1:0] open;
  logic   [  SLOTS-1:0] full;
  logic   [  AGE_W-1:0] age        [SLOTS];
  logic   [   NM_W-1:0] nm_of      [SLOTS];
  count_t               count      [SLOTS];
  ldr_t                 last_ldr   [SLOTS];
  logic   [SYMBOLS-1:0] seen       [SLOTS];
  logic                 wr_sym_ok;
  count_t               fin_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
      full <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        age[slot]      <= '0;
        nm_of[slot]    <= '0;
        count[slot]    <= '0;
        last_ldr[slot] <= '0;
        seen[slot]     <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (open[slot] && (age[slot] != '1)) begin
          age[slot] <= age[slot] + 1'b1;
        end
      end
      if (wr_valid) begin
        count[wr_slot]    <= count[wr_slot] + 1'b1;
        last_ldr[wr_slot] <= wr_entry.ldr;
        if (wr_sym_ok) begin
          seen[wr_slot][wr_entry.sym] <= 1'b1;
        end
      end
      if (fin_valid) begin
        open[fin_slot] <= 1'b0;
      end
      if (cur_load) begin
        open[next_slot]  <= 1'b1;
        full[next_slot]  <= next_a_done && next_b_done;
        age[next_slot]   <= '0;
        nm_of[next_slot] <= next_nm;
        count[next_slot] <= '0;
        seen[next_slot]  <= '0;
      end
    end
  end

  assign wr_sym_ok  = 32'(wr_entry.sym) < SYMBOLS;
  assign fin_expect = count[fin_slot] + COUNT_W'(wr_valid && (wr_slot == fin_slot));

  // ==========================================================================
  // Rules
  // ==========================================================================
`ifdef FORMAL
  p_write_open :
  assert property (@(posedge clk) !rst_n || !wr_valid || open[wr_slot]);

  p_finish_open :
  assert property (@(posedge clk) !rst_n || !fin_valid || open[fin_slot]);

  p_load_free :
  assert property (@(posedge clk)
      !rst_n || !cur_load || !open[next_slot] || (fin_valid && (fin_slot == next_slot)));

  p_symbol_range :
  assert property (@(posedge clk) !rst_n || !wr_valid || wr_sym_ok);

  p_sorted :
  assert property (@(posedge clk)
      !rst_n || !wr_valid || (count[wr_slot] == '0) || (wr_entry.ldr >= last_ldr[wr_slot]));

  p_distinct :
  assert property (@(posedge clk) !rst_n || !wr_valid || !seen[wr_slot][wr_entry.sym]);

  p_index :
  assert property (@(posedge clk) !rst_n || !wr_valid || (COUNT_W'(wr_index) == count[wr_slot]));

  p_count_max :
  assert property (@(posedge clk)
      !rst_n || !wr_valid || (count[wr_slot] < COUNT_W'(nm_of[wr_slot])));

  p_finish_count :
  assert property (@(posedge clk)
      !rst_n || !fin_valid || ((fin_count == fin_expect) && (fin_count != '0)));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_progress
    p_progress :
    assert property (@(posedge clk)
        !rst_n || !open[slot] || !full[slot] || (age[slot] <= AGE_W'(nm_of[slot]) + AGE_W'(EXTRA)));
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  p_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> open[wr_slot])
  else $error("bxb_ecn: entry written for a slot without a check");

  p_finish_open :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> open[fin_slot])
  else $error("bxb_ecn: message finished twice");

  p_load_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_load |-> !open[next_slot] || (fin_valid && (fin_slot == next_slot)))
  else $error("bxb_ecn: check loaded into a slot still being written");

  p_symbol_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_sym_ok)
  else $error("bxb_ecn: symbol outside the field");

  p_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && (count[wr_slot] != '0) |-> (wr_entry.ldr >= last_ldr[wr_slot]))
  else $error("bxb_ecn: entry below the previous one of its message");

  p_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !seen[wr_slot][wr_entry.sym])
  else $error("bxb_ecn: symbol written twice in one message");

  p_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (COUNT_W'(wr_index) == count[wr_slot]))
  else $error("bxb_ecn: entry index skips or repeats");

  p_count_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (count[wr_slot] < COUNT_W'(nm_of[wr_slot])))
  else $error("bxb_ecn: more than nm entries in one message");

  p_finish_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> (fin_count == fin_expect) && (fin_count != '0))
  else $error("bxb_ecn: final count differs from the entries written");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_progress
    p_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        open[slot] && full[slot] |-> (age[slot] <= AGE_W'(nm_of[slot]) + AGE_W'(EXTRA)))
    else $error("bxb_ecn: message of slot %0d open past nm+4 cycles", slot);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
