// ============================================================================
// bxb_intrinsic_lane.sv : bubble search of one lane's intrinsic lists
// ============================================================================

module bxb_intrinsic_lane
  import bxb_pkg::*;
#(
    parameter cfg_t        CFG         = CFG_DEFAULT,
    parameter type         chan_t      = bxb_pkg::chan_t,
    parameter type         load_beat_t = bxb_pkg::load_beat_t,
    parameter int unsigned FIFO_DEPTH  = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  field_e                                          field,
    input  logic       [    NM_W-1:0]                       nm,
    input  logic                                            in_valid,
    output logic                                            in_ready,
    input  logic       [SYMIDX_W-1:0]                       in_node,
    input  chan_t                                           in_chan,
    // Bit index at each sorted position, ordered by (magnitude, index)
    input  logic       [BITS_MAX-1:0][$clog2(BITS_MAX)-1:0] in_bits,
    output logic                                            load_valid,
    output load_beat_t                                      load_beat,
    output logic                                            idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // After j extractions the frontier holds at most j + 1 sets and only the
  // nm - j smallest can still be extracted, so (nm + 1) / 2 slots suffice.
  localparam int unsigned FRONTIER = (CFG.nm_max + 1) / 2;
  localparam int unsigned METRIC_W = LCH_W;
  localparam int unsigned SIZE_W = $clog2(BITS_MAX + 1);
  localparam int unsigned POS_W = $clog2(BITS_MAX);
  localparam int unsigned SLOT_W = $clog2(BEAT_ENTRIES);

  typedef struct packed {
    logic [SYMIDX_W-1:0]            node;
    chan_t                          chan;
    logic [BITS_MAX-1:0][POS_W-1:0] bits;
  } item_t;

  // A flip set over sorted bit positions, keyed by (sum, size, W) with W
  // the mask itself
  typedef struct packed {
    logic [METRIC_W-1:0] metric;
    logic [SIZE_W-1:0]   count;
    logic [BITS_MAX-1:0] mask;
  } set_key_t;

  // A set also carries the magnitudes at top and top + 1, looked up when it
  // is made, so that its children need no lookup on the frontier loop
  typedef struct packed {
    logic             valid;
    set_key_t         key;
    logic [POS_W-1:0] top;
    logic             has_next;
    logic [LDR_W-1:0] mag_top;
    logic [LDR_W-1:0] mag_next;
  } set_t;

  typedef struct packed {
    logic [SYMIDX_W-1:0]            node;
    chan_t                          chan;
    sym_t                           hard;
    logic [BITS_MAX-1:0][LDR_W-1:0] mags;
    logic [BITS_MAX-1:0][POS_W-1:0] bits;
  } context_t;

  logic [POS_W:0] field_m;
  logic [BITS_MAX-1:0] field_mask;

  always_comb begin
    case (field)
      GF16: begin
        field_m    = (POS_W + 1)'(4);
        field_mask = 8'h0f;
      end
      GF64: begin
        field_m    = (POS_W + 1)'(6);
        field_mask = 8'h3f;
      end
      default: begin
        field_m    = (POS_W + 1)'(8);
        field_mask = 8'hff;
      end
    endcase
  end

  // ==========================================================================
  // Symbol FIFO
  // ==========================================================================
  item_t                            fifo_in;
  item_t                            fifo_out;
  logic                             fifo_valid;
  logic                             fifo_pop;
  logic  [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  assign fifo_in.node = in_node;
  assign fifo_in.chan = in_chan;
  assign fifo_in.bits = in_bits;

  bxb_fifo #(
      .T    (item_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Sorted magnitudes
  // ==========================================================================
  context_t prep_d;
  context_t prep;
  logic     prep_valid;
  logic     take;

  always_comb begin
    prep_d.node = fifo_out.node;
    prep_d.chan = fifo_out.chan;
    prep_d.hard = fifo_out.chan.hard & field_mask;
    prep_d.bits = fifo_out.bits;
    for (int t = 0; t < BITS_MAX; t++) begin
      prep_d.mags[t] = fifo_out.chan.mag[fifo_out.bits[t]];
    end
  end

  logic prep_load;
  logic prep_clk;

  assign fifo_pop  = !prep_valid || take;
  assign prep_load = fifo_pop && fifo_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid <= 1'b0;
    end else if (fifo_pop) begin
      prep_valid <= fifo_valid;
    end
  end

  bxb_clk_gate u_prep_gate (
      .clk        (clk),
      .enable     (prep_load),
      .test_enable(1'b0),
      .clk_gated  (prep_clk)
  );

  always_ff @(posedge prep_clk) begin
    prep <= prep_d;
  end

  // ==========================================================================
  // Search control
  // ==========================================================================
  // The context of the next symbol loads in the cycle of the last extraction
  // of the current one, so lists follow each other with no idle cycle.
  context_t               ctx;
  logic                   busy;
  logic     [COUNT_W-1:0] index;
  logic                   final_entry;

  assign final_entry = busy && (index == nm - 1'b1);
  assign take        = prep_valid && (!busy || final_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      index <= '0;
    end else if (take) begin
      busy  <= 1'b1;
      index <= '0;
    end else if (final_entry) begin
      busy  <= 1'b0;
      index <= '0;
    end else if (busy) begin
      index <= index + 1'b1;
    end
  end

  logic ctx_clk;

  bxb_clk_gate u_ctx_gate (
      .clk        (clk),
      .enable     (take),
      .test_enable(1'b0),
      .clk_gated  (ctx_clk)
  );

  always_ff @(posedge ctx_clk) begin
    ctx <= prep;
  end

  // ==========================================================================
  // Frontier
  // ==========================================================================
  set_t                frontier     [FRONTIER];
  set_t                frontier_d   [FRONTIER];
  set_t                head;
  set_t                child_add;
  set_t                child_move;
  logic [   POS_W-1:0] next_pos;
  logic [     POS_W:0] after_next;
  logic [   LDR_W-1:0] mag_after;
  set_t                rest         [FRONTIER];
  logic [FRONTIER-1:0] below_move;
  logic [FRONTIER-2:0] below_add;

  // Child metrics of the head, formed a cycle ahead so that the frontier
  // loop starts at registers and holds no adder. Both candidates for the
  // next head are registered and picked after the register, because a pick
  // ahead of it was merged into the adders by synthesis.
  logic [METRIC_W-1:0] head_add;
  logic [METRIC_W-1:0] head_move;
  logic [METRIC_W-1:0] pick_add     [       2];
  logic [METRIC_W-1:0] pick_move    [       2];
  logic [METRIC_W-1:0] pick_add_d   [       2];
  logic [METRIC_W-1:0] pick_move_d  [       2];
  logic                pick_moved;
  logic                pick_moved_d;

  // Child masks of the head, formed a cycle ahead so that the mask end of
  // every key comparator starts at a register. They need no adder, so the
  // next head's masks are picked ahead of the register, and the pick of the
  // metrics keeps its fanout.
  logic [BITS_MAX-1:0] mask_add;
  logic [BITS_MAX-1:0] mask_move;
  logic [BITS_MAX-1:0] mask_add_d;
  logic [BITS_MAX-1:0] mask_move_d;

  function automatic logic set_less(input logic left_valid, input set_key_t left,
                                    input logic right_valid, input set_key_t right);
    return left_valid && (!right_valid || left < right);
  endfunction

  function automatic logic [BITS_MAX-1:0] added_mask(input logic [BITS_MAX-1:0] mask,
                                                     input logic [POS_W-1:0] top);
    logic [POS_W-1:0] next;
    next = top + 1'b1;
    return mask | (BITS_MAX'(1) << next);
  endfunction

  function automatic logic [BITS_MAX-1:0] moved_mask(input logic [BITS_MAX-1:0] mask,
                                                     input logic [POS_W-1:0] top);
    return mask ^ (BITS_MAX'(3) << top);
  endfunction

  assign head       = frontier[0];
  assign next_pos   = head.top + 1'b1;
  assign after_next = (POS_W + 1)'(head.top) + (POS_W + 1)'(2);
  assign mag_after  = ctx.mags[after_next[POS_W-1:0]];

  // Children of the head: add position top + 1, or move top to top + 1.
  // The move child is always the smaller one. Position top is the highest
  // of the set, so the move is an exchange of two mask bits, not a carry.
  always_comb begin
    child_add.valid       = head.has_next;
    child_add.key.metric  = head_add;
    child_add.key.count   = head.key.count + 1'b1;
    child_add.key.mask    = mask_add;
    child_add.top         = next_pos;
    child_add.has_next    = after_next < field_m;
    child_add.mag_top     = head.mag_next;
    child_add.mag_next    = mag_after;

    child_move.valid      = head.has_next;
    child_move.key.metric = head_move;
    child_move.key.count  = head.key.count;
    child_move.key.mask   = mask_move;
    child_move.top        = next_pos;
    child_move.has_next   = after_next < field_m;
    child_move.mag_top    = head.mag_next;
    child_move.mag_next   = mag_after;
  end

  for (genvar i = 0; i < FRONTIER; i++) begin : g_rest
    if (i < FRONTIER - 1) begin : g_shift
      assign rest[i] = frontier[i+1];
    end else begin : g_end
      assign rest[i] = '0;
    end
    assign below_move[i] = set_less(rest[i].valid, rest[i].key, child_move.valid, child_move.key);
  end

  for (genvar i = 0; i < FRONTIER - 1; i++) begin : g_below_add
    assign below_add[i] = set_less(rest[i].valid, rest[i].key, child_add.valid, child_add.key);
  end

  // The empty set is extracted first and leaves the set of position 0
  set_t first;

  always_comb begin
    first            = '0;
    first.valid      = 1'b1;
    first.key.metric = METRIC_W'(ctx.mags[0]);
    first.key.count  = SIZE_W'(1);
    first.key.mask   = BITS_MAX'(1);
    first.has_next   = (POS_W + 1)'(1) < field_m;
    first.mag_top    = ctx.mags[0];
    first.mag_next   = ctx.mags[1];
  end

  // Rest of the frontier with both children merged in, largest dropped
  for (genvar slot = 0; slot < FRONTIER; slot++) begin : g_slot
    set_t merged;
    if (slot == 0) begin : g_first
      assign merged = below_move[0] ? rest[0] : child_move;
    end else if (slot == 1) begin : g_second
      assign merged = below_move[1] ? rest[1] :
                      below_move[0] ? child_move :
                      below_add[0] ? rest[0] : child_add;
    end else begin : g_other
      assign merged = below_move[slot] ? rest[slot] :
                      below_move[slot-1] ? child_move :
                      below_add[slot-1] ? rest[slot-1] :
                      below_add[slot-2] ? child_add : rest[slot-2];
    end

    set_t next_set;

    always_comb begin
      next_set = merged;
      if (index == '0) begin
        next_set = (slot == 0) ? first : '0;
      end
    end

    assign frontier_d[slot] = next_set;
  end

  // The next head is either the second set or the move child, so the child
  // metrics of both are formed beside the comparators and only selected
  logic [METRIC_W-1:0] second_add;
  logic [METRIC_W-1:0] second_move;
  logic [METRIC_W-1:0] moved_add;
  logic [METRIC_W-1:0] moved_move;

  assign second_add = rest[0].key.metric + METRIC_W'(rest[0].mag_next);
  assign second_move = rest[0].key.metric - METRIC_W'(rest[0].mag_top) + METRIC_W'(rest[0].mag_next);
  assign moved_add = head_move + METRIC_W'(mag_after);
  assign moved_move = head_move - METRIC_W'(head.mag_next) + METRIC_W'(mag_after);

  always_comb begin
    if (index == '0) begin
      pick_add_d[0]  = METRIC_W'(ctx.mags[0]) + METRIC_W'(ctx.mags[1]);
      pick_move_d[0] = METRIC_W'(ctx.mags[1]);
    end else begin
      pick_add_d[0]  = second_add;
      pick_move_d[0] = second_move;
    end
  end

  assign pick_add_d[1]  = moved_add;
  assign pick_move_d[1] = moved_move;
  assign pick_moved_d   = (index != '0) && !below_move[0];
  assign head_add       = pick_add[pick_moved];
  assign head_move      = pick_move[pick_moved];

  always_comb begin
    if (index == '0) begin
      mask_add_d  = added_mask(first.key.mask, first.top);
      mask_move_d = moved_mask(first.key.mask, first.top);
    end else if (below_move[0]) begin
      mask_add_d  = added_mask(rest[0].key.mask, rest[0].top);
      mask_move_d = moved_mask(rest[0].key.mask, rest[0].top);
    end else begin
      mask_add_d  = added_mask(child_move.key.mask, child_move.top);
      mask_move_d = moved_mask(child_move.key.mask, child_move.top);
    end
  end

  // The frontier loads only during a search
  logic frontier_clk;

  bxb_clk_gate u_frontier_gate (
      .clk        (clk),
      .enable     (busy),
      .test_enable(1'b0),
      .clk_gated  (frontier_clk)
  );

  always_ff @(posedge frontier_clk) begin
    frontier   <= frontier_d;
    pick_add   <= pick_add_d;
    pick_move  <= pick_move_d;
    pick_moved <= pick_moved_d;
    mask_add   <= mask_add_d;
    mask_move  <= mask_move_d;
  end

  // ==========================================================================
  // Entry and beat assembly
  // ==========================================================================
  entry_t              entry;
  sym_t                flips;
  logic   [SLOT_W-1:0] slot_index;
  entry_t              buffer     [BEAT_ENTRIES-1];
  logic                beat_done;

  always_comb begin
    flips = '0;
    if (index != '0) begin
      for (int t = 0; t < BITS_MAX; t++) begin
        if (head.key.mask[t]) begin
          flips[ctx.bits[t]] = 1'b1;
        end
      end
    end
    entry.sym = ctx.hard ^ flips;
    if (index == '0) begin
      entry.ldr = '0;
    end else if (head.key.metric > METRIC_W'(LDR_MAX)) begin
      entry.ldr = LDR_W'(LDR_MAX);
    end else begin
      entry.ldr = head.key.metric[LDR_W-1:0];
    end
  end

  assign slot_index = index[SLOT_W-1:0];
  assign beat_done  = busy && (slot_index == SLOT_W'(BEAT_ENTRIES - 1) || final_entry);

  // One gate per buffered entry, opened by its own write
  for (genvar slot = 0; slot < BEAT_ENTRIES - 1; slot++) begin : g_buffer
    logic write;
    logic entry_clk;

    assign write = busy && (slot_index == SLOT_W'(slot));

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (write),
        .test_enable(1'b0),
        .clk_gated  (entry_clk)
    );

    entry_t value;

    always_ff @(posedge entry_clk) begin
      value <= entry;
    end

    assign buffer[slot] = value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= beat_done;
    end
  end

  // Entries past the end of a list are written as zero
  logic beat_clk;

  bxb_clk_gate u_beat_gate (
      .clk        (clk),
      .enable     (beat_done),
      .test_enable(1'b0),
      .clk_gated  (beat_clk)
  );

  always_ff @(posedge beat_clk) begin
    load_beat.node <= ctx.node;
    load_beat.beat <= index[SLOT_W];
    load_beat.last <= final_entry;
    load_beat.chan <= ctx.chan;
    for (int slot = 0; slot < BEAT_ENTRIES; slot++) begin
      if (SLOT_W'(slot) == slot_index) begin
        load_beat.entries[slot] <= entry;
      end else if (SLOT_W'(slot) < slot_index) begin
        load_beat.entries[slot] <= buffer[slot];
      end else begin
        load_beat.entries[slot] <= '0;
      end
    end
  end

  assign idle = (fifo_count == '0) && !prep_valid && !busy && !load_valid;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (FRONTIER < 2 || CFG.nm_max > 2 * BEAT_ENTRIES) begin : g_bad_size
    $error("bxb_intrinsic_lane: nm_max must lie in 4..32");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_frontier_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) busy && index != '0 |-> set_less(
      frontier[0].valid, frontier[0].key, frontier[1].valid, frontier[1].key
  ) || !frontier[1].valid)
  else $error("bxb_intrinsic_lane: frontier head not the smallest");

  a_head_children :
  assert property (@(posedge clk) disable iff (!rst_n) busy && index != '0 |->
      head_add == head.key.metric + METRIC_W'(head.mag_next) &&
      head_move == head.key.metric - METRIC_W'(head.mag_top) + METRIC_W'(head.mag_next))
  else $error("bxb_intrinsic_lane: registered child metrics differ from the head");

  a_head_child_masks :
  assert property (@(posedge clk) disable iff (!rst_n) busy && index != '0 |->
      child_add.key.mask == (head.key.mask | (BITS_MAX'(1) << POS_W'(head.top + 1'b1))) &&
      child_move.key.mask == (head.key.mask ^ (BITS_MAX'(3) << head.top)))
  else $error("bxb_intrinsic_lane: registered child masks differ from the head");

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) busy && index != '0 |-> head.valid)
  else $error("bxb_intrinsic_lane: frontier ran empty");

  a_head_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && index != '0 |-> (head.key.mask >> head.top) == BITS_MAX'(1))
  else $error("bxb_intrinsic_lane: head position is not the highest of its set");

  a_children_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && index != '0 && child_move.valid |->
      set_less(
      child_move.valid, child_move.key, child_add.valid, child_add.key
  ))
  else $error("bxb_intrinsic_lane: move child not below add child");

  a_first_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && index == '0 |-> entry.sym == ctx.hard && entry.ldr == '0)
  else $error("bxb_intrinsic_lane: entry 0 is not (hard, 0)");

  a_entries_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !final_entry |=> entry.ldr >= $past(
      entry.ldr
  ))
  else $error("bxb_intrinsic_lane: list out of order");

  for (genvar slot = 1; slot < BEAT_ENTRIES; slot++) begin : g_distinct
    for (genvar earlier = 0; earlier < slot; earlier++) begin : g_earlier
      a_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy && slot_index == SLOT_W'(slot) |-> buffer[earlier].sym != entry.sym)
      else $error("bxb_intrinsic_lane: slots %0d and %0d share a symbol", earlier, slot);
    end
  end

  a_nm :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy |-> nm >= NM_W'(4) && 32'(nm) <= CFG.nm_max &&
      32'(nm) <= (1 << field_m))
  else $error("bxb_intrinsic_lane: nm outside 4..nm_max or above q");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
