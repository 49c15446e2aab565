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

  assume_reset :
  assume property (@(posedge clk) rst_n == started);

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

  always_ff @(posedge clk) begin
    if (cur_load) begin
      a_msg[next_slot] <= '{sym: a_sym_in, ldr: a_ldr_in, total: a_total_in};
      b_msg[next_slot] <= '{sym: b_sym_in, ldr: b_ldr_in, total: b_total_in};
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

  bxb_ecn_checker #(
      .SLOTS  (SLOTS),
      .NM_MAX (NM_MAX),
      .SYMBOLS(FIELD)
  ) u_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .cur_load   (cur_load),
      .next_slot  (next_slot),
      .next_nm    (next_nm),
      .next_a_done(next_a_done),
      .next_b_done(next_b_done),
      .wr_valid   (wr_valid),
      .wr_slot    (wr_slot),
      .wr_index   (wr_index),
      .wr_entry   (wr_entry),
      .fin_valid  (fin_valid),
      .fin_slot   (fin_slot),
      .fin_count  (fin_count)
  );

  // ==========================================================================
  // Every entry is the sum of one operand pair of its own check
  // ==========================================================================
  function automatic logic pair_of(input message_t a, input message_t b, input entry_t entry);
    logic           found;
    logic [LDR_W:0] sum;
    found = 1'b0;
    for (int i = 0; i < NM_MAX; i++) begin
      for (int j = 0; j < NM_MAX; j++) begin
        sum = (LDR_W + 1)'(a.ldr[i]) + (LDR_W + 1)'(b.ldr[j]);
        if ((COUNT_W'(i) < a.total) && (COUNT_W'(j) < b.total)
            && (entry.sym == (a.sym[i] ^ b.sym[j]))
            && (entry.ldr == ((sum > (LDR_W + 1)'(LDR_MAX)) ? ldr_t'(LDR_MAX) : ldr_t'(sum)))) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

`ifndef ECN_NO_PAIR
  p_entry_pair :
  assert property (@(posedge clk) !rst_n || !wr_valid || pair_of(
      a_msg[wr_slot], b_msg[wr_slot], wr_entry
  ));
`endif

endmodule
