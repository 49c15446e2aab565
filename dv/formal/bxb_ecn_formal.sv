// ============================================================================
// bxb_ecn_formal.sv : proof wrapper of the elementary step
// ============================================================================

module bxb_ecn_formal
  import bxb_pkg::*;
#(
    parameter  int unsigned NM_MAX  = 4,
    parameter  int unsigned SLOTS   = 2,
    parameter  int unsigned BUBBLES = 4,
    localparam int unsigned FIELD   = 16,
    localparam int unsigned SLOT_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned IDX_W   = $clog2(NM_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Next check
    input logic                next_arrived,
    input logic                next_active,
    input logic                next_room,
    input logic   [  NM_W-1:0] next_nm,
    input logic                minmax_in,
    input sym_t   [NM_MAX-1:0] a_sym_in,
    input ldr_t   [NM_MAX-1:0] a_ldr_in,
    input count_t              a_total_in,
    input count_t              a_count_in,
    input sym_t   [NM_MAX-1:0] b_sym_in,
    input ldr_t   [NM_MAX-1:0] b_ldr_in,
    input count_t              b_total_in,
    input count_t              b_count_in,

    // Arrival of later entries, and what a read of a missing entry returns
    input logic       a_grow,
    input logic       b_grow,
    input ldr_t [2:0] a_junk_ldr,
    input sym_t       a_junk_sym,
    input ldr_t [2:0] b_junk_ldr,
    input sym_t       b_junk_sym
);

  localparam cfg_t CFG = '{
      lanes: 1,
      ports: 8,
      nm_max: NM_MAX,
      n_max: 576,
      edge_max: 1152,
      mb_max: 12,
      nb_max: 36,
      iter_max: 32,
      codes: 16,
      ecn_bubbles: BUBBLES,
      jobs_max: 4
  };

  typedef struct packed {
    sym_t [NM_MAX-1:0] sym;
    ldr_t [NM_MAX-1:0] ldr;
    count_t            total;
  } message_t;

  // ==========================================================================
  // Reset at the first cycle
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Immediate, so that it also holds between clock edges under multiclock
  always_comb begin
    assume_reset : assume (rst_n == started);
  end

  // ==========================================================================
  // Operand messages: sorted, distinct, inside GF(16)
  // ==========================================================================
  function automatic logic message_ok(input sym_t [NM_MAX-1:0] sym, input ldr_t [NM_MAX-1:0] ldr,
                                      input count_t total);
    logic ok;
    ok = (total != '0) && (total <= COUNT_W'(NM_MAX));
    for (int i = 0; i < NM_MAX; i++) begin
      ok = ok && (32'(sym[i]) < FIELD);
      for (int j = i + 1; j < NM_MAX; j++) begin
        if (COUNT_W'(j) < total) begin
          ok = ok && (ldr[i] <= ldr[j]) && (sym[i] != sym[j]);
        end
      end
    end
    return ok;
  endfunction

  assume_nm :
  assume property (@(posedge clk) (next_nm != '0) && (32'(next_nm) <= NM_MAX));

  assume_a :
  assume property (@(posedge clk) message_ok(
      a_sym_in, a_ldr_in, a_total_in
  ) && (a_count_in != '0) && (a_count_in <= a_total_in));

  assume_b :
  assume property (@(posedge clk) message_ok(
      b_sym_in, b_ldr_in, b_total_in
  ) && (b_count_in != '0) && (b_count_in <= b_total_in));

`ifdef ECN_LDR_MAX
  assume_small_ldr :
  assume property (@(posedge clk)
      (a_ldr_in[NM_MAX-1] <= ldr_t'(`ECN_LDR_MAX)) && (b_ldr_in[NM_MAX-1] <= ldr_t'(`ECN_LDR_MAX)));
`endif

`ifdef ECN_COMPLETE
  assume_complete :
  assume property (@(posedge clk)
      (a_count_in == a_total_in) && (b_count_in == b_total_in) && !a_grow && !b_grow);
`endif

  // ==========================================================================
  // Operand store per slot, entries arrive one at a time
  // ==========================================================================
  logic     [SLOT_W-1:0]          next_slot;
  logic                           next_lap;
  logic                           take;
  logic                           busy;
  logic     [SLOT_W-1:0]          cur_slot;
  logic                           cur_load;
  logic     [       2:0][IDX_W:0] a_rows;
  logic     [       2:0][IDX_W:0] b_cols;
  ldr_t     [       2:0]          a_ldr;
  sym_t                           a_sym;
  ldr_t     [       2:0]          b_ldr;
  sym_t                           b_sym;
  ldr_t     [       1:0]          next_a_ldr;
  ldr_t     [       1:0]          next_b_ldr;
  logic                           next_a_done;
  logic                           next_b_done;

  logic                           wr_valid;
  logic     [SLOT_W-1:0]          wr_slot;
  logic     [ IDX_W-1:0]          wr_index;
  entry_t                         wr_entry;
  logic                           fin_valid;
  logic     [SLOT_W-1:0]          fin_slot;
  count_t                         fin_count;
  message_t [ SLOTS-1:0]          a_msg;
  message_t [ SLOTS-1:0]          b_msg;
  logic     [ SLOTS-1:0]          slot_minmax;
  count_t                         a_count     [SLOTS];
  count_t                         b_count     [SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        a_count[slot] <= '0;
        b_count[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (a_grow && (a_count[slot] < a_msg[slot].total)) begin
          a_count[slot] <= a_count[slot] + 1'b1;
        end
        if (b_grow && (b_count[slot] < b_msg[slot].total)) begin
          b_count[slot] <= b_count[slot] + 1'b1;
        end
      end
      if (cur_load) begin
        a_count[next_slot] <= a_count_in;
        b_count[next_slot] <= b_count_in;
      end
    end
  end

  // The mode is kept with the operands, so it holds from load to finish
  always_ff @(posedge clk) begin
    if (cur_load) begin
      a_msg[next_slot]       <= '{sym: a_sym_in, ldr: a_ldr_in, total: a_total_in};
      b_msg[next_slot]       <= '{sym: b_sym_in, ldr: b_ldr_in, total: b_total_in};
      slot_minmax[next_slot] <= minmax_in;
    end
  end

  assign next_a_done   = (a_count_in == a_total_in);
  assign next_b_done   = (b_count_in == b_total_in);
  assign next_a_ldr[0] = a_ldr_in[0];
  assign next_a_ldr[1] = (a_count_in > COUNT_W'(1)) ? a_ldr_in[1] : a_junk_ldr[1];
  assign next_b_ldr[0] = b_ldr_in[0];
  assign next_b_ldr[1] = (b_count_in > COUNT_W'(1)) ? b_ldr_in[1] : b_junk_ldr[1];

  // A read of an entry that has not arrived returns an arbitrary value
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      a_ldr[k] = (COUNT_W'(a_rows[k]) < a_count[cur_slot]) ? a_msg[cur_slot].ldr[IDX_W'(a_rows[k])]
                                                            : a_junk_ldr[k];
      b_ldr[k] = (COUNT_W'(b_cols[k]) < b_count[cur_slot]) ? b_msg[cur_slot].ldr[IDX_W'(b_cols[k])]
                                                            : b_junk_ldr[k];
    end
    a_sym = (COUNT_W'(a_rows[0]) < a_count[cur_slot]) ? a_msg[cur_slot].sym[IDX_W'(a_rows[0])]
                                                       : a_junk_sym;
    b_sym = (COUNT_W'(b_cols[0]) < b_count[cur_slot]) ? b_msg[cur_slot].sym[IDX_W'(b_cols[0])]
                                                       : b_junk_sym;
  end

  // A check arrives in a slot only once the slot's previous message has
  // finished, as the scheduler's credits ensure in the decoder.
  logic [SLOTS-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (fin_valid) begin
        pending[fin_slot] <= 1'b0;
      end
      if (cur_load) begin
        pending[next_slot] <= 1'b1;
      end
    end
  end

  assume_credit :
  assume property (@(posedge clk) !next_arrived || !pending[next_slot]);

  // ==========================================================================
  // Step under proof
  // ==========================================================================
  bxb_ecn #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) u_ecn (
      .clk         (clk),
      .rst_n       (rst_n),
      .next_slot   (next_slot),
      .next_lap    (next_lap),
      .next_arrived(next_arrived),
      .next_active (next_active),
      .next_nm     (next_nm),
      .next_minmax (minmax_in),
      .next_a_ldr  (next_a_ldr),
      .next_a_count(a_count_in),
      .next_a_done (next_a_done),
      .next_b_ldr  (next_b_ldr),
      .next_b_count(b_count_in),
      .next_b_done (next_b_done),
      .next_room   (next_room),
      .take        (take),
      .busy        (busy),
      .cur_slot    (cur_slot),
      .cur_load    (cur_load),
      .a_rows      (a_rows),
      .a_ldr       (a_ldr),
      .a_sym       (a_sym),
      .a_count     (a_count[cur_slot]),
      .a_done      (a_count[cur_slot] == a_msg[cur_slot].total),
      .b_cols      (b_cols),
      .b_ldr       (b_ldr),
      .b_sym       (b_sym),
      .b_count     (b_count[cur_slot]),
      .b_done      (b_count[cur_slot] == b_msg[cur_slot].total),
      .wr_valid    (wr_valid),
      .wr_slot     (wr_slot),
      .wr_index    (wr_index),
      .wr_entry    (wr_entry),
      .fin_valid   (fin_valid),
      .fin_slot    (fin_slot),
      .fin_count   (fin_count)
  );

  // The checker sees the extraction strobe as the bind gives it in simulation
  logic extract;

  assign extract = u_ecn.extract;

  bxb_ecn_checker #(
      .SLOTS  (SLOTS),
      .NM_MAX (NM_MAX),
      .SYMBOLS(FIELD)
  ) u_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .cur_load    (cur_load),
      .next_slot   (next_slot),
      .next_nm     (next_nm),
      .next_arrived(next_arrived),
      .next_active (next_active),
      .next_room   (next_room),
      .next_a_count(a_count_in),
      .next_a_done (next_a_done),
      .next_b_count(b_count_in),
      .next_b_done (next_b_done),
      .busy        (busy),
      .extract     (extract),
      .cur_slot    (cur_slot),
      .a_sym       (a_sym),
      .a_count     (a_count[cur_slot]),
      .a_done      (a_count[cur_slot] == a_msg[cur_slot].total),
      .b_sym       (b_sym),
      .b_count     (b_count[cur_slot]),
      .b_done      (b_count[cur_slot] == b_msg[cur_slot].total),
      .wr_valid    (wr_valid),
      .wr_slot     (wr_slot),
      .wr_index    (wr_index),
      .wr_entry    (wr_entry),
      .fin_valid   (fin_valid),
      .fin_slot    (fin_slot),
      .fin_count   (fin_count)
  );

  // ==========================================================================
  // Every entry is the value of one operand pair of its own check
  // ==========================================================================
  typedef logic [LDR_W:0] value_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NM_W:0] age_t;

  // The sum, or the larger LDR in min-max mode
  function automatic value_t pair_value(input logic minmax, input ldr_t a, input ldr_t b);
    if (minmax) begin
      return (a > b) ? value_t'(a) : value_t'(b);
    end
    return value_t'(a) + value_t'(b);
  endfunction

  function automatic ldr_t saturate(input value_t value);
    return (value > value_t'(LDR_MAX)) ? ldr_t'(LDR_MAX) : ldr_t'(value);
  endfunction

  function automatic value_t value_at(input message_t a, input message_t b, input logic minmax,
                                      input idx_t row, input idx_t col);
    return pair_value(minmax, a.ldr[row], b.ldr[col]);
  endfunction

  function automatic logic pair_of(input message_t a, input message_t b, input logic minmax,
                                   input entry_t entry);
    logic found;
    found = 1'b0;
    for (int i = 0; i < NM_MAX; i++) begin
      for (int j = 0; j < NM_MAX; j++) begin
        if ((COUNT_W'(i) < a.total) && (COUNT_W'(j) < b.total)
            && (entry.sym == (a.sym[i] ^ b.sym[j]))
            && (entry.ldr == saturate(
                pair_value(minmax, a.ldr[i], b.ldr[j])
            ))) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

`ifndef ECN_NO_PAIR
  p_entry_pair :
  assert property (@(posedge clk) !rst_n || !wr_valid || pair_of(
      a_msg[wr_slot], b_msg[wr_slot], slot_minmax[wr_slot], wr_entry
  ));
`endif

  // ==========================================================================
  // Inductive invariants
  // ==========================================================================
  // With these, every rule above follows by induction over one cycle. They
  // are immediate assertions so that they constrain the same cycle, and they
  // name the state of the step by hierarchical reference.
  // Row and column of the pair in the output stage
  idx_t pair_row;
  idx_t pair_col;

  always_ff @(posedge clk) begin
    if (u_ecn.extract) begin
      pair_row <= u_ecn.head.row;
      pair_col <= u_ecn.head.col;
    end
  end

  // Views of the step
  message_t              cur_a;
  message_t              cur_b;
  logic                  cur_mode;
  logic                  pair_mode;
  message_t              pair_a;
  message_t              pair_b;
  logic     [SLOT_W-1:0] pair_slot;
  logic                  pair_valid;
  logic                  pair_last;
  logic                  live;
  logic                  writing;
  logic                  busy_first;
  logic                  busy_later;
  ldr_t                  head_ldr;
  age_t                  cur_budget;

  assign cur_a      = a_msg[cur_slot];
  assign cur_b      = b_msg[cur_slot];
  assign cur_mode   = slot_minmax[cur_slot];
  assign pair_slot  = u_ecn.pair_slot;
  assign pair_a     = a_msg[pair_slot];
  assign pair_b     = b_msg[pair_slot];
  assign pair_mode  = slot_minmax[pair_slot];
  assign pair_valid = u_ecn.pair_valid;
  assign pair_last  = u_ecn.pair_last;
  assign live       = u_ecn.live;
  assign writing    = !u_ecn.closed;
  assign busy_first = busy && u_ecn.first;
  assign busy_later = busy && !u_ecn.first;
  assign head_ldr   = saturate(u_ecn.head.value);
  assign cur_budget = age_t'(u_ecn.cur_nm) + age_t'(4);

  // Slots: an open slot holds legal messages and is either in extraction or
  // has its last pair in the output stage
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_inv
    always_comb begin
      if (rst_n) begin
        h_open_pending : assert (u_checker.open[slot] == pending[slot]);

        h_open_messages :
        assert (!pending[slot] || (message_ok(
            a_msg[slot].sym, a_msg[slot].ldr, a_msg[slot].total
        ) && message_ok(
            b_msg[slot].sym, b_msg[slot].ldr, b_msg[slot].total
        ) && (a_count[slot] != '0) && (a_count[slot] <= a_msg[slot].total) &&
            (b_count[slot] != '0) && (b_count[slot] <= b_msg[slot].total)));

        h_open_nm :
        assert (!pending[slot]
                || ((u_checker.nm_of[slot] != '0) && (32'(u_checker.nm_of[slot]) <= NM_MAX)));

        h_full_complete :
        assert (!pending[slot] || !u_checker.full[slot]
                || ((a_count[slot] == a_msg[slot].total) && (b_count[slot] == b_msg[slot].total)));

        h_open_owner :
        assert (!pending[slot] || (busy && (cur_slot == SLOT_W'(slot)))
                || (pair_valid && pair_last && live && (pair_slot == SLOT_W'(slot))));

        h_drain_age :
        assert (!pending[slot] || !u_checker.full[slot] || (busy && (cur_slot == SLOT_W'(slot)))
                || (u_checker.age[slot] <= age_t'(u_checker.nm_of[slot]) + age_t'(4)));
      end
    end
  end

  // Check in extraction: one extraction per cycle while its operands are
  // complete, and no output entry below the head of the frontier
  always_comb begin
    if (rst_n && busy) begin
      h_busy_open : assert (pending[cur_slot]);

      h_busy_nm : assert (u_ecn.cur_nm == u_checker.nm_of[cur_slot]);

      h_busy_mode : assert (u_ecn.cur_minmax == cur_mode);

      h_busy_left : assert ((u_ecn.left != '0) && (age_t'(u_ecn.left) <= cur_budget));

      h_busy_age :
      assert (!u_checker.full[cur_slot]
              || (age_t'(u_checker.age[cur_slot]) + age_t'(u_ecn.left) == cur_budget));

      h_busy_head : assert (u_ecn.bubble_valid[0]);
    end

    if (rst_n && busy_first) begin
      h_first_empty :
      assert ((u_checker.count[cur_slot] == '0) && (u_checker.seen[cur_slot] == '0)
              && (!pair_valid || ((pair_slot != cur_slot) && pair_last)));
    end

    if (rst_n && busy_later) begin
      h_later_pair :
      assert ((pair_slot == cur_slot) && (pair_valid || writing) && !(pair_valid && pair_last));

      h_later_head_pair : assert (!pair_valid || (head_ldr >= u_ecn.pair_ldr));

      h_later_head_written :
      assert ((u_checker.count[cur_slot] == '0) || (head_ldr >= u_checker.last_ldr[cur_slot]));
    end

    if (rst_n && !busy) begin
      h_idle_empty : assert (!u_ecn.bubble_valid[0]);
    end
  end

  // Frontier: packed, ordered by value then row, and every bubble the value
  // of arrived entries of the current check in its mode, with successor
  // values where they exist.
  // The valid bits are read from their own register, the fields through the
  // step's view of the gated data.
  for (genvar k = 0; k < BUBBLES; k++) begin : g_bubble_inv
    always_comb begin
      if (rst_n && (k + 1 < BUBBLES) && u_ecn.bubble_valid[(k+1)%BUBBLES]) begin
        h_packed : assert (u_ecn.bubble_valid[k]);

        h_ordered :
        assert ({u_ecn.bubble[k].value, u_ecn.bubble[k].row}
                <= {u_ecn.bubble[(k+1)%BUBBLES].value, u_ecn.bubble[(k+1)%BUBBLES].row});
      end

      if (rst_n && busy && u_ecn.bubble_valid[k]) begin
        h_bubble :
        assert ((COUNT_W'(u_ecn.bubble[k].row) < a_count[cur_slot])
                && (COUNT_W'(u_ecn.bubble[k].col) < b_count[cur_slot])
                && (u_ecn.bubble[k].value
                    == value_at(
            cur_a, cur_b, cur_mode, u_ecn.bubble[k].row, u_ecn.bubble[k].col
        )) && (u_ecn.bubble[k].right_ok == (COUNT_W'(u_ecn.bubble[k].col) + 1'b1 < cur_b.total)) &&
            (u_ecn.bubble[k].down_ok == (COUNT_W'(u_ecn.bubble[k].row) + 1'b1 < cur_a.total)));

        h_bubble_right :
        assert (!u_ecn.bubble[k].right_ok
                || ((COUNT_W'(u_ecn.bubble[k].col) + 1'b1 < b_count[cur_slot])
                    && (u_ecn.bubble[k].value_right
                        == value_at(
            cur_a, cur_b, cur_mode, u_ecn.bubble[k].row, u_ecn.bubble[k].col + 1'b1
        ))));

        h_bubble_down :
        assert (!u_ecn.bubble[k].down_ok
                || ((COUNT_W'(u_ecn.bubble[k].row) + 1'b1 < a_count[cur_slot])
                    && (u_ecn.bubble[k].value_down
                        == value_at(
            cur_a, cur_b, cur_mode, u_ecn.bubble[k].row + 1'b1, u_ecn.bubble[k].col
        ))));
      end
    end
  end

  // Output stage: the pair is one operand pair of its slot, its duplicate
  // test agrees with the emitted set, and a later pair of a message follows
  // an open message
  always_comb begin
    if (rst_n && pair_valid) begin
      h_pair_entry :
      assert ((COUNT_W'(pair_row) < pair_a.total) && (COUNT_W'(pair_col) < pair_b.total)
              && (u_ecn.pair_sym == (pair_a.sym[pair_row] ^ pair_b.sym[pair_col]))
              && (u_ecn.pair_ldr == saturate(
          value_at(pair_a, pair_b, pair_mode, pair_row, pair_col)
      )));

      h_pair_seen :
      assert (u_ecn.pair_seen == (!u_ecn.pair_first && u_ecn.emitted[u_ecn.pair_sym]));

      h_pair_first :
      assert (!u_ecn.pair_first
              || (pending[pair_slot] && (u_checker.count[pair_slot] == '0)
                  && (u_checker.seen[pair_slot] == '0)));

      h_pair_later : assert (u_ecn.pair_first || writing);

      h_pair_sorted :
      assert (!writing || (u_checker.count[pair_slot] == '0)
              || (u_ecn.pair_ldr >= u_checker.last_ldr[pair_slot]));
    end

    if (rst_n && (pair_valid || writing)) begin
      h_pair_nm : assert (u_ecn.pair_nm == u_checker.nm_of[pair_slot]);
    end

    // Message being written: its count, symbols and owner
    if (rst_n && writing) begin
      h_writing :
      assert (pending[pair_slot] && (u_checker.count[pair_slot] == u_ecn.distinct)
              && (u_checker.seen[pair_slot] == u_ecn.emitted[FIELD-1:0])
              && (u_ecn.distinct != '0)
              && (u_ecn.distinct < COUNT_W'(u_checker.nm_of[pair_slot])));

      h_writing_owner :
      assert ((busy_later && (cur_slot == pair_slot)) || (pair_valid && pair_last));
    end
  end

  // Lag: the checker's pair and extraction count follow the step, a ready
  // check left waiting finds the step still busy, the slack of an open slot
  // is 1 while its check has no pair in the output stage and 0 otherwise,
  // and no bubble lies further out than the extractions made
  always_comb begin
    if (rst_n) begin
      h_lag_pair :
      assert ((u_checker.pair_valid == pair_valid) && (!pair_valid || ((u_checker.pair_slot == pair_slot)
                                                && (u_checker.pair_sym == u_ecn.pair_sym))));
    end

    if (rst_n && u_checker.start_missed) begin
      h_lag_start : assert (busy);
    end

    if (rst_n && busy) begin
      h_lag_extractions : assert (age_t'(u_checker.extractions) + age_t'(u_ecn.left) == cur_budget);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_lag_inv
    always_comb begin
      if (rst_n && pending[slot]) begin
        h_lag_slack :
        assert (u_checker.slack[slot] == ((busy && (cur_slot == SLOT_W'(slot))
                                           && !(pair_valid && (pair_slot == SLOT_W'(slot)))) ? 1 : 0));
      end
    end
  end

  for (genvar k = 0; k < BUBBLES; k++) begin : g_lag_bubble_inv
    always_comb begin
      if (rst_n && busy && u_ecn.bubble_valid[k]) begin
        h_lag_frontier :
        assert (age_t'(u_ecn.bubble[k].row) + age_t'(u_ecn.bubble[k].col)
                <= age_t'(u_checker.extractions));
      end
    end
  end

endmodule
