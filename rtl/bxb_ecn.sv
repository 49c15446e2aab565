// ============================================================================
// bxb_ecn.sv : elementary check-node step over a sorted frontier
// ============================================================================

module bxb_ecn
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_DEFAULT,
    parameter  int unsigned SLOTS  = CNP_CHECKS,
    localparam int unsigned NM_MAX = CFG.nm_max,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned IDX_W  = $clog2(NM_MAX)
) (
    input logic clk,
    input logic rst_n,

    output logic   [SLOT_W-1:0] next_slot,
    output logic                next_lap,
    input  logic                next_arrived,
    input  logic                next_active,
    input  logic   [  NM_W-1:0] next_nm,
    input  logic                next_minmax,
    input  ldr_t   [       1:0] next_a_ldr,
    input  count_t              next_a_count,
    input  logic                next_a_done,
    input  ldr_t   [       1:0] next_b_ldr,
    input  count_t              next_b_count,
    input  logic                next_b_done,
    input  logic                next_room,
    output logic                take,
    output logic                busy,

    output logic   [SLOT_W-1:0]          cur_slot,
    output logic                         cur_load,
    output logic   [       2:0][IDX_W:0] a_rows,
    input  ldr_t   [       2:0]          a_ldr,
    input  sym_t                         a_sym,
    input  count_t                       a_count,
    input  logic                         a_done,
    output logic   [       2:0][IDX_W:0] b_cols,
    input  ldr_t   [       2:0]          b_ldr,
    input  sym_t                         b_sym,
    input  count_t                       b_count,
    input  logic                         b_done,

    output logic                wr_valid,
    output logic   [SLOT_W-1:0] wr_slot,
    output logic   [ IDX_W-1:0] wr_index,
    output entry_t              wr_entry,
    output logic                fin_valid,
    output logic   [SLOT_W-1:0] fin_slot,
    output count_t              fin_count
);

  localparam int unsigned BUBBLES = CFG.ecn_bubbles;
  localparam int unsigned VALUE_W = LDR_W + 1;
  localparam int unsigned SYMBOLS = 1 << SYM_W;
  localparam int unsigned EXTRA = 4;
  localparam int unsigned LEFT_W = $clog2(NM_MAX + EXTRA + 1);
  localparam int unsigned EXTRACT_MAX = NM_MAX + EXTRA;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [IDX_W:0] pos_t;
  typedef logic [VALUE_W-1:0] value_t;

  typedef struct packed {
    logic   valid;
    idx_t   row;
    idx_t   col;
    value_t value;
    value_t value_right;
    logic   right_ok;
    value_t value_down;
    logic   down_ok;
    logic   right_free;
    logic   down_free;
  } bubble_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic ldr_t ldr_at(input ldr_t ldr, input pos_t pos);
    return (pos < pos_t'(NM_MAX)) ? ldr : '0;
  endfunction

  // An index is settled once it exists or the message is complete
  function automatic logic settled(input pos_t pos, input count_t count, input logic done);
    return (COUNT_W'(pos) < count) || done || (pos >= pos_t'(NM_MAX));
  endfunction

  function automatic logic precedes(input logic valid, input value_t old_value, input idx_t old_row,
                                    input value_t value, input pos_t row);
    return valid && ({old_value, 1'b0, old_row} < {value, row});
  endfunction

  // Sum and maximum side by side, one AND-OR level picks the result
  function automatic value_t pair_value(input logic minmax, input ldr_t a, input ldr_t b);
    value_t sum;
    logic   a_larger;
    logic   pick_sum;
    logic   pick_a;
    logic   pick_b;
    sum      = value_t'(a) + value_t'(b);
    a_larger = (a >= b);
    pick_sum = !minmax;
    pick_a   = minmax && a_larger;
    pick_b   = minmax && !a_larger;
    return ({VALUE_W{pick_sum}} & sum) | ({VALUE_W{pick_a}} & value_t'(a))
         | ({VALUE_W{pick_b}} & value_t'(b));
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  bubble_t [BUBBLES-1:0] bubble;
  bubble_t [BUBBLES-1:0] bubble_next;
  logic    [BUBBLES-1:0] bubble_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid bits are kept apart, on the free-running clock
  bubble_t [BUBBLES-1:0] bubble_data;
  /* verilator lint_on UNUSEDSIGNAL */
  count_t                row_count    [NM_MAX];
  logic                  first;
  logic    [ LEFT_W-1:0] left;
  logic    [   NM_W-1:0] cur_nm;
  logic                  cur_minmax;

  // ==========================================================================
  // Extraction loop
  // ==========================================================================
  bubble_t               head;
  pos_t                  row0;
  pos_t                  row1;
  pos_t                  row2;
  pos_t                  col0;
  pos_t                  col1;
  pos_t                  col2;
  ldr_t                  a_ldr0;
  ldr_t                  a_ldr1;
  ldr_t                  a_ldr2;
  ldr_t                  b_ldr0;
  ldr_t                  b_ldr1;
  ldr_t                  b_ldr2;
  count_t                count_above;
  count_t                count_below;
  count_t                count_below2;
  logic                  ins_right;
  logic                  ins_down;
  logic                  wait_right;
  logic                  wait_down;
  logic                  stop_now;
  logic                  stop_pair;
  logic                  extract;
  logic                  last_cap;
  logic                  empty_after;
  logic                  finish;
  bubble_t               right;
  bubble_t               down;
  bubble_t [BUBBLES-1:0] kept;
  bubble_t               ins_x;
  bubble_t               ins_y;
  logic                  right_first;

  logic    [  BUBBLES:0] right_before;
  logic    [  BUBBLES:0] down_before;
  logic    [  BUBBLES:0] valid_before;
  logic    [  BUBBLES:0] x_before;
  logic    [  BUBBLES:0] y_before;

  always_comb begin
    bubble = bubble_data;
    for (int k = 0; k < BUBBLES; k++) begin
      bubble[k].valid = bubble_valid[k];
    end
  end

  assign head         = bubble[0];
  assign row0         = pos_t'(head.row);
  assign row1         = row0 + 1'b1;
  assign row2         = row0 + pos_t'(2);
  assign col0         = pos_t'(head.col);
  assign col1         = col0 + 1'b1;
  assign col2         = col0 + pos_t'(2);

  // The operands are read outside at the head's rows and columns
  assign a_rows       = {row2, row1, row0};
  assign b_cols       = {col2, col1, col0};
  assign a_ldr0       = a_ldr[0];
  assign a_ldr1       = ldr_at(a_ldr[1], row1);
  assign a_ldr2       = ldr_at(a_ldr[2], row2);
  assign b_ldr0       = b_ldr[0];
  assign b_ldr1       = ldr_at(b_ldr[1], col1);
  assign b_ldr2       = ldr_at(b_ldr[2], col2);

  // Each bubble keeps its staircase test in two free flags, set from the row
  // counts when it is made and updated as its neighbours leave, so the
  // extraction decision needs no row-count lookup.
  assign count_above  = (head.row != '0) ? row_count[head.row-1'b1] : '0;
  assign count_below  = (row1 < pos_t'(NM_MAX)) ? row_count[idx_t'(row1)] : '0;
  assign count_below2 = (row2 < pos_t'(NM_MAX)) ? row_count[idx_t'(row2)] : '0;
  assign ins_right    = head.right_ok && head.right_free;
  assign ins_down     = head.down_ok && head.down_free;

  // Entry-level chaining: wait only for an entry a new bubble needs
  assign wait_right   = ins_right && !settled(col2, b_count, b_done);
  assign wait_down    = ins_down && !settled(row2, a_count, a_done);
  assign stop_now     = busy && stop_pair;
  assign extract      = busy && !stop_now && !wait_right && !wait_down;
  assign last_cap     = (left == LEFT_W'(1));
  assign empty_after  = !bubble[1].valid && !ins_right && !ins_down;
  assign finish       = stop_now || (extract && (last_cap || empty_after));

  // Successor bubbles carry the values of their own successors
  always_comb begin
    right             = '0;
    right.valid       = 1'b1;
    right.row         = head.row;
    right.col         = idx_t'(col1);
    right.value       = head.value_right;
    right.value_right = pair_value(cur_minmax, a_ldr0, b_ldr2);
    right.right_ok    = COUNT_W'(col2) < b_count;
    right.value_down  = pair_value(cur_minmax, a_ldr1, b_ldr1);
    right.down_ok     = head.down_ok;
    right.right_free  = (head.row == '0) || (count_above > COUNT_W'(col2));
    right.down_free   = count_below >= COUNT_W'(col1);

    down              = '0;
    down.valid        = 1'b1;
    down.row          = idx_t'(row1);
    down.col          = head.col;
    down.value        = head.value_down;
    down.value_right  = pair_value(cur_minmax, a_ldr1, b_ldr1);
    down.right_ok     = head.right_ok;
    down.value_down   = pair_value(cur_minmax, a_ldr2, b_ldr0);
    down.down_ok      = COUNT_W'(row2) < a_count;
    down.right_free   = 1'b0;
    down.down_free    = (head.col == '0) || (count_below2 >= COUNT_W'(col0));
  end

  // Extracting (r, c) frees the right step of (r+1, c-1) and the down step
  // of (r-1, c+1)
  always_comb begin
    kept = bubble;
    for (int m = 1; m < BUBBLES; m++) begin
      if ((pos_t'(bubble[m].row) == row1) && (pos_t'(bubble[m].col) + 1'b1 == col0)) begin
        kept[m].right_free = 1'b1;
      end
      if ((pos_t'(bubble[m].row) + 1'b1 == row0) && (pos_t'(bubble[m].col) == col1)) begin
        kept[m].down_free = 1'b1;
      end
    end
  end

  // Positions against the remaining bubbles, compared before the choice
  always_comb begin
    right_before = '0;
    down_before  = '0;
    valid_before = '0;
    for (int m = 1; m < BUBBLES; m++) begin
      right_before[m] =
          precedes(bubble[m].valid, bubble[m].value, bubble[m].row, head.value_right, row0);
      down_before[m] =
          precedes(bubble[m].valid, bubble[m].value, bubble[m].row, head.value_down, row1);
      valid_before[m] = bubble[m].valid;
    end
  end

  assign right_first = (head.value_right <= head.value_down);

  always_comb begin
    ins_x    = '0;
    ins_y    = '0;
    x_before = valid_before;
    y_before = valid_before;
    if (ins_right && ins_down) begin
      ins_x    = right_first ? right : down;
      ins_y    = right_first ? down : right;
      x_before = right_first ? right_before : down_before;
      y_before = right_first ? down_before : right_before;
    end else if (ins_right) begin
      ins_x    = right;
      x_before = right_before;
    end else if (ins_down) begin
      ins_x    = down;
      x_before = down_before;
    end
    x_before[0]       = 1'b1;
    y_before[0]       = 1'b1;
    x_before[BUBBLES] = 1'b0;
    y_before[BUBBLES] = 1'b0;
  end

  // Merge: drop the head, place X then Y among the rest
  always_comb begin
    bubble_next[0] = x_before[1] ? kept[1] : ins_x;
    for (int k = 1; k < BUBBLES; k++) begin
      if (x_before[k+1]) begin
        bubble_next[k] = (k + 1 < BUBBLES) ? kept[(k+1)%BUBBLES] : '0;
      end else if (x_before[k]) begin
        bubble_next[k] = ins_x;
      end else if (y_before[k]) begin
        bubble_next[k] = kept[k];
      end else if (y_before[k-1]) begin
        bubble_next[k] = ins_y;
      end else begin
        bubble_next[k] = (k > 1) ? kept[k-1] : '0;
      end
    end
  end

  // ==========================================================================
  // Check sequencing
  // ==========================================================================
  logic    next_ready;
  logic    start;
  logic    skip;
  bubble_t init;

  assign next_ready = next_arrived && next_active && next_room
                   && (next_a_count != '0) && ((next_a_count > COUNT_W'(1)) || next_a_done)
                   && (next_b_count != '0) && ((next_b_count > COUNT_W'(1)) || next_b_done);
  assign start = next_ready && (!busy || finish);
  assign skip = next_arrived && !next_active;
  assign cur_load = start;
  assign take = start || skip;

  always_comb begin
    init             = '0;
    init.valid       = 1'b1;
    init.value       = pair_value(next_minmax, next_a_ldr[0], next_b_ldr[0]);
    init.value_right = pair_value(next_minmax, next_a_ldr[0], next_b_ldr[1]);
    init.right_ok    = next_b_count > COUNT_W'(1);
    init.value_down  = pair_value(next_minmax, next_a_ldr[1], next_b_ldr[0]);
    init.down_ok     = next_a_count > COUNT_W'(1);
    init.right_free  = 1'b1;
    init.down_free   = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= 1'b0;
      first        <= 1'b0;
      left         <= '0;
      cur_nm       <= '0;
      cur_minmax   <= 1'b0;
      cur_slot     <= '0;
      next_slot    <= '0;
      next_lap     <= 1'b0;
      bubble_valid <= '0;
    end else begin
      if (start || skip) begin
        if (next_slot == SLOT_W'(SLOTS - 1)) begin
          next_slot <= '0;
          next_lap  <= !next_lap;
        end else begin
          next_slot <= next_slot + 1'b1;
        end
      end
      if (start) begin
        busy         <= 1'b1;
        first        <= 1'b1;
        left         <= LEFT_W'(next_nm) + LEFT_W'(EXTRA);
        cur_nm       <= next_nm;
        cur_minmax   <= next_minmax;
        cur_slot     <= next_slot;
        bubble_valid <= BUBBLES'(1);
      end else if (finish) begin
        busy         <= 1'b0;
        bubble_valid <= '0;
      end else if (extract) begin
        first <= 1'b0;
        left  <= left - 1'b1;
        for (int k = 0; k < BUBBLES; k++) begin
          bubble_valid[k] <= bubble_next[k].valid;
        end
      end
    end
  end

  // Frontier data
  logic frontier_load;
  logic clk_frontier;

  assign frontier_load = start || (extract && !finish);

  bxb_clk_gate u_frontier_gate (
      .clk        (clk),
      .enable     (frontier_load),
      .test_enable(1'b0),
      .clk_gated  (clk_frontier)
  );

  always_ff @(posedge clk_frontier) begin
    if (start) begin
      bubble_data    <= '0;
      bubble_data[0] <= init;
    end else begin
      bubble_data <= bubble_next;
    end
  end

  // Row counts are cleared with the frontier when a check starts
  logic clk_rows;

  bxb_clk_gate u_rows_gate (
      .clk        (clk),
      .enable     (start || extract),
      .test_enable(1'b0),
      .clk_gated  (clk_rows)
  );

  always_ff @(posedge clk_rows or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NM_MAX; r++) begin
        row_count[r] <= '0;
      end
    end else if (start) begin
      for (int r = 0; r < NM_MAX; r++) begin
        row_count[r] <= '0;
      end
    end else begin
      row_count[head.row] <= COUNT_W'(col1);
    end
  end

  // ==========================================================================
  // Extracted pair
  // ==========================================================================
  logic              pair_valid;
  logic              pair_first;
  logic              pair_last;
  logic [SLOT_W-1:0] pair_slot;
  logic [  NM_W-1:0] pair_nm;
  sym_t              pair_sym;
  ldr_t              pair_ldr;
  logic              pair_seen;
  sym_t              extract_sym;
  logic              extract_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
      pair_first <= 1'b0;
      pair_last  <= 1'b0;
      pair_slot  <= '0;
      pair_nm    <= '0;
    end else begin
      pair_valid <= extract;
      if (extract) begin
        pair_first <= first;
        pair_last  <= last_cap || empty_after;
        pair_slot  <= cur_slot;
        pair_nm    <= cur_nm;
      end
    end
  end

  assign extract_sym = a_sym ^ b_sym;

  logic clk_pair;

  bxb_clk_gate u_pair_gate (
      .clk        (clk),
      .enable     (extract),
      .test_enable(1'b0),
      .clk_gated  (clk_pair)
  );

  always_ff @(posedge clk_pair) begin
    pair_sym  <= extract_sym;
    pair_ldr  <= (head.value > value_t'(LDR_MAX)) ? ldr_t'(LDR_MAX) : ldr_t'(head.value);
    pair_seen <= extract_seen;
  end

  // ==========================================================================
  // Duplicate filter and distinct count
  // ==========================================================================
  // The emitted set is cleared by masking it on the first pair of a check,
  // so back-to-back checks lose no cycle.
  logic   [SYMBOLS-1:0] emitted;
  logic                 closed;
  count_t               distinct;
  logic                 live;
  logic                 dup;
  logic                 emit;
  logic                 reach;
  logic                 close;
  count_t               base;

  // The duplicate test is looked up as the pair is extracted, against the
  // set as it stands after the pair now in the filter, so the stop decision
  // does not wait for a 256-way read.
  assign extract_seen = !first && (live ? ((!pair_first && emitted[extract_sym])
                                          || (pair_sym == extract_sym)) : emitted[extract_sym]);

  assign live = pair_valid && (pair_first || !closed);
  assign dup = pair_seen;
  assign emit = live && !dup;
  assign base = pair_first ? '0 : distinct;
  assign reach = emit && (base + 1'b1 == COUNT_W'(pair_nm));
  assign close = live && (reach || pair_last);

  // The nm-th distinct entry ends the check in the same cycle, so the step
  // spends one cycle past that extraction and never more than nm+4 in all.
  assign stop_pair = reach && !pair_last && (pair_slot == cur_slot);

  logic clk_emitted;

  bxb_clk_gate u_emitted_gate (
      .clk        (clk),
      .enable     (live),
      .test_enable(1'b0),
      .clk_gated  (clk_emitted)
  );

  always_ff @(posedge clk_emitted) begin
    emitted <= (pair_first ? '0 : emitted) | (SYMBOLS'(1) << pair_sym);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed   <= 1'b1;
      distinct <= '0;
    end else begin
      if (live) begin
        distinct <= base + COUNT_W'(emit);
        closed   <= close;
      end
    end
  end

  assign wr_valid  = emit;
  assign wr_slot   = pair_slot;
  assign wr_index  = idx_t'(base);
  assign wr_entry  = '{sym: pair_sym, ldr: pair_ldr};
  assign fin_valid = close;
  assign fin_slot  = pair_slot;
  assign fin_count = base + COUNT_W'(emit);

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  // A staircase of n cells has at most d+1 corners, with d(d+1)/2 <= n
  /* verilator coverage_off */
  function automatic int unsigned corners_max(input int unsigned cells);
    int unsigned depth;
    depth = 0;
    while ((depth + 1) * (depth + 2) / 2 <= cells) begin
      depth++;
    end
    return depth + 1;
  endfunction
  /* verilator coverage_on */

  if (corners_max(EXTRACT_MAX) > BUBBLES) begin : g_bubbles_short
    $error(
        "bxb_ecn: %0d bubbles cannot hold the frontier of %0d extractions", BUBBLES, EXTRACT_MAX
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [5:0] extracted;
  int         occupancy;
  int         occupancy_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extracted <= '0;
    end else if (start) begin
      extracted <= '0;
    end else if (extract) begin
      extracted <= extracted + 1'b1;
    end
  end

  always_comb begin
    occupancy = 0;
    for (int k = 0; k < BUBBLES; k++) begin
      occupancy += int'(bubble[k].valid);
    end
    occupancy_next = occupancy - 1 + int'(ins_right) + int'(ins_down);
  end

  // Mode and operands of the pair in the output stage
  logic pair_minmax;
  ldr_t pair_a_ldr;
  ldr_t pair_b_ldr;
  int unsigned pair_sum;

  assign pair_sum = 32'(pair_a_ldr) + 32'(pair_b_ldr);

  always_ff @(posedge clk) begin
    if (extract) begin
      pair_minmax <= cur_minmax;
      pair_a_ldr  <= a_ldr0;
      pair_b_ldr  <= b_ldr0;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_nm_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (next_nm >= NM_W'(1)) && (32'(next_nm) <= NM_MAX))
  else $error("bxb_ecn: nm out of range");

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> head.valid)
  else $error("bxb_ecn: busy with an empty frontier");

  a_frontier_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> (occupancy >= 1) && (bubble[occupancy-1].valid))
  else $error("bxb_ecn: frontier not packed");

  a_frontier_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      extract |-> (occupancy_next <= BUBBLES) && (32'(extracted) < EXTRACT_MAX))
  else
    $error("bxb_ecn: frontier past %0d bubbles or more than %0d extractions", BUBBLES, EXTRACT_MAX);

  a_seen_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> (pair_seen == (!pair_first && emitted[pair_sym])))
  else $error("bxb_ecn: early duplicate lookup disagrees with the emitted set");

  a_free_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> (head.right_free == ((head.row == '0) || (count_above > COUNT_W'(col1))))
            && (head.down_free == ((head.col == '0) || (count_below >= COUNT_W'(col0)))))
  else $error("bxb_ecn: free flags disagree with the row counts");

  a_frontier_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> (occupancy < 2) || (bubble[0].value <= bubble[1].value))
  else $error("bxb_ecn: frontier head not the smallest");

  a_operand_known :
  assert property (@(posedge clk) disable iff (!rst_n) extract |-> !$isunknown(
      {a_ldr[0], a_sym, b_ldr[0], b_sym}
  ))
  else $error("bxb_ecn: extracted pair reads an unwritten entry");

  a_first_ldr_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && (wr_index == '0) |-> (wr_entry.ldr == '0))
  else $error("bxb_ecn: first output entry not at LDR 0");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> (fin_count >= COUNT_W'(1)) && (fin_count <= COUNT_W'(pair_nm)))
  else $error("bxb_ecn: output count out of range");

  a_mode_held :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !finish |=> $stable(cur_minmax))
  else $error("bxb_ecn: mode changed inside a check");

  a_head_value :
  assert property (@(posedge clk) disable iff (!rst_n) extract |-> (head.value == pair_value(
      cur_minmax, a_ldr0, b_ldr0
  )))
  else $error("bxb_ecn: head value disagrees with its operands");

  a_minmax_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && pair_minmax |-> ((wr_entry.ldr == pair_a_ldr) || (wr_entry.ldr == pair_b_ldr))
      && (wr_entry.ldr >= pair_a_ldr) && (wr_entry.ldr >= pair_b_ldr))
  else $error("bxb_ecn: min-max entry is not the larger operand LDR of its pair");

  a_sum_operands :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !pair_minmax
      |-> (32'(wr_entry.ldr) == ((pair_sum > LDR_MAX) ? LDR_MAX : pair_sum)))
  else $error("bxb_ecn: EMS entry is not the saturated sum of its pair");
  /* verilator lint_on SYNCASYNCNET */

  ldr_t last_ldr;
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      last_ldr <= wr_entry.ldr;
    end
  end

  a_output_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && (wr_index != '0) |-> (wr_entry.ldr >= last_ldr))
  else $error("bxb_ecn: output not sorted by LDR");
`endif

endmodule
