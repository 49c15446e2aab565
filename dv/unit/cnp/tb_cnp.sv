// ============================================================================
// tb_cnp.sv : CNP against a forward-backward reference
// ============================================================================

module tb_cnp;
  import bxb_pkg::*;

`ifndef TB_LANES
  `define TB_LANES 4
`endif
`ifndef TB_CNP_CHECKS
  `define TB_CNP_CHECKS CNP_CHECKS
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
  localparam int unsigned CYCLES_MAX = 2000000;
  localparam int unsigned RANDOM_CHECKS = 400;
  localparam int unsigned RATE_CHECKS = 40;
  localparam int unsigned RATE_WARMUP = 10;

  typedef logic [15:0] tag_t;
  typedef entry_t msg_t[$];

  typedef struct {
    tag_t        tag;
    int unsigned dc;
    int unsigned nm;
    field_e      field;
    offset_t     offset;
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

  task automatic fail(input string what);
    errors++;
    if (errors < 20) begin
      $error("cnp: %s", what);
    end
  endtask

  // ==========================================================================
  // Reference, written from the fixed-point rules
  // ==========================================================================
  function automatic int unsigned field_q(input field_e field);
    case (field)
      GF16:    return 16;
      GF64:    return 64;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned log_units(input int unsigned m);
    return int'($floor(2.0 * $ln(real'(m)) + 0.5));
  endfunction

  function automatic int unsigned gamma(input msg_t m, input int unsigned q,
                                        input int unsigned offset);
    int unsigned value;
    if (m.size() >= q) begin
      return 31;
    end
    value = 32'(m[m.size()-1].ldr) + ((log_units(q - m.size()) > offset) ? log_units(q - m.size()) - offset : 0);
    return (value > 31) ? 31 : value;
  endfunction

  function automatic msg_t ecn(input msg_t a, input msg_t b, input int unsigned nm);
    longint unsigned keys  [  $];
    msg_t            out;
    bit              seen  [256];
    int unsigned     limit;
    foreach (a[i]) begin
      foreach (b[j]) begin
        keys.push_back(
            (longint'(a[i].ldr) + longint'(b[j].ldr) << 16) | (longint'(i) << 8) | longint'(j));
      end
    end
    keys.sort();
    limit = (keys.size() < nm + 4) ? keys.size() : nm + 4;
    for (int unsigned k = 0; k < limit; k++) begin
      int unsigned i;
      int unsigned j;
      int unsigned sum;
      sym_t        sym;
      i   = 32'((keys[k] >> 8) & 8'hff);
      j   = 32'(keys[k] & 8'hff);
      sum = 32'(keys[k] >> 16);
      sym = a[i].sym ^ b[j].sym;
      if (!seen[sym]) begin
        seen[sym] = 1'b1;
        out.push_back('{sym: sym, ldr: ldr_t'((sum > 31) ? 31 : sum)});
        if (out.size() == nm) begin
          break;
        end
      end
    end
    return out;
  endfunction

  function automatic sym_t decide(input msg_t u, input msg_t v, input int unsigned q,
                                  input int unsigned offset);
    int          u_val      [256];
    int          v_val      [256];
    bit          any        [256];
    int unsigned gu;
    int unsigned gv;
    int unsigned best_total;
    sym_t        best_sym;
    gu = gamma(u, q, offset);
    gv = gamma(v, q, offset);
    for (int y = 0; y < 256; y++) begin
      u_val[y] = gu;
      v_val[y] = gv;
      any[y]   = 1'b0;
    end
    foreach (u[k]) begin
      u_val[u[k].sym] = 32'(u[k].ldr);
      any[u[k].sym]   = 1'b1;
    end
    foreach (v[k]) begin
      v_val[v[k].sym] = 32'(v[k].ldr);
      any[v[k].sym]   = 1'b1;
    end
    best_total = 1000;
    best_sym   = 0;
    for (int y = 0; y < 256; y++) begin
      if (any[y] && (u_val[y] + v_val[y] < best_total)) begin
        best_total = u_val[y] + v_val[y];
        best_sym   = sym_t'(y);
      end
    end
    return best_sym;
  endfunction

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
        fwd[k] = ecn(fwd[k-1], chk.u[l][k-1], chk.nm);
      end
      bwd[dc] = chk.u[l][dc-1];
      for (int unsigned k = dc - 1; k >= 2; k--) begin
        bwd[k] = ecn(bwd[k+1], chk.u[l][k-1], chk.nm);
      end
      chk.v[l][0]    = bwd[2];
      chk.v[l][dc-1] = fwd[dc-1];
      for (int unsigned k = 2; k <= dc - 1; k++) begin
        chk.v[l][k-1] = ecn(fwd[k-1], bwd[k+1], chk.nm);
      end
      for (int unsigned p = 0; p < dc; p++) begin
        chk.dec[l][p] = decide(chk.u[l][p], chk.v[l][p], q, 32'(chk.offset));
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

  function automatic check_t make_check(input int unsigned dc, input int unsigned nm,
                                        input field_e field, input tag_t tag);
    check_t chk;
    chk.tag    = tag;
    chk.dc     = dc;
    chk.nm     = nm;
    chk.field  = field;
    chk.offset = offset_t'($urandom_range(15));
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned p = 0; p < dc; p++) begin
        chk.u[l][p] = make_msg(nm, field_q(field), $urandom_range(6, 1), $urandom_range(40));
        // An occasional forced symbol: 0 at LDR 0, the rest at 31
        if ($urandom_range(40) == 0) begin
          for (int unsigned k = 1; k < nm; k++) begin
            chk.u[l][p][k].ldr = ldr_t'(31);
          end
        end
      end
    end
    return chk;
  endfunction

  function automatic check_t random_check(input tag_t tag);
    int unsigned nm;
    field_e      field;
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
    return make_check($urandom_range(8, 4), nm, field, tag);
  endfunction

  check_t      expected    [$];
  int unsigned issue_cycle [$];
  int unsigned credit_cycle[$];
  int          ready_pct;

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

  always @(negedge clk) begin
    if (beats.size() != 0) begin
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
    while (credits == 0) begin
      @(posedge clk);
    end
    credits--;
    issue_cycle.push_back(cycles);
    expected.push_back(chk);
    for (int unsigned p = 0; p < chk.dc; p++) begin
      for (int unsigned b = 0; b < beat_count; b++) begin
        drive_t beat;
        beat.tag             = chk.tag;
        beat.ctl.port        = PORT_W'(p);
        beat.ctl.last_port   = (p == chk.dc - 1);
        beat.ctl.dc          = DC_W'(chk.dc);
        beat.ctl.mode.field  = chk.field;
        beat.ctl.mode.nm     = NM_W'(chk.nm);
        beat.ctl.mode.offset = chk.offset;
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
      credits++;
      credit_cycle.push_back(cycles);
    end
    out_ready <= ($urandom_range(99) < ready_pct);
  end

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
          end
        end
        cur_beat++;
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
  // Acceptance interval
  // ==========================================================================
  // The scheduler offers a check every nm+4 cycles with the output never
  // stalled; every interval after the warm-up must stay at nm+4.
  // At nm = q over GF(16) most pairs repeat a symbol, steps wait on their
  // upstream and the interval is only reported.
  task automatic rate_run(input int unsigned nm, input field_e field, input bit strict);
    int unsigned first;
    int unsigned worst;
    int unsigned start_cycle;
    int unsigned latency_worst;
    ready_pct = 100;
    while (expected.size() != 0 || credits != CHECKS) begin
      @(posedge clk);
    end
    first = issue_cycle.size();
    for (int unsigned n = 0; n < RATE_CHECKS; n++) begin
      check_t chk;
      chk = make_check(8, nm, field, tag_t'(32'h8000 + n));
      reference(chk);
      start_cycle = cycles;
      send(chk);
      while (cycles < start_cycle + nm + 4) begin
        @(posedge clk);
      end
    end
    while (expected.size() != 0 || credits != CHECKS) begin
      @(posedge clk);
    end
    worst = 0;
    for (int unsigned n = first + RATE_WARMUP; n < first + RATE_CHECKS; n++) begin
      automatic int unsigned gap = issue_cycle[n] - issue_cycle[n-1];
      if (gap > worst) worst = gap;
    end
    latency_worst = 0;
    for (int unsigned n = first; n < first + RATE_CHECKS; n++) begin
      automatic int unsigned latency = credit_cycle[n] - issue_cycle[n];
      if (latency > latency_worst) latency_worst = latency;
    end
    $display(
        "cnp: dc 8 nm %0d q %0d acceptance interval %0d cycles (limit %0d), latency %0d, %0d credits",
        nm, field_q(field), worst, nm + 4, latency_worst, CHECKS);
    if (strict && worst > nm + 4) begin
      fail($sformatf("dc 8 nm %0d: acceptance interval %0d above nm+4 = %0d", nm, worst, nm + 4));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors    = 0;
    cycles    = 0;
    credits   = CHECKS;
    sent      = 0;
    received  = 0;
    cur_port  = -1;
    ready_pct = 70;
    in_valid  = 1'b0;
    in_ctl    = '0;
    in_tag    = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      in_msg[l] = '0;
    end
    for (int unsigned k = 0; k < PORTS; k++) begin
      port_seen[k] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed: nm = q at GF(16), every dc at nm 4 and 32
    for (int unsigned dc = 4; dc <= PORTS; dc++) begin
      check_t chk;
      chk = make_check(dc, 16, GF16, tag_t'(32'h100 + dc));
      reference(chk);
      send(chk);
      chk = make_check(dc, 4, GF64, tag_t'(32'h200 + dc));
      reference(chk);
      send(chk);
      chk = make_check(dc, 32, GF256, tag_t'(32'h300 + dc));
      reference(chk);
      send(chk);
    end

    // Random checks with random gaps and output backpressure
    for (int unsigned n = 0; n < RANDOM_CHECKS; n++) begin
      check_t chk;
      chk = random_check(tag_t'(n));
      reference(chk);
      send(chk);
      repeat ($urandom_range(3) == 0 ? $urandom_range(30) : 0) @(posedge clk);
    end

    rate_run(4, GF256, 1'b1);
    rate_run(20, GF256, 1'b1);
    rate_run(32, GF256, 1'b1);
    rate_run(16, GF16, 1'b0);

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
      $display("FAIL cnp: %0d mismatches", errors);
      $fatal(1, "cnp failed");
    end
    $finish;
  end

endmodule
