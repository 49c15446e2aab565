// ============================================================================
// tb_ecn.sv : elementary step against a sorted-pair reference
// ============================================================================

module tb_ecn;
  import bxb_pkg::*;
  import bxb_tb_ecn_ref_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned NM_MAX = CFG.nm_max;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned IDX_W = $clog2(NM_MAX);

  typedef logic [IDX_W:0] pos_t;
  localparam int unsigned CYCLES_MAX = 400000;
  localparam int unsigned RANDOM_CHECKS = 1500;

  typedef struct {
    bit          active;
    bit          minmax;
    int unsigned nm;
    msg_t        a;
    msg_t        b;
    int unsigned a_rate;
    int unsigned b_rate;
  } check_t;

  // ==========================================================================
  // Design under test and operand slots
  // ==========================================================================
  logic                clk;
  logic                rst_n;
  logic   [SLOT_W-1:0] next_slot;
  logic                next_lap;
  logic                next_arrived;
  logic                next_active;
  logic   [  NM_W-1:0] next_nm;
  logic                next_minmax;
  ldr_t   [       1:0] next_a_ldr;
  count_t              next_a_count;
  logic                next_a_done;
  ldr_t   [       1:0] next_b_ldr;
  count_t              next_b_count;
  logic                next_b_done;
  logic                next_room;
  logic                take;
  logic                busy;
  logic   [SLOT_W-1:0] cur_slot;
  logic                cur_load;
  pos_t   [       2:0] a_rows;
  ldr_t   [       2:0] a_ldr;
  sym_t                a_sym;
  count_t              a_count;
  logic                a_done;
  pos_t   [       2:0] b_cols;
  ldr_t   [       2:0] b_ldr;
  sym_t                b_sym;
  count_t              b_count;
  logic                b_done;
  logic                wr_valid;
  logic   [SLOT_W-1:0] wr_slot;
  logic   [ IDX_W-1:0] wr_index;
  entry_t              wr_entry;
  logic                fin_valid;
  logic   [SLOT_W-1:0] fin_slot;
  count_t              fin_count;

  entry_t [NM_MAX-1:0] a_store      [SLOTS];
  entry_t [NM_MAX-1:0] b_store      [SLOTS];
  count_t              a_have       [SLOTS];
  count_t              b_have       [SLOTS];
  logic                a_complete   [SLOTS];
  logic                b_complete   [SLOTS];
  logic                slot_lap     [SLOTS];
  logic                slot_active  [SLOTS];
  logic   [  NM_W-1:0] slot_nm      [SLOTS];
  logic                slot_minmax  [SLOTS];
  entry_t              out_store    [SLOTS] [NM_MAX];

  bxb_ecn #(
      .CFG  (CFG),
      .SLOTS(SLOTS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .next_slot   (next_slot),
      .next_lap    (next_lap),
      .next_arrived(next_arrived),
      .next_active (next_active),
      .next_nm     (next_nm),
      .next_minmax (next_minmax),
      .next_a_ldr  (next_a_ldr),
      .next_a_count(next_a_count),
      .next_a_done (next_a_done),
      .next_b_ldr  (next_b_ldr),
      .next_b_count(next_b_count),
      .next_b_done (next_b_done),
      .next_room   (next_room),
      .take        (take),
      .busy        (busy),
      .cur_slot    (cur_slot),
      .cur_load    (cur_load),
      .a_rows      (a_rows),
      .a_ldr       (a_ldr),
      .a_sym       (a_sym),
      .a_count     (a_count),
      .a_done      (a_done),
      .b_cols      (b_cols),
      .b_ldr       (b_ldr),
      .b_sym       (b_sym),
      .b_count     (b_count),
      .b_done      (b_done),
      .wr_valid    (wr_valid),
      .wr_slot     (wr_slot),
      .wr_index    (wr_index),
      .wr_entry    (wr_entry),
      .fin_valid   (fin_valid),
      .fin_slot    (fin_slot),
      .fin_count   (fin_count)
  );

  assign next_arrived = (slot_lap[next_slot] == next_lap);
  assign next_active  = slot_active[next_slot];
  assign next_nm      = slot_nm[next_slot];
  assign next_minmax  = slot_minmax[next_slot];
  assign next_a_ldr   = {a_store[next_slot][1].ldr, a_store[next_slot][0].ldr};
  assign next_b_ldr   = {b_store[next_slot][1].ldr, b_store[next_slot][0].ldr};
  assign next_a_count = a_have[next_slot];
  assign next_b_count = b_have[next_slot];
  assign next_a_done  = a_complete[next_slot];
  assign next_b_done  = b_complete[next_slot];
  assign a_sym        = a_store[cur_slot][a_rows[0]%NM_MAX].sym;
  assign b_sym        = b_store[cur_slot][b_cols[0]%NM_MAX].sym;
  assign a_count      = a_have[cur_slot];
  assign b_count      = b_have[cur_slot];
  assign a_done       = a_complete[cur_slot];
  assign b_done       = b_complete[cur_slot];

  // Positions past the largest message read stale values, as a ring would
  for (genvar k = 0; k < 3; k++) begin : g_read
    assign a_ldr[k] = a_store[cur_slot][a_rows[k]%NM_MAX].ldr;
    assign b_ldr[k] = b_store[cur_slot][b_cols[k]%NM_MAX].ldr;
  end

  // Output space is withheld at random to exercise the start gate
  int unsigned room_pct;
  always @(posedge clk) begin
    next_room <= ($urandom_range(99) < room_pct);
  end

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned finished;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL ecn: watchdog after %0d cycles, %0d checks done", cycles, finished);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) begin
      $error("ecn: %s", what);
    end
  endtask

  // ==========================================================================
  // Message generation
  // ==========================================================================
  // Symbols drawn from the first `span` values of the field give duplicate
  // sums on purpose; `step` sets how fast the LDR grows.
  function automatic msg_t make_msg(input int unsigned len, input int unsigned span,
                                    input int unsigned step, input int unsigned tie_pct);
    msg_t        msg;
    sym_t        pool[$];
    int unsigned ldr;
    for (int unsigned s = 0; s < span; s++) begin
      pool.push_back(sym_t'(s));
    end
    pool.shuffle();
    ldr = 0;
    for (int unsigned k = 0; k < len; k++) begin
      if (k > 0 && ($urandom_range(99) >= tie_pct)) begin
        ldr += $urandom_range(step, 1);
      end
      if (ldr > 31) begin
        ldr = 31;
      end
      msg.push_back('{sym: pool[k], ldr: ldr_t'(ldr)});
    end
    return msg;
  endfunction

  // A run of LDR 0 at the head of a message
  function automatic msg_t zero_run(input msg_t msg, input int unsigned length);
    foreach (msg[k]) begin
      if (k < length) begin
        msg[k].ldr = '0;
      end
    end
    return msg;
  endfunction

  // The subspace {0, u, v, u^v} first, at the given LDRs, and the other
  // symbols of the field after it from `later` upwards
  function automatic msg_t subspace_msg(input int unsigned len, input int unsigned q, input sym_t u,
                                        input sym_t v, input ldr_t low[4], input int unsigned later,
                                        input int unsigned step);
    msg_t        msg;
    sym_t        head[$];
    sym_t        rest[$];
    int unsigned ldr;
    head = '{sym_t'(0), u, v, u ^ v};
    head.shuffle();
    for (int unsigned s = 0; s < q; s++) begin
      if ((s != 0) && (sym_t'(s) != u) && (sym_t'(s) != v) && (sym_t'(s) != (u ^ v))) begin
        rest.push_back(sym_t'(s));
      end
    end
    rest.shuffle();
    ldr = later;
    for (int unsigned k = 0; k < len; k++) begin
      if (k < 4) begin
        msg.push_back('{sym: head[k], ldr: low[k]});
      end else begin
        msg.push_back('{sym: rest[k-4], ldr: ldr_t'((ldr > 31) ? 31 : ldr)});
        ldr += $urandom_range(step);
      end
    end
    return msg;
  endfunction

  // Two distinct non-zero symbols below q
  function automatic void pick_basis(input int unsigned q, output sym_t u, output sym_t v);
    u = sym_t'($urandom_range(q - 1, 1));
    do begin
      v = sym_t'($urandom_range(q - 1, 1));
    end while (v == u);
  endfunction

  function automatic int unsigned field_size(input int unsigned pick);
    case (pick)
      0:       return 16;
      1:       return 64;
      default: return 256;
    endcase
  endfunction

  function automatic check_t random_check();
    check_t      chk;
    int unsigned q;
    int unsigned span;
    int unsigned a_len;
    int unsigned b_len;
    int unsigned nm_pick;
    int unsigned shape;
    nm_pick = $urandom_range(5);
    case (nm_pick)
      0:       chk.nm = 4;
      1:       chk.nm = 16;
      2:       chk.nm = 32;
      default: chk.nm = $urandom_range(32, 4);
    endcase
    q = field_size($urandom_range(2));
    if (q < chk.nm) begin
      q = 64;
    end
    span = q;
    if ($urandom_range(3) == 0) begin
      span = 1 << $urandom_range(5, 2);
    end
    a_len = chk.nm;
    b_len = chk.nm;
    if ($urandom_range(3) == 0) begin
      a_len = $urandom_range(chk.nm, 1);
    end
    if ($urandom_range(3) == 0) begin
      b_len = $urandom_range(chk.nm, 1);
    end
    if (a_len > span) a_len = span;
    if (b_len > span) b_len = span;
    chk.active = ($urandom_range(9) != 0);
    chk.minmax = $urandom_range(1);
    chk.a      = make_msg(a_len, span, $urandom_range(8, 1), $urandom_range(60));
    chk.b      = make_msg(b_len, span, $urandom_range(8, 1), $urandom_range(60));

    // Tie-heavy shapes: runs of LDR 0, or both inputs led by one subspace
    shape      = $urandom_range(5);
    case (shape)
      0: begin
        chk.a = zero_run(chk.a, $urandom_range(a_len, 1));
        chk.b = zero_run(chk.b, $urandom_range(b_len, 1));
      end
      1: begin
        chk.a = make_msg(a_len, span, 1, 90);
        chk.b = make_msg(b_len, span, 1, 90);
      end
      2: begin
        sym_t u;
        sym_t v;
        ldr_t low[4];
        pick_basis(q, u, v);
        low[0] = '0;
        for (int k = 1; k < 4; k++) begin
          low[k] = low[k-1] + ldr_t'($urandom_range(1));
        end
        a_len = (a_len < 4) ? 4 : a_len;
        b_len = (b_len < 4) ? 4 : b_len;
        chk.a = subspace_msg(a_len, q, u, v, low, $urandom_range(20, 3), $urandom_range(2));
        chk.b = subspace_msg(b_len, q, u, v, low, $urandom_range(20, 3), $urandom_range(2));
      end
      default: ;
    endcase
    chk.a_rate = ($urandom_range(2) == 0) ? 100 : $urandom_range(100, 20);
    chk.b_rate = ($urandom_range(2) == 0) ? 100 : $urandom_range(100, 20);
    return chk;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  check_t                   checks    [    $];
  msg_t                     expected  [    $];
  int unsigned              exp_nm    [    $];
  bit                       exp_minmax[    $];
  int unsigned              slot_busy [SLOTS];
  logic        [SLOT_W-1:0] seen_slot;
  int unsigned              free_timer[SLOTS];

  // The same check in EMS, then in min-max mode
  function automatic void push_both(input check_t chk);
    chk.minmax = 1'b0;
    checks.push_back(chk);
    chk.minmax = 1'b1;
    checks.push_back(chk);
  endfunction

  task automatic add_directed();
    check_t      chk;
    msg_t        full;
    sym_t        u;
    sym_t        v;
    int unsigned rectangle_syms[8] = '{0, 1, 2, 3, 8, 9, 10, 12};
    int unsigned ems_count;
    int unsigned minmax_count;

    // nm = q at GF(16), every symbol in both inputs
    chk.active = 1'b1;
    chk.minmax = 1'b0;
    chk.nm     = 16;
    chk.a      = make_msg(16, 16, 2, 30);
    chk.b      = make_msg(16, 16, 2, 30);
    chk.a_rate = 100;
    chk.b_rate = 100;
    push_both(chk);

    // Saturated sums
    chk.nm = 32;
    chk.a  = make_msg(32, 256, 1, 0);
    chk.b  = make_msg(32, 256, 1, 0);
    foreach (chk.a[k]) chk.a[k].ldr = ldr_t'((k == 0) ? 0 : 20 + ((k > 11) ? 11 : k));
    foreach (chk.b[k]) chk.b[k].ldr = ldr_t'((k == 0) ? 0 : 25 + ((k > 6) ? 6 : k));
    push_both(chk);

    // All ties
    chk.nm = 32;
    chk.a  = make_msg(32, 256, 1, 100);
    chk.b  = make_msg(32, 256, 1, 100);
    push_both(chk);

    // Heavy duplicates: both inputs in one 8-symbol subspace
    chk.nm = 16;
    chk.a  = make_msg(8, 8, 1, 50);
    chk.b  = make_msg(8, 8, 1, 50);
    push_both(chk);

    // Single entries and thin inputs
    chk.nm = 4;
    chk.a  = make_msg(1, 16, 1, 0);
    chk.b  = make_msg(1, 16, 1, 0);
    push_both(chk);
    chk.nm = 32;
    chk.a  = make_msg(1, 256, 1, 0);
    chk.b  = make_msg(32, 256, 3, 20);
    push_both(chk);
    chk.a = make_msg(32, 256, 3, 20);
    chk.b = make_msg(2, 256, 3, 20);
    push_both(chk);

    // Slow producers at nm 4 and 32
    chk.nm     = 4;
    chk.a      = make_msg(4, 64, 2, 20);
    chk.b      = make_msg(4, 64, 2, 20);
    chk.a_rate = 25;
    chk.b_rate = 40;
    push_both(chk);
    chk.nm = 32;
    full   = make_msg(32, 256, 1, 50);
    chk.a  = full;
    chk.b  = make_msg(32, 256, 1, 50);
    push_both(chk);

    // GF(16), nm 8: the 4 by 4 rectangle at LDR 3 or less gives only
    // symbols 0 to 3, so 12 extractions emit 5 entries in EMS, 4 in min-max
    chk.nm     = 8;
    chk.a_rate = 100;
    chk.b_rate = 100;
    chk.a.delete();
    chk.b.delete();
    foreach (rectangle_syms[k]) begin
      chk.a.push_back('{sym: sym_t'(rectangle_syms[k]), ldr: ldr_t'(k)});
      chk.b.push_back('{sym: sym_t'(k), ldr: ldr_t'(k)});
    end
    ems_count    = ecn(chk.a, chk.b, 8, 1'b0).size();
    minmax_count = ecn(chk.a, chk.b, 8, 1'b1).size();
    if (ems_count != 5 || minmax_count != 4) begin
      fail($sformatf(
           "reference gives %0d and %0d entries on the rectangle case, expected 5 and 4",
           ems_count,
           minmax_count
           ));
    end
    push_both(chk);

    // Stall case: one subspace at LDRs 0 to 3 on both inputs, the rest at 20
    pick_basis(64, u, v);
    chk.nm = 32;
    chk.a  = subspace_msg(32, 64, u, v, '{0, 1, 2, 3}, 20, 0);
    chk.b  = subspace_msg(32, 64, u, v, '{0, 1, 2, 3}, 20, 0);
    push_both(chk);

    // A shared subspace all at LDR 0, short and long
    pick_basis(16, u, v);
    chk.nm = 4;
    chk.a  = subspace_msg(4, 16, u, v, '{0, 0, 0, 0}, 0, 1);
    chk.b  = subspace_msg(4, 16, u, v, '{0, 0, 0, 0}, 0, 1);
    push_both(chk);
    chk.nm = 16;
    chk.a  = subspace_msg(16, 16, u, v, '{0, 0, 0, 0}, 1, 1);
    chk.b  = subspace_msg(12, 16, u, v, '{0, 0, 0, 0}, 0, 0);
    push_both(chk);
  endtask

  // Throughput: every operand present before the step reaches its check
  task automatic add_burst(input int unsigned nm, input int unsigned span);
    check_t chk;
    for (int unsigned k = 0; k < 12; k++) begin
      chk.active = 1'b1;
      chk.minmax = k[0];
      chk.nm     = nm;
      chk.a      = make_msg(nm, span, 2, 30);
      chk.b      = make_msg(nm, span, 2, 30);
      chk.a_rate = 100;
      chk.b_rate = 100;
      checks.push_back(chk);
    end
  endtask

  // One check into its slot, entries at the requested rates
  task automatic feed(input int unsigned n, input check_t chk);
    logic [SLOT_W-1:0] s;
    int unsigned ka;
    int unsigned kb;
    s = SLOT_W'(n % SLOTS);
    while (slot_busy[s] != 0) begin
      @(posedge clk);
    end
    slot_busy[s] = 1;
    a_have[s]      <= '0;
    b_have[s]      <= '0;
    a_complete[s]  <= 1'b0;
    b_complete[s]  <= 1'b0;
    slot_active[s] <= chk.active;
    slot_nm[s]     <= NM_W'(chk.nm);
    slot_minmax[s] <= chk.minmax;
    slot_lap[s]    <= 1'((n / SLOTS) % 2);
    ka = 0;
    kb = 0;
    while (ka < chk.a.size() || kb < chk.b.size()) begin
      if (ka < chk.a.size() && $urandom_range(99) < chk.a_rate) begin
        a_store[s][ka] <= chk.a[ka];
        a_have[s]      <= count_t'(ka + 1);
        ka++;
        if (ka == chk.a.size()) a_complete[s] <= 1'b1;
      end
      if (kb < chk.b.size() && $urandom_range(99) < chk.b_rate) begin
        b_store[s][kb] <= chk.b[kb];
        b_have[s]      <= count_t'(kb + 1);
        kb++;
        if (kb == chk.b.size()) b_complete[s] <= 1'b1;
      end
      if (chk.a_rate == 100 && chk.b_rate == 100) begin
        continue;
      end
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  int unsigned fin_cycle     [$];
  int unsigned start_cycle   [$];

  // Start-to-start spacing is the step's own rate; closing times jitter by a
  // cycle between a close on the nm-th entry and a close on the last pair.
  // Every check is taken once, and a started check keeps the step busy
  int unsigned takes;
  logic        load_seen;

  // Checks compared per mode, and starts that change mode as the previous
  // check takes its last extraction
  int unsigned mode_checks   [2];
  int unsigned mode_switches;

  always @(posedge clk) begin
    if (cur_load) begin
      start_cycle.push_back(cycles);
    end
    load_seen <= cur_load;
    if (rst_n && cur_load && busy && (next_minmax != dut.cur_minmax)) begin
      mode_switches <= mode_switches + 1;
    end
    if (rst_n && take) begin
      takes <= takes + 1;
    end
    if (rst_n && load_seen && !busy) begin
      fail("step not busy after its start");
    end
  end

  // The scoreboard samples the reset as data; it is not a flop
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_valid) begin
        out_store[wr_slot][wr_index] <= wr_entry;
      end
      if (fin_valid) begin
        automatic msg_t got;
        automatic msg_t exp;
        if (expected.size() == 0) begin
          fail("output for a check that was never sent");
        end else begin
          exp = expected.pop_front();
          void'(exp_nm.pop_front());
          mode_checks[exp_minmax.pop_front()]++;
          for (int unsigned k = 0; k < fin_count; k++) begin
            got.push_back((wr_valid && k == 32'(wr_index)) ? wr_entry : out_store[fin_slot][k]);
          end
          if (got.size() != exp.size()) begin
            fail($sformatf("check %0d: count %0d, expected %0d", finished, got.size(), exp.size()));
          end else begin
            foreach (exp[k]) begin
              if (got[k] !== exp[k]) begin
                fail($sformatf(
                     "check %0d entry %0d: (%0d,%0d), expected (%0d,%0d)",
                     finished,
                     k,
                     got[k].sym,
                     got[k].ldr,
                     exp[k].sym,
                     exp[k].ldr
                     ));
              end
            end
          end
        end
        fin_cycle.push_back(cycles);
        finished <= finished + 1;
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // A slot is free a few cycles after its check closes, which covers the
  // discarded extraction in flight; a skipped check frees it at once
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    seen_slot <= next_slot;
    if (rst_n && (seen_slot != next_slot) && !slot_active[seen_slot]) begin
      slot_busy[seen_slot] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (free_timer[s] == 1) begin
        slot_busy[s] = 0;
      end
      if (free_timer[s] != 0) begin
        free_timer[s]--;
      end
    end
    if (fin_valid) begin
      free_timer[fin_slot] = 4;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Reference self-check
  // ==========================================================================
  // Values of algorithm sections 3 and 4: an absent message has gamma 0 in
  // both modes and gives every symbol the value 0, Lq(63) = 8 and
  // Lq(255) = 11
  task automatic check_reference();
    msg_t        absent;
    msg_t        single;
    msg_t        other;
    int unsigned empty_16;
    int unsigned empty_256;
    int unsigned empty_mm;
    int unsigned one_64;
    int unsigned one_256;
    sym_t        decision;
    single.push_back('{sym: 8'd0, ldr: 5'd0});
    other.push_back('{sym: 8'd5, ldr: 5'd0});
    other.push_back('{sym: 8'd3, ldr: 5'd0});
    other.push_back('{sym: 8'd9, ldr: 5'd4});
    empty_16  = gamma(absent, 16, 0);
    empty_256 = gamma(absent, 256, 15);
    empty_mm  = gamma_mm(absent, 64, 7);
    one_64    = gamma(single, 64, 3);
    one_256   = gamma(single, 256, 0);
    decision  = decide(absent, other, 16, 0);
    if (empty_16 != 0 || empty_256 != 0 || empty_mm != 0) begin
      fail($sformatf(
           "reference gamma of an absent message %0d, %0d and %0d (min-max), expected 0",
           empty_16,
           empty_256,
           empty_mm
           ));
    end
    if (one_64 != 5 || one_256 != 11) begin
      fail($sformatf("reference gamma of one entry %0d and %0d, expected 5 and 11", one_64, one_256
           ));
    end
    if (decision != 8'd3) begin
      fail($sformatf("reference decision against an absent message %0d, expected 3", decision));
    end
    $display("ecn: reference gamma %0d of an absent message, %0d and %0d of one entry", empty_16,
             one_64, one_256);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned active_count;
    errors   = 0;
    cycles   = 0;
    finished = 0;
    takes    = 0;
    mode_checks   = '{0, 0};
    mode_switches = 0;
    room_pct = 100;
    rst_n    = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      slot_lap[s]    = 1'b1;
      slot_active[s] = 1'b0;
      slot_nm[s]     = '0;
      slot_minmax[s] = 1'b0;
      a_have[s]      = '0;
      b_have[s]      = '0;
      a_complete[s]  = 1'b0;
      b_complete[s]  = 1'b0;
      slot_busy[s]   = 0;
      free_timer[s]  = 0;
    end
    check_reference();
    // A falling edge after time 0, so the asynchronous reset acts at once
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    add_directed();
    for (int unsigned k = 0; k < RANDOM_CHECKS; k++) begin
      checks.push_back(random_check());
    end
    add_burst(4, 256);
    add_burst(16, 256);
    add_burst(32, 256);

    active_count = 0;
    foreach (checks[n]) begin
      if (checks[n].active) begin
        expected.push_back(ecn(checks[n].a, checks[n].b, checks[n].nm, checks[n].minmax));
        exp_nm.push_back(checks[n].nm);
        exp_minmax.push_back(checks[n].minmax);
        active_count++;
      end
    end

    foreach (checks[n]) begin
      room_pct = (n + 36 < checks.size()) ? 80 : 100;
      feed(n, checks[n]);
    end

    while (finished < active_count) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    // Throughput of the three bursts: start-to-start interval inside each
    begin
      int unsigned base;
      int unsigned worst;
      automatic int unsigned nm_list[3] = '{4, 16, 32};
      base = active_count - 36;
      for (int unsigned g = 0; g < 3; g++) begin
        worst = 0;
        for (int unsigned k = 4; k < 12; k++) begin
          int unsigned gap;
          gap = start_cycle[base+g*12+k] - start_cycle[base+g*12+k-1];
          if (gap > worst) worst = gap;
        end
        $display("ecn: nm %0d back-to-back interval %0d cycles (limit %0d)", nm_list[g], worst,
                 nm_list[g] + 4);
        if (worst > nm_list[g] + 4) begin
          fail($sformatf("nm %0d interval %0d above nm+4", nm_list[g], worst));
        end
      end
    end

    if (expected.size() != 0) begin
      fail($sformatf("%0d checks never finished", expected.size()));
    end
    if (takes != checks.size()) begin
      fail($sformatf("%0d checks taken of %0d", takes, checks.size()));
    end
    $display("ecn: %0d checks sent, %0d compared (%0d EMS, %0d min-max)", checks.size(), finished,
             mode_checks[0], mode_checks[1]);
    $display("ecn: %0d back-to-back starts change mode", mode_switches);
    if (mode_checks[0] == 0 || mode_checks[1] == 0) begin
      fail("a mode was never compared");
    end
    if (mode_switches == 0) begin
      fail("no back-to-back start changed mode");
    end
    if (errors == 0) begin
      $display("PASS ecn");
    end else begin
      $display("FAIL ecn: %0d mismatches", errors);
      $fatal(1, "ecn failed");
    end
    $finish;
  end

endmodule
