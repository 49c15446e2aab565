// ============================================================================
// tb_cnp.sv : CNP against a forward-backward reference
// ============================================================================

module tb_cnp;
  import bxb_pkg::*;
  import bxb_tb_ecn_ref_pkg::*;

`ifndef TB_LANES
  `define TB_LANES 4
`endif
`ifndef TB_CNP_CHECKS
  `define TB_CNP_CHECKS CNP_CHECKS
`endif
`ifndef TB_CNP_ENTRIES
  `define TB_CNP_ENTRIES CNP_ENTRIES
`endif

  localparam cfg_t CFG = '{
      lanes: `TB_LANES,
      ports: CFG_DEFAULT.ports,
      nm_max: CFG_DEFAULT.nm_max,
      n_max: CFG_DEFAULT.n_max,
      edge_max: CFG_DEFAULT.edge_max,
      mb_max: CFG_DEFAULT.mb_max,
      nb_max: CFG_DEFAULT.nb_max,
      iter_max: CFG_DEFAULT.iter_max,
      codes: CFG_DEFAULT.codes,
      ecn_bubbles: CFG_DEFAULT.ecn_bubbles,
      jobs_max: CFG_DEFAULT.jobs_max
  };

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned CHECKS = `TB_CNP_CHECKS;
  localparam int unsigned ENTRIES = `TB_CNP_ENTRIES;
  localparam int unsigned CYCLES_MAX = 4000000;
  localparam int unsigned RANDOM_CHECKS = 400;
  localparam int unsigned APART_CHECKS = 48;
  localparam int unsigned RATE_CHECKS = 50;
  // Min-max repeats of the rate cases measure fewer checks, which keeps a
  // seed within one and a half times its EMS-only run time. Only nm 17, the
  // tightest loop budget, measures as many as in EMS.
  localparam int unsigned RATE_CHECKS_MM = 20;
  localparam int unsigned RATE_WARMUP = 12;
  // Arrival of the first check after an idle gap, in cycles after the last
  // output of the check before it, in pairs, the last pair long after the
  // credit
  localparam int GAP_OFFSETS[6] = '{-1, 0, 1, 2, 3, 30};
  // Scheduler read pipeline, VNU and multiply, ahead of the CNP
  localparam int unsigned LOOP_OUTSIDE = 21;

  typedef logic [15:0] tag_t;

  typedef struct {
    tag_t        tag;
    int unsigned dc;
    int unsigned nm;
    field_e      field;
    offset_t     offset;
    bit          minmax;
    msg_t        u[LANES][PORTS];
    msg_t        v[LANES][PORTS];
    sym_t        dec[LANES][PORTS];
  } check_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  check_ctl_t              in_ctl;
  tag_t                    in_tag;
  msg_beat_t               in_msg    [LANES];
  logic                    out_valid;
  logic                    out_ready;
  logic       [PORT_W-1:0] out_port;
  tag_t                    out_tag;
  cnp_beat_t               out_msg   [LANES];
  logic                    credit;

  bxb_cnp #(
      .CFG  (CFG),
      .tag_t(tag_t),
      .SLOTS(CHECKS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ctl   (in_ctl),
      .in_tag   (in_tag),
      .in_msg   (in_msg),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_port (out_port),
      .out_tag  (out_tag),
      .out_msg  (out_msg),
      .credit   (credit)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned credits;
  int unsigned sent;
  int unsigned received;
  int unsigned nm17_repeats;
  int unsigned hunt_checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL cnp: watchdog after %0d cycles, %0d sent, %0d received, %0d credits", cycles,
               sent, received, credits);
      $fatal(1, "watchdog");
    end
  end

  // A run with this many errors stops, because the assertions of a broken
  // design can fill the log for the rest of the run
  localparam int unsigned ERRORS_MAX = 200;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) begin
      $error("cnp: %s", what);
    end
    if (errors >= ERRORS_MAX) begin
      $display("FAIL cnp: %0d errors, run stopped", errors);
      $fatal(1, "cnp failed");
    end
  endtask

  // ==========================================================================
  // Reference, written from the fixed-point rules
  // ==========================================================================
  task automatic reference(inout check_t chk);
    msg_t fwd[PORTS+1];
    msg_t bwd[PORTS+2];
    int unsigned dc;
    int unsigned q;
    dc = chk.dc;
    q  = field_q(chk.field);
    for (int unsigned l = 0; l < LANES; l++) begin
      // Messages are numbered 1..dc as in the rules, U_k in port k-1
      fwd[1] = chk.u[l][0];
      for (int unsigned k = 2; k <= dc - 1; k++) begin
        fwd[k] = ecn(fwd[k-1], chk.u[l][k-1], chk.nm, chk.minmax);
      end
      bwd[dc] = chk.u[l][dc-1];
      for (int unsigned k = dc - 1; k >= 2; k--) begin
        bwd[k] = ecn(bwd[k+1], chk.u[l][k-1], chk.nm, chk.minmax);
      end
      chk.v[l][0]    = bwd[2];
      chk.v[l][dc-1] = fwd[dc-1];
      for (int unsigned k = 2; k <= dc - 1; k++) begin
        chk.v[l][k-1] = ecn(fwd[k-1], bwd[k+1], chk.nm, chk.minmax);
      end
      for (int unsigned p = 0; p < dc; p++) begin
        chk.dec[l][p] = decide(chk.u[l][p], chk.v[l][p], q, 32'(chk.offset), chk.minmax);
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic msg_t make_msg(input int unsigned nm, input int unsigned q,
                                    input int unsigned step, input int unsigned tie_pct);
    msg_t        msg;
    sym_t        pool[$];
    int unsigned ldr;
    for (int unsigned s = 0; s < q; s++) begin
      pool.push_back(sym_t'(s));
    end
    pool.shuffle();
    ldr = 0;
    for (int unsigned k = 0; k < nm; k++) begin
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

  // Random basis of a subspace of dim dimensions
  function automatic void make_basis(input int unsigned q, input int unsigned dim,
                                     output sym_t basis[$]);
    basis.delete();
    while (basis.size() < dim) begin
      sym_t cand;
      cand = sym_t'($urandom_range(q - 1, 1));
      if (!in_span(basis, cand)) basis.push_back(cand);
    end
  endfunction

  function automatic bit in_span(input sym_t basis[$], input sym_t value);
    for (int unsigned c = 0; c < (1 << basis.size()); c++) begin
      sym_t combo = '0;
      foreach (basis[k]) begin
        if (c[k]) combo ^= basis[k];
      end
      if (combo == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Symbols from a random subspace just large enough for nm, so most pair
  // sums repeat a symbol and the steps run short of distinct entries
  function automatic msg_t make_dup_msg(input int unsigned nm, input int unsigned q);
    msg_t        msg;
    sym_t        basis[$];
    sym_t        span [$];
    int unsigned bits;
    int unsigned dim;
    int unsigned ldr;
    bits = $clog2(q);
    dim  = $clog2(nm);
    if (dim < bits && $urandom_range(2) == 0) begin
      dim++;
    end
    make_basis(q, dim, basis);
    for (int unsigned c = 0; c < (1 << dim); c++) begin
      sym_t combo = '0;
      foreach (basis[k]) begin
        if (c[k]) combo ^= basis[k];
      end
      span.push_back(combo);
    end
    span.shuffle();
    ldr = 0;
    for (int unsigned k = 0; k < nm; k++) begin
      if (k > 0 && ($urandom_range(99) >= 50)) begin
        ldr += $urandom_range(3, 1);
      end
      msg.push_back('{sym: span[k], ldr: ldr_t'((ldr > 31) ? 31 : ldr)});
    end
    return msg;
  endfunction

  typedef enum {
    MSG_PLAIN,
    MSG_DUP,
    MSG_STALL,
    MSG_STALL_MM,
    MSG_APART,
    MSG_SHARED,
    MSG_SHARED_TIES,
    MSG_HEAD,
    MSG_BACK,
    MSG_MIX
  } msg_kind_e;

  function automatic string kind_name(input msg_kind_e kind);
    case (kind)
      MSG_PLAIN:       return "plain";
      MSG_DUP:         return "dup";
      MSG_STALL:       return "stall";
      MSG_STALL_MM:    return "stall-mm";
      MSG_APART:       return "apart";
      MSG_SHARED:      return "shared";
      MSG_SHARED_TIES: return "ties";
      MSG_HEAD:        return "head";
      MSG_BACK:        return "back";
      default:         return "mix";
    endcase
  endfunction

  // Span of the first dim vectors of a basis, in the order of their
  // combinations, so the span of a smaller prefix comes first
  function automatic void span_of(input sym_t basis[$], input int unsigned dim,
                                  output sym_t span[$]);
    span.delete();
    for (int unsigned c = 0; c < (1 << dim); c++) begin
      sym_t combo = '0;
      for (int unsigned k = 0; k < dim; k++) begin
        if (c[k]) combo ^= basis[k];
      end
      span.push_back(combo);
    end
  endfunction

  // Hunt parameters, drawn once per check
  typedef struct {
    int unsigned tie_pct;
    int unsigned step;
    int unsigned head_dim;
    int unsigned head_slope;
    int unsigned tail_ldr;
  } hunt_draw_t;

  // Every port of a lane draws from one subspace of the smallest dimension
  // that holds nm symbols, so every pair sum of every step falls inside it
  function automatic msg_t make_shared_msg(input int unsigned nm, input sym_t basis[$],
                                           input hunt_draw_t draw);
    msg_t        msg;
    sym_t        span[$];
    int unsigned ldr;
    span_of(basis, basis.size(), span);
    span.shuffle();
    ldr = 0;
    for (int unsigned k = 0; k < nm; k++) begin
      if (k > 0 && ($urandom_range(99) >= draw.tie_pct)) begin
        ldr += $urandom_range(draw.step, 1);
      end
      msg.push_back('{sym: span[k], ldr: ldr_t'((ldr > 31) ? 31 : ldr)});
    end
    return msg;
  endfunction

  // Stall input widened: the head is a subspace of 2, 4 or 8 symbols at
  // LDRs 0, flat 1 or rising, and the tail is drawn from the rest of the
  // lane's subspace at a nearly flat LDR
  function automatic msg_t make_head_msg(input int unsigned nm, input sym_t basis[$],
                                         input hunt_draw_t draw);
    msg_t        msg;
    sym_t        span [$];
    sym_t        head [$];
    sym_t        tail [$];
    int unsigned size;
    int unsigned ldr;
    span_of(basis, basis.size(), span);
    size = 1 << draw.head_dim;
    foreach (span[k]) begin
      if (k < size) head.push_back(span[k]);
      else tail.push_back(span[k]);
    end
    head.shuffle();
    tail.shuffle();
    foreach (head[k]) begin
      case (draw.head_slope)
        0:       ldr = 0;
        1:       ldr = (k == 0) ? 0 : 1;
        default: ldr = k;
      endcase
      msg.push_back('{sym: head[k], ldr: ldr_t'(ldr)});
    end
    ldr = draw.tail_ldr;
    for (int unsigned k = size; k < nm; k++) begin
      if ($urandom_range(99) < 20) ldr++;
      msg.push_back('{sym: tail[k-size], ldr: ldr_t'((ldr > 31) ? 31 : ldr)});
    end
    return msg;
  endfunction

  // Stall input: four head entries, then symbols outside the head at 20
  function automatic msg_t make_stall_msg(input int unsigned nm, input int unsigned q,
                                          input entry_t head[4]);
    msg_t msg;
    sym_t rest[$];
    for (int unsigned s = 0; s < q; s++) begin
      bit used = 1'b0;
      foreach (head[k]) used |= (head[k].sym == sym_t'(s));
      if (!used) rest.push_back(sym_t'(s));
    end
    rest.shuffle();
    for (int unsigned k = 0; k < nm; k++) begin
      if (k < 4) begin
        msg.push_back(head[k]);
      end else begin
        msg.push_back('{sym: rest[k-4], ldr: ldr_t'(20)});
      end
    end
    return msg;
  endfunction

  // EMS stall case: symbols 0 to 3 at LDRs 0,0,0,0 on the last port and
  // 0,1,1,1 elsewhere
  function automatic msg_t make_stall_ems_msg(input int unsigned nm, input int unsigned q,
                                              input bit last_port);
    entry_t head[4];
    for (int unsigned k = 0; k < 4; k++) begin
      head[k] = '{sym: sym_t'(k), ldr: ldr_t'((last_port || k == 0) ? 0 : 1)};
    end
    return make_stall_msg(nm, q, head);
  endfunction

  // Min-max stall case: the four symbols of one two-dimensional subspace at
  // LDRs 0 to 3, in an order drawn per message
  function automatic msg_t make_stall_mm_msg(input int unsigned nm, input int unsigned q,
                                             input sym_t basis[$]);
    sym_t   span[$];
    entry_t head[4];
    span = '{sym_t'(0), basis[0], basis[1], basis[0] ^ basis[1]};
    span.shuffle();
    foreach (head[k]) head[k] = '{sym: span[k], ldr: ldr_t'(k)};
    return make_stall_msg(nm, q, head);
  endfunction

  // Each port draws its symbols from its own coset of one subspace, with the
  // cosets summing outside it. Every V then lies in a coset other than that
  // of its U, so no V symbol is in U and both gammas settle every decision.
  function automatic void make_apart_msgs(inout check_t chk, input int unsigned lane);
    int unsigned q;
    int unsigned bits;
    int unsigned dim;
    sym_t        basis [    $];
    sym_t        coset [PORTS];
    sym_t        total;
    q    = field_q(chk.field);
    bits = $clog2(q);
    dim  = $clog2(chk.nm);
    if (dim + 1 < bits && $urandom_range(1) == 0) begin
      dim++;
    end
    make_basis(q, dim, basis);
    forever begin
      total = '0;
      for (int unsigned p = 0; p < chk.dc; p++) begin
        coset[p] = sym_t'($urandom_range(q - 1));
        total ^= coset[p];
      end
      if (!in_span(basis, total)) break;
    end
    for (int unsigned p = 0; p < chk.dc; p++) begin
      int unsigned order[$];
      int unsigned ldr;
      for (int unsigned c = 0; c < (1 << dim); c++) begin
        order.push_back(c);
      end
      order.shuffle();
      ldr = 0;
      chk.u[lane][p].delete();
      for (int unsigned k = 0; k < chk.nm; k++) begin
        sym_t sym = coset[p];
        foreach (basis[b]) begin
          if (order[k][b]) sym ^= basis[b];
        end
        if (k > 0) begin
          ldr += $urandom_range(3);
        end
        chk.u[lane][p].push_back('{sym: sym, ldr: ldr_t'((ldr > 31) ? 31 : ldr)});
      end
    end
  endfunction

  function automatic check_t make_check(input int unsigned dc, input int unsigned nm,
                                        input field_e field, input tag_t tag,
                                        input msg_kind_e kind = MSG_PLAIN, input bit minmax = 1'b0);
    check_t     chk;
    sym_t       basis[$];
    hunt_draw_t draw;
    chk.tag    = tag;
    chk.dc     = dc;
    chk.nm     = nm;
    chk.field  = field;
    chk.offset = offset_t'($urandom_range(15));
    chk.minmax = minmax;
    // Hunt kinds draw only for themselves, so the other kinds keep their
    // sequence of draws for a given seed
    if (kind inside {MSG_SHARED, MSG_SHARED_TIES, MSG_HEAD, MSG_BACK, MSG_MIX}) begin
      draw.tie_pct    = (kind == MSG_SHARED_TIES) ? 85 : 50;
      draw.step       = (kind == MSG_SHARED_TIES) ? 1 : $urandom_range(3, 1);
      draw.head_dim   = $urandom_range(3, 1);
      draw.head_slope = $urandom_range(2);
      draw.tail_ldr   = (draw.head_slope == 2) ? 8 + $urandom_range(12) : 2 + $urandom_range(18);
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      if (kind == MSG_APART) begin
        make_apart_msgs(chk, l);
        continue;
      end
      if (kind == MSG_STALL_MM) begin
        make_basis(field_q(field), 2, basis);
      end
      if (kind inside {MSG_SHARED, MSG_SHARED_TIES, MSG_HEAD, MSG_BACK, MSG_MIX}) begin
        make_basis(field_q(field), $clog2(nm), basis);
      end
      for (int unsigned p = 0; p < dc; p++) begin
        msg_kind_e port_kind;
        port_kind = kind;
        if (kind == MSG_BACK) begin
          port_kind = (p == 0) ? MSG_PLAIN : MSG_HEAD;
        end
        if (kind == MSG_MIX) begin
          case ($urandom_range(
              3
          ))
            0:       port_kind = MSG_PLAIN;
            1:       port_kind = MSG_DUP;
            2:       port_kind = MSG_SHARED;
            default: port_kind = MSG_HEAD;
          endcase
        end
        case (port_kind)
          MSG_DUP: chk.u[l][p] = make_dup_msg(nm, field_q(field));
          MSG_STALL: chk.u[l][p] = make_stall_ems_msg(nm, field_q(field), p == dc - 1);
          MSG_STALL_MM: chk.u[l][p] = make_stall_mm_msg(nm, field_q(field), basis);
          MSG_SHARED, MSG_SHARED_TIES: chk.u[l][p] = make_shared_msg(nm, basis, draw);
          MSG_HEAD: chk.u[l][p] = make_head_msg(nm, basis, draw);
          default: begin
            chk.u[l][p] = make_msg(nm, field_q(field), $urandom_range(6, 1), $urandom_range(40));
            // An occasional forced symbol: 0 at LDR 0, the rest at 31
            if ($urandom_range(40) == 0) begin
              for (int unsigned k = 1; k < nm; k++) begin
                chk.u[l][p][k].ldr = ldr_t'(31);
              end
            end
          end
        endcase
      end
    end
    return chk;
  endfunction

  function automatic check_t random_check(input tag_t tag);
    int unsigned dc;
    int unsigned nm;
    field_e      field;
    msg_kind_e   kind;
    case ($urandom_range(
        4
    ))
      0:       nm = 4;
      1:       nm = 16;
      2:       nm = 32;
      default: nm = $urandom_range(32, 4);
    endcase
    case ($urandom_range(
        2
    ))
      0:       field = GF16;
      1:       field = GF64;
      default: field = GF256;
    endcase
    if (nm > 16 && field == GF16) begin
      field = GF64;
    end
    dc   = $urandom_range(8, 4);
    kind = ($urandom_range(3) == 0) ? MSG_DUP : MSG_PLAIN;
    return make_check(dc, nm, field, tag, kind, $urandom_range(1));
  endfunction

  // Every V apart from its U, at an nm of at most half the field
  function automatic check_t apart_check(input tag_t tag, input bit minmax);
    int unsigned dc;
    int unsigned nm;
    field_e      field;
    case ($urandom_range(
        2
    ))
      0:       field = GF16;
      1:       field = GF64;
      default: field = GF256;
    endcase
    dc = $urandom_range(8, 4);
    nm = $urandom_range((field == GF16) ? 8 : 32, 4);
    return make_check(dc, nm, field, tag, MSG_APART, minmax);
  endfunction

  check_t      expected       [$];
  int unsigned issue_cycle    [$];
  int unsigned credit_cycle   [$];
  int unsigned released;
  int unsigned credit_delay;
  int          ready_pct;

  // Idle gaps, where the driver holds the next check until gap_check has left
  int unsigned arrive_cycle   [$];
  int unsigned done_cycle     [$];
  int unsigned sent_beats;
  int unsigned out_beats;
  int unsigned out_beats_seen;
  logic        out_valid_seen;
  int          gap_check;
  int          gap_offset;
  int unsigned gap_arrive;
  int unsigned hold_beats;
  int unsigned hold_release;

  localparam field_e RATE_FIELDS[3] = '{GF16, GF64, GF256};
  localparam int unsigned RATE_NM[6] = '{4, 12, 17, 20, 24, 32};

  // ==========================================================================
  // Credit model
  // ==========================================================================
  // A check takes the next power of two at or above nm entries of the input
  // rings, at a base aligned to that size. The checks in flight, from the
  // base of the oldest to the end of the newest, must fit in ENTRIES, and at
  // most CHECKS of them may be in flight.
  longint unsigned flight_base[$];
  longint unsigned next_base;

  function automatic longint unsigned alloc_of(input int unsigned nm);
    longint unsigned size = 4;
    while (size < nm) size *= 2;
    return size;
  endfunction

  function automatic longint unsigned aligned(input int unsigned nm);
    longint unsigned size = alloc_of(nm);
    return (next_base + size - 1) / size * size;
  endfunction

  function automatic bit room(input int unsigned nm);
    longint unsigned base = aligned(nm);
    longint unsigned oldest = (flight_base.size() != 0) ? flight_base[0] : base;
    return (credits != 0) && (base + alloc_of(nm) - oldest <= ENTRIES);
  endfunction

  // Credit loop budget: the checks in flight that both credits allow, each
  // held for nm + 4 cycles
  function automatic int unsigned flight_limit(input int unsigned nm);
    longint unsigned in_flight = ENTRIES / alloc_of(nm);
    if (in_flight > CHECKS) in_flight = CHECKS;
    return int'(in_flight);
  endfunction

  function automatic int unsigned loop_budget(input int unsigned nm);
    return flight_limit(nm) * (nm + 4);
  endfunction

  // A credit is handed back to the issue side credit_delay cycles after its
  // pulse. Both the credit process and send() call this at the clock edge,
  // and the count of released credits keeps it idempotent.
  task automatic release_credits();
    while (released < credit_cycle.size() && credit_cycle[released] + credit_delay <= cycles) begin
      released++;
      credits++;
      if (flight_base.size() == 0) begin
        fail("credit with no check in flight");
      end else begin
        void'(flight_base.pop_front());
      end
    end
  endtask

  task automatic take(input int unsigned nm);
    longint unsigned base = aligned(nm);
    credits--;
    flight_base.push_back(base);
    next_base = base + alloc_of(nm);
  endtask

  // ==========================================================================
  // Input driver
  // ==========================================================================
  // One process drives the inputs, on the falling edge. Nonblocking writes to
  // one signal from two statements in one time step can be committed in
  // source order rather than execution order, which dropped the first beat
  // of a check sent right after another.
  typedef struct {
    check_ctl_t            ctl;
    tag_t                  tag;
    msg_beat_t [LANES-1:0] msg;
  } drive_t;

  drive_t beats[$];

  function automatic bit gap_open();
    if (gap_check < 0) return 1'b1;
    if (gap_offset <= 0) return cycles >= gap_arrive;
    return done_cycle.size() > gap_check && cycles >= done_cycle[gap_check] + gap_offset;
  endfunction

  always @(negedge clk) begin
    out_beats_seen <= out_beats;
    out_valid_seen <= out_valid;
    if (beats.size() != 0 && gap_open()) begin
      automatic drive_t beat = beats.pop_front();
      in_valid <= 1'b1;
      in_ctl   <= beat.ctl;
      in_tag   <= beat.tag;
      for (int unsigned l = 0; l < LANES; l++) begin
        in_msg[l] <= beat.msg[l];
      end
    end else begin
      in_valid <= 1'b0;
    end
  end

  // A check is queued whole, so its beats leave in consecutive cycles; the
  // task returns on the edge that takes the last one
  task automatic send(input check_t chk);
    int unsigned beat_count;
    beat_count = (chk.nm + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
    release_credits();
    while (!room(
        chk.nm
    )) begin
      @(posedge clk);
      release_credits();
    end
    take(chk.nm);
    issue_cycle.push_back(cycles);
    sent_beats += chk.dc * beat_count;
    expected.push_back(chk);
    for (int unsigned p = 0; p < chk.dc; p++) begin
      for (int unsigned b = 0; b < beat_count; b++) begin
        drive_t beat;
        beat.tag             = chk.tag;
        beat.ctl.port        = PORT_W'(p);
        beat.ctl.dc          = DC_W'(chk.dc);
        beat.ctl.mode.field  = chk.field;
        beat.ctl.mode.nm     = NM_W'(chk.nm);
        beat.ctl.mode.offset = chk.offset;
        beat.ctl.mode.minmax = chk.minmax;
        for (int unsigned l = 0; l < LANES; l++) begin
          beat.msg[l].first = (b == 0);
          beat.msg[l].last  = (b == beat_count - 1);
          beat.msg[l].count = count_t'(chk.nm);
          for (int unsigned e = 0; e < BEAT_ENTRIES; e++) begin
            beat.msg[l].entries[e] =
                (b * BEAT_ENTRIES + e < chk.nm) ? chk.u[l][p][b*BEAT_ENTRIES+e] : '0;
          end
        end
        beats.push_back(beat);
      end
    end
    while (beats.size() != 0) begin
      @(posedge clk);
    end
    sent++;
  endtask

  // Testbench processes sample the reset as data and update their own
  // counters at once
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n && credit) begin
      credit_cycle.push_back(cycles);
    end
    if (rst_n && in_valid && in_ctl.port == 0 && in_msg[0].first) begin
      arrive_cycle.push_back(cycles);
    end
    release_credits();
    out_ready <= ready_next($urandom_range(99) < ready_pct);
  end

  // The last beat before a gap waits until hold_release and then leaves at
  // once, so that the next check can arrive before or with it
  function automatic logic ready_next(input logic drawn);
    int unsigned accepted;
    if (hold_beats == 0) return drawn;
    accepted = out_beats_seen + 32'(out_valid && out_ready);
    if (accepted + 1 != hold_beats) return drawn;
    return cycles + 1 >= hold_release;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  bit          port_seen[PORTS];
  int          cur_port;
  int unsigned cur_beat;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        fail("output with no check in flight");
      end else begin
        automatic int unsigned p = 32'(out_port);
        automatic int unsigned nmb = (expected[0].nm + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
        if (out_tag !== expected[0].tag) begin
          fail($sformatf("check %0d: tag %0h, expected %0h", received, out_tag, expected[0].tag));
        end
        if (cur_port < 0) begin
          if (p >= expected[0].dc || port_seen[p]) begin
            fail($sformatf("check %0d: port %0d unexpected", received, p));
          end
          cur_port = p;
          cur_beat = 0;
        end else if (p != cur_port) begin
          fail($sformatf("check %0d: port %0d interleaved with %0d", received, p, cur_port));
        end
        for (int unsigned l = 0; l < LANES; l++) begin
          automatic msg_t exp = expected[0].v[l][p];
          if (out_msg[l].first !== (cur_beat == 0) || out_msg[l].last !== (cur_beat == nmb - 1))
          begin
            fail($sformatf("check %0d port %0d lane %0d: beat flags wrong", received, p, l));
          end
          if (32'(out_msg[l].count) != exp.size()) begin
            fail($sformatf(
                 "check %0d port %0d lane %0d: count %0d, expected %0d",
                 received,
                 p,
                 l,
                 out_msg[l].count,
                 exp.size()
                 ));
          end
          if (out_msg[l].decision !== expected[0].dec[l][p]) begin
            fail($sformatf(
                 "check %0d port %0d lane %0d: decision %0d, expected %0d",
                 received,
                 p,
                 l,
                 out_msg[l].decision,
                 expected[0].dec[l][p]
                 ));
          end
          for (int unsigned e = 0; e < BEAT_ENTRIES; e++) begin
            automatic int unsigned index = cur_beat * BEAT_ENTRIES + e;
            if (index < exp.size() && out_msg[l].entries[e] !== exp[index]) begin
              fail($sformatf(
                   "check %0d port %0d lane %0d entry %0d: (%0d,%0d), expected (%0d,%0d)",
                   received,
                   p,
                   l,
                   index,
                   out_msg[l].entries[e].sym,
                   out_msg[l].entries[e].ldr,
                   exp[index].sym,
                   exp[index].ldr
                   ));
            end
            // Entries past the count are zero
            if (index >= exp.size() && out_msg[l].entries[e] !== '0) begin
              fail($sformatf(
                   "check %0d port %0d lane %0d entry %0d past count %0d: (%0d,%0d), expected zero",
                   received,
                   p,
                   l,
                   index,
                   exp.size(),
                   out_msg[l].entries[e].sym,
                   out_msg[l].entries[e].ldr
                   ));
            end
          end
        end
        cur_beat++;
        out_beats++;
        if (cur_beat == nmb) begin
          port_seen[p] = 1'b1;
          cur_port     = -1;
          begin
            automatic bit complete = 1'b1;
            for (int unsigned k = 0; k < expected[0].dc; k++) begin
              complete &= port_seen[k];
            end
            if (complete) begin
              void'(expected.pop_front());
              done_cycle.push_back(cycles);
              received++;
              for (int unsigned k = 0; k < PORTS; k++) begin
                port_seen[k] = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Ring occupancy
  // ==========================================================================
  // Worst occupancy of each ring over every lane since the last clear, read
  // from the lanes' own monitors, whose assertions hold it within each depth
  localparam int unsigned MIDS = PORTS - 2;
  localparam int unsigned RINGS = PORTS + 3 * MIDS;

  int unsigned lane_occupancy [LANES] [RINGS];
  int unsigned occupancy_worst[RINGS];

  for (genvar l = 0; l < LANES; l++) begin : g_occupancy
    for (genvar r = 0; r < RINGS; r++) begin : g_ring
      assign lane_occupancy[l][r] = 32'(dut.g_lane[l].u_lane.g_live_checks[r].occupancy);
    end
  end

  always @(posedge clk) begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (lane_occupancy[l][r] > occupancy_worst[r]) begin
          occupancy_worst[r] = lane_occupancy[l][r];
        end
      end
    end
  end

  function automatic string ring_name(input int unsigned r);
    if (r < PORTS) begin
      return $sformatf("U_%0d", r + 1);
    end
    case ((r - PORTS) / MIDS)
      0:       return $sformatf("F_%0d", (r - PORTS) % MIDS + 2);
      1:       return $sformatf("B_%0d", (r - PORTS) % MIDS + 2);
      default: return $sformatf("V_%0d", (r - PORTS) % MIDS + 2);
    endcase
  endfunction

  // ==========================================================================
  // Acceptance interval
  // ==========================================================================
  // The testbench issues like the scheduler: a check at least nm+4 cycles
  // after the previous one and only with a credit, the output never stalled.
  // After the warm-up every interval must stay at nm+4.
  task automatic drain();
    while (expected.size() != 0 || credits != CHECKS) begin
      @(posedge clk);
    end
  endtask

  task automatic finish_test();
    if (received != sent) begin
      fail($sformatf("%0d checks sent, %0d received", sent, received));
    end
    if (credits != CHECKS) begin
      fail($sformatf("%0d credits back of %0d", credits, CHECKS));
    end
    $display("cnp: %0d checks compared on %0d lanes", received, LANES);
    if (errors == 0) begin
      $display("PASS cnp");
    end else begin
      $display("FAIL cnp: %0d errors", errors);
      $fatal(1, "cnp failed");
    end
    $finish;
  endtask

  task automatic rate_run(input string name, input int unsigned dc, input int unsigned nm,
                          input field_e field, input msg_kind_e kind, input bit minmax,
                          input int unsigned measured = RATE_CHECKS);
    int unsigned first;
    int unsigned worst;
    int unsigned latency_worst;
    real         mean;
    string       mode;
    string       line;
    mode      = minmax ? "min-max" : "EMS";
    ready_pct = 100;
    drain();
    foreach (occupancy_worst[r]) occupancy_worst[r] = 0;
    first = issue_cycle.size();
    for (int unsigned n = 0; n < RATE_WARMUP + measured; n++) begin
      check_t chk;
      chk = make_check(dc, nm, field, tag_t'(32'h8000 + n), kind, minmax);
      reference(chk);
      if (n != 0) begin
        while (cycles < issue_cycle[$] + nm + 4) begin
          @(posedge clk);
        end
      end
      send(chk);
    end
    drain();
    worst = 0;
    for (
        int unsigned n = first + RATE_WARMUP + 1; n <= first + RATE_WARMUP + measured - 1; n++
    ) begin
      automatic int unsigned gap = issue_cycle[n] - issue_cycle[n-1];
      if (gap > worst) worst = gap;
    end
    mean = real'(issue_cycle[first+RATE_WARMUP+measured-1] - issue_cycle[first+RATE_WARMUP])
        / real'(measured - 1);
    latency_worst = 0;
    for (int unsigned n = first; n < first + RATE_WARMUP + measured; n++) begin
      automatic int unsigned latency = credit_cycle[n] - issue_cycle[n];
      if (latency > latency_worst) latency_worst = latency;
    end
    $display(
        "cnp: rate %-6s %-7s dc %0d nm %2d q %3d checks %2d interval mean %5.2f max %0d (limit %0d) latency %0d loop %0d (budget %0d)",
        name, mode, dc, nm, field_q(field), RATE_WARMUP + measured, mean, worst, nm + 4,
        latency_worst, latency_worst + LOOP_OUTSIDE, loop_budget(nm));
    line = $sformatf("cnp: occupancy %-6s %-7s dc %0d nm %2d q %3d:", name, mode, dc, nm,
                     field_q(field));
    for (int unsigned r = 0; r < RINGS; r++) begin
      line = {line, $sformatf(" %s %0d", ring_name(r), occupancy_worst[r])};
    end
    $display("%s", line);
    if (worst > nm + 4) begin
      fail($sformatf(
           "%s %s dc %0d nm %0d q %0d: interval %0d above nm+4 = %0d",
           name,
           mode,
           dc,
           nm,
           field_q(
               field
           ),
           worst,
           nm + 4
           ));
    end
    if (latency_worst + LOOP_OUTSIDE > loop_budget(nm)) begin
      fail($sformatf(
           "%s %s dc %0d nm %0d q %0d: latency %0d + %0d outside the CNP above the loop budget %0d",
           name,
           mode,
           dc,
           nm,
           field_q(
               field
           ),
           latency_worst,
           LOOP_OUTSIDE,
           loop_budget(
               nm
           )
           ));
    end
  endtask

  // ==========================================================================
  // Idle gaps
  // ==========================================================================
  // The check after a gap reuses a slot whose ready word still holds the
  // ports of its previous check. Small checks keep these runs short.
  function automatic check_t gap_draw(input bit minmax);
    int unsigned dc;
    int unsigned nm;
    field_e      field;
    msg_kind_e   kind;
    nm = $urandom_range(16, 4);
    case ($urandom_range(
        2
    ))
      0:       field = GF16;
      1:       field = GF64;
      default: field = GF256;
    endcase
    dc   = $urandom_range(PORTS, 4);
    kind = ($urandom_range(3) == 0) ? MSG_DUP : MSG_PLAIN;
    return make_check(dc, nm, field, tag_t'(32'h6000 + sent), kind, minmax);
  endfunction

  task automatic send_drawn(input bit minmax);
    check_t chk;
    chk = gap_draw(minmax);
    reference(chk);
    send(chk);
  endtask

  // At an offset of 0 or below, the last beat before the gap is held until
  // the new check has arrived and leaves -offset cycles after it. Above 0,
  // the new check arrives offset cycles after that beat has left.
  task automatic send_after_gap(input bit minmax, input int offset);
    check_t chk;
    chk = gap_draw(minmax);
    reference(chk);
    gap_check  = int'(sent) - 1;
    gap_offset = offset;
    if (offset <= 0) begin
      hold_release = '1;
      hold_beats   = sent_beats;
      do begin
        @(posedge clk);
      end while (out_beats_seen + 1 != hold_beats || !out_valid_seen);
      gap_arrive   = cycles + 2;
      hold_release = 32'(int'(gap_arrive) - offset);
    end
    send(chk);
    gap_check  = -1;
    hold_beats = 0;
  endtask

  // Slot 0 is reused after the first gap and again after the second
  task automatic gap_run(input bit minmax, input int first_offset, input int second_offset,
                         input int unsigned pct);
    int          offset[2];
    int unsigned after [2];
    ready_pct = pct;
    offset    = '{first_offset, second_offset};
    do begin
      send_drawn(minmax);
    end while (sent % CHECKS != 0);
    for (int unsigned g = 0; g < 2; g++) begin
      after[g] = sent;
      send_after_gap(minmax, offset[g]);
      repeat ((g == 0) ? CHECKS - 1 : 1) send_drawn(minmax);
    end

    // Each arrival against the last output before it
    for (int unsigned g = 0; g < 2; g++) begin
      automatic int seen = int'(arrive_cycle[after[g]]) - int'(done_cycle[after[g]-1]);
      if (seen != offset[g]) begin
        fail($sformatf(
             "gap before check %0d: arrived %0d cycles after the last output, not %0d",
             after[g],
             seen,
             offset[g]
             ));
      end
    end
    $display(
        "cnp: gap %-7s checks %0d and %0d arrive %0d and %0d cycles after the last output, out_ready %0d %%",
        minmax ? "min-max" : "EMS", after[0], after[1], offset[0], offset[1], pct);
  endtask

  // ==========================================================================
  // Credit loop hunt
  // ==========================================================================
  // Checks are issued every nm+4 cycles with each credit held LOOP_OUTSIDE
  // cycles before reuse, as the scheduler sees it. The credits are then full
  // in steady state, and a loop above the budget delays the next issue.
  localparam int unsigned HUNT_NM[6] = '{17, 18, 19, 20, 24, 32};
  localparam field_e HUNT_FIELDS[2] = '{GF64, GF256};
  localparam msg_kind_e HUNT_KINDS[8] = '{
      MSG_DUP,
      MSG_SHARED,
      MSG_SHARED_TIES,
      MSG_HEAD,
      MSG_BACK,
      MSG_MIX,
      MSG_STALL,
      MSG_STALL_MM
  };

  typedef struct {
    int unsigned latency;
    int unsigned check;
    msg_kind_e   kind;
    int unsigned slips;
    int unsigned interval;
  } hunt_result_t;

  task automatic hunt_run(input int unsigned dc, input int unsigned nm, input field_e field,
                          input msg_kind_e kind, input bit minmax, input int unsigned checks,
                          output hunt_result_t result);
    int unsigned first;
    ready_pct = 100;
    drain();
    first = issue_cycle.size();
    for (int unsigned n = 0; n < checks; n++) begin
      check_t chk;
      chk = make_check(dc, nm, field, tag_t'(32'hc000 + n), kind, minmax);
      reference(chk);
      if (n != 0) begin
        while (cycles < issue_cycle[$] + nm + 4) begin
          @(posedge clk);
        end
      end
      send(chk);
    end
    drain();

    result = '{latency: 0, check: 0, kind: kind, slips: 0, interval: 0};
    for (int unsigned n = first; n < first + checks; n++) begin
      automatic int unsigned latency = credit_cycle[n] - issue_cycle[n];
      if (latency > result.latency) begin
        result.latency = latency;
        result.check   = n - first;
      end
      if (n > first) begin
        automatic int unsigned gap = issue_cycle[n] - issue_cycle[n-1];
        if (gap > nm + 4) result.slips++;
        if (gap > result.interval) result.interval = gap;
      end
    end
  endtask

  task automatic hunt(input int unsigned measured);
    int unsigned  nm;
    int unsigned  budget;
    string        mode;
    string        name;
    int unsigned  total;
    int unsigned  over;
    int unsigned  longest_loop;
    int unsigned  longest_budget;
    int           margin_worst;
    string        longest_case;
    string        margin_case;
    hunt_result_t result;
    hunt_result_t worst;
    total          = 0;
    over           = 0;
    longest_loop   = 0;
    longest_budget = 0;
    margin_worst   = -1000;
    credit_delay   = LOOP_OUTSIDE;

    for (int minmax = 0; minmax <= 1; minmax++) begin
      foreach (HUNT_FIELDS[f]) begin
        foreach (HUNT_NM[k]) begin
          for (int unsigned dc = PORTS; dc >= ((HUNT_NM[k] == 17) ? 6 : PORTS); dc--) begin
            nm     = HUNT_NM[k];
            budget = loop_budget(nm);
            mode   = minmax ? "min-max" : "EMS";
            name   = $sformatf("%s q %0d nm %0d dc %0d", mode, field_q(HUNT_FIELDS[f]), nm, dc);
            worst  = '{latency: 0, check: 0, kind: MSG_DUP, slips: 0, interval: 0};

            foreach (HUNT_KINDS[i]) begin
              hunt_run(dc, nm, HUNT_FIELDS[f], HUNT_KINDS[i], minmax[0], RATE_WARMUP + measured,
                       result);
              total += RATE_WARMUP + measured;
              $display(
                  "cnp: hunt %-22s %-8s checks %0d latency %3d loop %3d (budget %0d) interval max %0d slips %0d",
                  name, kind_name(HUNT_KINDS[i]), RATE_WARMUP + measured, result.latency,
                  result.latency + LOOP_OUTSIDE, budget, result.interval, result.slips);
              if (result.latency > worst.latency) begin
                worst.latency = result.latency;
                worst.check   = result.check;
                worst.kind    = result.kind;
              end
              worst.slips += result.slips;
            end

            $display(
                "cnp: hunt case %-22s worst latency %3d loop %3d budget %3d (%0d checks of %0d cycles) margin %0d, %s check %0d, slips %0d",
                name, worst.latency, worst.latency + LOOP_OUTSIDE, budget, flight_limit(nm),
                nm + 4, int'(budget) - int'(worst.latency + LOOP_OUTSIDE), kind_name(worst.kind),
                worst.check, worst.slips);
            if (worst.latency + LOOP_OUTSIDE > budget) begin
              over++;
              fail($sformatf(
                   "hunt %s: %s check %0d latency %0d + %0d outside the CNP above the loop budget %0d",
                   name,
                   kind_name(
                       worst.kind
                   ),
                   worst.check,
                   worst.latency,
                   LOOP_OUTSIDE,
                   budget
                   ));
            end
            if (worst.latency + LOOP_OUTSIDE > longest_loop) begin
              longest_loop   = worst.latency + LOOP_OUTSIDE;
              longest_budget = budget;
              longest_case   = name;
            end
            if (int'(worst.latency + LOOP_OUTSIDE) - int'(budget) > margin_worst) begin
              margin_worst = int'(worst.latency + LOOP_OUTSIDE) - int'(budget);
              margin_case =
                  $sformatf("%s, loop %0d against %0d", name, worst.latency + LOOP_OUTSIDE, budget);
            end
          end
        end
      end
    end

    credit_delay = 0;
    $display(
        "cnp: hunt summary: %0d checks, longest loop %0d against %0d (%s), closest to budget %s (margin %0d), %0d cases over budget",
        total, longest_loop, longest_budget, longest_case, margin_case, -margin_worst, over);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors       = 0;
    cycles       = 0;
    credits      = CHECKS;
    released     = 0;
    credit_delay = 0;
    next_base    = 0;
    sent         = 0;
    received     = 0;
    cur_port     = -1;
    ready_pct    = 70;
    sent_beats   = 0;
    out_beats    = 0;
    gap_check    = -1;
    gap_offset   = 0;
    gap_arrive   = 0;
    hold_beats   = 0;
    hold_release = 0;
    foreach (occupancy_worst[r]) occupancy_worst[r] = 0;
    in_valid = 1'b0;
    in_ctl   = '0;
    in_tag   = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      in_msg[l] = '0;
    end
    for (int unsigned k = 0; k < PORTS; k++) begin
      port_seen[k] = 1'b0;
    end
    // A falling edge after time 0, so the asynchronous reset acts at once
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($value$plusargs("hunt_checks=%d", hunt_checks)) begin
      hunt(hunt_checks);
      finish_test();
    end

    // Tightest loop budget only, repeated in both modes
    if ($value$plusargs("nm17_repeats=%d", nm17_repeats)) begin
      for (int unsigned n = 0; n < nm17_repeats; n++) begin
        rate_run("dup", 8, 17, GF64, MSG_DUP, 1'b0);
        rate_run("dup", 8, 17, GF64, MSG_DUP, 1'b1);
      end
      finish_test();
    end

    // Directed: nm = q at GF(16), every dc at nm 4 and 32, the mode
    // changing from check to check
    for (int unsigned dc = 4; dc <= PORTS; dc++) begin
      check_t chk;
      chk = make_check(dc, 16, GF16, tag_t'(32'h100 + dc), MSG_PLAIN, dc[0]);
      reference(chk);
      send(chk);
      chk = make_check(dc, 4, GF64, tag_t'(32'h200 + dc), MSG_PLAIN, !dc[0]);
      reference(chk);
      send(chk);
      chk = make_check(dc, 32, GF256, tag_t'(32'h300 + dc), MSG_PLAIN, dc[0]);
      reference(chk);
      send(chk);
    end

    // Block sizes alternating back to back, so every base is padded
    for (int unsigned n = 0; n < 24; n++) begin
      check_t chk;
      chk = make_check(
          8,
          (n % 3 == 0) ? 4 : ((n % 3 == 1) ? 32 : 12),
          GF256,
          tag_t'(32'h400 + n),
          (n % 2 == 0) ? MSG_DUP : MSG_PLAIN,
          n[1]
      );
      reference(chk);
      send(chk);
    end

    // No V symbol in its U, both modes in turn
    for (int unsigned n = 0; n < APART_CHECKS; n++) begin
      check_t chk;
      chk = apart_check(tag_t'(32'h500 + n), n[0]);
      reference(chk);
      send(chk);
    end

    // Random checks with random gaps and output backpressure, the last part
    // with the output nearly stopped so that every ring fills
    for (int unsigned n = 0; n < RANDOM_CHECKS; n++) begin
      check_t chk;
      ready_pct = (n < RANDOM_CHECKS - 60) ? 70 : 8;
      chk = random_check(tag_t'(n));
      reference(chk);
      send(chk);
      repeat ($urandom_range(3) == 0 ? $urandom_range(30) : 0) @(posedge clk);
    end

    // Directed stall case of each mode, then duplicate-heavy inputs in
    // every field at dc = 8, then every dc below 8, in both modes
    rate_run("stall", 8, 32, GF64, MSG_STALL, 1'b0);
    rate_run("stall", 8, 32, GF64, MSG_STALL_MM, 1'b1);
    for (int minmax = 0; minmax <= 1; minmax++) begin
      automatic int unsigned measured = minmax ? RATE_CHECKS_MM : RATE_CHECKS;
      foreach (RATE_FIELDS[f]) begin
        foreach (RATE_NM[k]) begin
          if (RATE_NM[k] <= field_q(RATE_FIELDS[f])) begin
            rate_run("dup", 8, RATE_NM[k], RATE_FIELDS[f], MSG_DUP, minmax[0],
                     (RATE_NM[k] == 17) ? RATE_CHECKS : measured);
          end
        end
      end
      for (int unsigned dc = 4; dc < PORTS; dc++) begin
        rate_run("dup", dc, 4, GF64, MSG_DUP, minmax[0], measured);
        rate_run("dup", dc, 32, GF256, MSG_DUP, minmax[0], measured);
      end
      rate_run("plain", 8, 16, GF16, MSG_PLAIN, minmax[0], measured);
    end

    // Idle gaps longer than the CNP latency, every offset in both modes, each
    // pair of offsets with the output stalled at random in one of the modes
    for (int minmax = 0; minmax <= 1; minmax++) begin
      for (int i = 0; i < $size(GAP_OFFSETS); i += 2) begin
        gap_run(minmax[0], GAP_OFFSETS[i], GAP_OFFSETS[i+1], ((i / 2) % 2 == minmax) ? 100 : 70);
      end
    end
    drain();

    finish_test();
  end

endmodule
