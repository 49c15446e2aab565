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

    input logic                cur_load,
    input logic   [SLOT_W-1:0] next_slot,
    input logic   [  NM_W-1:0] next_nm,
    input logic                next_arrived,
    input logic                next_active,
    input logic                next_room,
    input count_t              next_a_count,
    input logic                next_a_done,
    input count_t              next_b_count,
    input logic                next_b_done,

    input logic                busy,
    input logic                extract,
    input logic   [SLOT_W-1:0] cur_slot,
    input sym_t                a_sym,
    input count_t              a_count,
    input logic                a_done,
    input sym_t                b_sym,
    input count_t              b_count,
    input logic                b_done,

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
  localparam int unsigned EXTRACT_W = $clog2(NM_MAX + EXTRA + 1);
  localparam int unsigned SLACK_W = 4;
  localparam int SLACK_MAX = 2 ** (SLACK_W - 1) - 1;
  localparam int SLACK_MIN = -SLACK_MAX - 1;

  typedef logic signed [SLACK_W-1:0] slack_t;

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
  // Lag of each entry behind the start of its check
  // ==========================================================================
  // Entry k of a check loaded in cycle S is due by S + 2 + k + d + w, with d
  // the duplicates and w the busy cycles without an extraction before it.
  // The slack of a slot is the due cycle of its next entry less the current
  // cycle: 1 after the load, then one less each cycle and one more for each
  // entry, duplicate and cycle without an extraction. It saturates, so that
  // a late step cannot wrap it back to a positive value.
  logic                   pair_valid;
  logic   [   SLOT_W-1:0] pair_slot;
  sym_t                   pair_sym;
  logic                   pair_dup;
  logic   [EXTRACT_W-1:0] extractions;
  slack_t                 slack        [SLOTS];
  count_t                 count_after;
  logic                   stop_write;
  logic                   wait_cycle;
  logic                   a_missing;
  logic                   b_missing;
  logic                   ready;
  logic                   start_missed;

  function automatic slack_t slack_step(input slack_t value, input int gain);
    int sum;
    sum = int'(value) + gain - 1;
    if (sum > SLACK_MAX) begin
      return slack_t'(SLACK_MAX);
    end
    if (sum < SLACK_MIN) begin
      return slack_t'(SLACK_MIN);
    end
    return slack_t'(sum);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid   <= 1'b0;
      pair_slot    <= '0;
      pair_sym     <= '0;
      extractions  <= '0;
      start_missed <= 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slack[slot] <= '0;
      end
    end else begin
      pair_valid   <= extract;
      start_missed <= ready && !cur_load;
      if (extract) begin
        pair_slot <= cur_slot;
        pair_sym  <= a_sym ^ b_sym;
      end

      if (cur_load) begin
        extractions <= '0;
      end else if (extract && (extractions != '1)) begin
        extractions <= extractions + 1'b1;
      end

      for (int slot = 0; slot < SLOTS; slot++) begin
        if (open[slot]) begin
          slack[slot] <= slack_step(
              slack[slot],
              int'(wr_valid && (wr_slot == SLOT_W'(slot)))
              + int'(pair_valid && pair_dup && (pair_slot == SLOT_W'(slot)))
              + int'(busy && !extract && (cur_slot == SLOT_W'(slot)))
          );
        end
      end
      if (cur_load) begin
        slack[next_slot] <= slack_t'(1);
      end
    end
  end

  assign pair_dup = (32'(pair_sym) < SYMBOLS) && seen[pair_slot][pair_sym%SYMBOLS];

  // The cycle that writes entry nm of the check in extraction ends it
  // without an extraction
  assign count_after = COUNT_W'(wr_index) + 1'b1;
  assign stop_write = wr_valid && (wr_slot == cur_slot) && (count_after == COUNT_W'(nm_of[cur_slot]));
  assign wait_cycle = busy && !extract && !stop_write;

  // Extraction j reads rows and columns up to j + 2
  assign a_missing = !a_done && (a_count <= COUNT_W'(extractions) + COUNT_W'(2));
  assign b_missing = !b_done && (b_count <= COUNT_W'(extractions) + COUNT_W'(2));

  assign ready = next_arrived && next_active && next_room
              && ((next_a_count > COUNT_W'(1)) || (next_a_done && (next_a_count != '0)))
              && ((next_b_count > COUNT_W'(1)) || (next_b_done && (next_b_count != '0)));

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

  p_lag :
  assert property (@(posedge clk) !rst_n || !wr_valid || (slack[wr_slot] >= 0));

  p_pair_written :
  assert property (@(posedge clk)
      !rst_n || !pair_valid || !open[pair_slot] || pair_dup
      || (wr_valid && (wr_slot == pair_slot) && (wr_entry.sym == pair_sym)));

  p_write_pair :
  assert property (@(posedge clk)
      !rst_n || !wr_valid || (pair_valid && (wr_slot == pair_slot) && (wr_entry.sym == pair_sym)));

  p_wait :
  assert property (@(posedge clk) !rst_n || !wait_cycle || a_missing || b_missing);

  p_start :
  assert property (@(posedge clk) !rst_n || !ready || cur_load || busy);

  p_start_held :
  assert property (@(posedge clk) !rst_n || !start_missed || busy);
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

  p_lag :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (slack[wr_slot] >= 0))
  else
    $error(
        "bxb_ecn: entry %0d of slot %0d written after its bound (slack %0d)",
        wr_index,
        wr_slot,
        slack[wr_slot]
    );

  p_pair_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid && open[pair_slot] && !pair_dup
      |-> wr_valid && (wr_slot == pair_slot) && (wr_entry.sym == pair_sym))
  else $error("bxb_ecn: extracted pair neither written nor a duplicate");

  p_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> pair_valid && (wr_slot == pair_slot) && (wr_entry.sym == pair_sym))
  else $error("bxb_ecn: entry written without the pair extracted before it");

  p_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycle |-> a_missing || b_missing)
  else
    $error(
        "bxb_ecn: no extraction after %0d with every operand entry up to %0d present",
        extractions,
        extractions + 2
    );

  p_start :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> cur_load || busy)
  else $error("bxb_ecn: ready check not started by an idle step");

  p_start_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_missed |-> busy)
  else $error("bxb_ecn: step ended a check without starting the ready one");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
