// ============================================================================
// tb_intrinsic.sv : intrinsic list testbench against full enumeration
// ============================================================================

module tb_intrinsic;
  import bxb_pkg::*;
  import tb_intrinsic_ref_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned CYCLES_MAX = 200000;

  // Fill, drain and pipeline cycles allowed beyond the ideal frame time
  localparam int unsigned SLACK = 6;

  typedef struct {
    ref_entry_t  list[$];
    chan_t       chan;
    int unsigned next_beat;
    bit          passed;
  } expect_t;

  typedef struct {
    string       name;
    field_e      field;
    int unsigned nm;
    int unsigned symbols;
    int unsigned valid_pct;
    int unsigned forced_pct;
    int unsigned mag_kind;
    bit          shuffle;
    int unsigned close_pct;
    int unsigned withdraw_pct;
  } phase_t;

  logic                       clk;
  logic                       rst_n;
  mode_t                      mode;
  logic                       sym_valid;
  logic                       sym_ready;
  logic        [SYMIDX_W-1:0] sym_index;
  chan_t                      sym_chan;
  logic                       sym_open;
  logic                       gate_valid;
  logic                       gate_ready;
  logic        [SYMIDX_W-1:0] gate_index;
  logic                       load_valid  [LANES];
  load_beat_t                 load_beat   [LANES];
  logic                       idle;

  int unsigned                errors;
  int unsigned                edges;
  int unsigned                beats_seen;
  int unsigned                lists_done;
  int unsigned                outstanding;
  expect_t                    expected    [int unsigned];
  expect_t                    offer;
  int unsigned                accepted    [    $];
  int unsigned                passes;
  int unsigned                held_closed;
  int unsigned                withdrawn;
  int unsigned                close_pct;
  bit                         shown;

  bxb_intrinsic #(
      .CFG(CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .mode      (mode),
      .sym_valid (sym_valid),
      .sym_ready (sym_ready),
      .sym_index (sym_index),
      .sym_chan  (sym_chan),
      .sym_open  (sym_open),
      .gate_valid(gate_valid),
      .gate_ready(gate_ready),
      .gate_index(gate_index),
      .load_valid(load_valid),
      .load_beat (load_beat),
      .idle      (idle)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    wait (edges > CYCLES_MAX);
    $display("FAIL intrinsic: watchdog after %0d cycles", edges);
    $fatal(1, "watchdog");
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR intrinsic: %s", what);
    end
  endtask

  // ==========================================================================
  // Symbol gate of the load stage
  // ==========================================================================
  // The gate closes at random, but never under an offer it has shown, as
  // the symbol gate of the load stage keeps it open
  always @(negedge clk) begin
    shown = (gate_valid === 1'b1) && sym_open && (gate_ready === 1'b0);
  end

  always @(posedge clk) begin
    #1;
    sym_open = shown || ($urandom_range(99) >= close_pct);
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    edges++;
    if (rst_n) begin
      if (idle !== (outstanding == 0)) begin
        fail($sformatf("idle %b with %0d lists outstanding", idle, outstanding));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (load_valid[lane] === 1'b1) begin
          check_beat(lane);
        end else if (load_valid[lane] !== 1'b0) begin
          fail($sformatf("lane %0d: load_valid unknown", lane));
        end
      end
      if (gate_valid !== 1'b0 && gate_valid !== 1'b1 || gate_ready !== 1'b0 && gate_ready !== 1'b1) begin
        fail("gate_valid or gate_ready unknown");
      end
      // Symbols leave the gate in the order the unit took them
      if (gate_valid && sym_open && gate_ready) begin
        if (accepted.size() == 0) begin
          fail($sformatf("gate passed symbol %0d, which was never taken", gate_index));
        end else begin
          int unsigned symbol;
          symbol = accepted.pop_front();
          passes++;
          if (gate_index !== SYMIDX_W'(symbol)) begin
            fail($sformatf("gate passed symbol %0d, expected %0d", gate_index, symbol));
          end
          if (expected.exists(symbol)) expected[symbol].passed = 1'b1;
        end
      end
      if (gate_valid && !sym_open) begin
        held_closed++;
      end
      if (sym_valid && sym_ready) begin
        outstanding++;
        accepted.push_back(int'(sym_index));
        expected[int'(sym_index)] = offer;
      end
    end
  end

  task automatic check_beat(input int lane);
    int unsigned symbol;
    int unsigned beat;
    int unsigned beats;
    int unsigned index;
    expect_t     item;

    symbol = (int'(load_beat[lane].node) << LANE_SHIFT) + lane;
    beats_seen++;
    if (!expected.exists(symbol)) begin
      fail($sformatf("lane %0d: beat for symbol %0d, which is not in flight", lane, symbol));
      return;
    end
    item = expected[symbol];
    beat = item.next_beat;
    if (!item.passed) begin
      fail($sformatf("lane %0d: beat for symbol %0d, which never passed the gate", lane, symbol));
    end
    beats = (item.list.size() + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
    if (load_beat[lane].beat !== 1'(beat) || load_beat[lane].last !== (beat == beats - 1)) begin
      fail($sformatf(
           "symbol %0d: beat %b last %b, expected beat %0d of %0d",
           symbol,
           load_beat[lane].beat,
           load_beat[lane].last,
           beat,
           beats
           ));
    end
    if (load_beat[lane].chan !== item.chan) begin
      fail($sformatf(
           "symbol %0d: channel record %h, expected %h", symbol, load_beat[lane].chan, item.chan));
    end
    for (int unsigned k = 0; k < BEAT_ENTRIES; k++) begin
      index = beat * BEAT_ENTRIES + k;
      if (index < item.list.size()) begin
        if (load_beat[lane].entries[k].sym !== 8'(item.list[index].sym) ||
            load_beat[lane].entries[k].ldr !== 5'(item.list[index].ldr)) begin
          fail($sformatf(
               "symbol %0d entry %0d: (%0d, %0d), expected (%0d, %0d)",
               symbol,
               index,
               load_beat[lane].entries[k].sym,
               load_beat[lane].entries[k].ldr,
               item.list[index].sym,
               item.list[index].ldr
               ));
        end
      end else if (load_beat[lane].entries[k] !== '0) begin
        fail($sformatf("symbol %0d entry %0d past the list is not zero", symbol, index));
      end
    end
    if (beat == beats - 1) begin
      expected.delete(symbol);
      outstanding--;
      lists_done++;
    end else begin
      expected[symbol].next_beat = beat + 1;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic chan_t random_chan(input int unsigned m, input phase_t phase);
    chan_t chan;
    if ($urandom_range(99) < phase.forced_pct) begin
      return forced_chan();
    end
    chan.forced = 1'b0;
    chan.hard   = 8'($urandom_range((1 << m) - 1));
    for (int unsigned b = 0; b < BITS_MAX; b++) begin
      case (phase.mag_kind)
        0: chan.mag[b] = 5'($urandom_range(31));
        1: chan.mag[b] = 5'($urandom_range(2) * 5);
        2: chan.mag[b] = ($urandom_range(2) == 0) ? 5'($urandom_range(31)) : 5'd0;
        default: chan.mag[b] = 5'($urandom_range(28, 31));
      endcase
    end
    // Magnitudes above the field width are junk the unit must ignore
    for (int unsigned b = m; b < BITS_MAX; b++) begin
      chan.mag[b] = 5'($urandom);
    end
    return chan;
  endfunction

  task automatic run_phase(input phase_t phase);
    int unsigned m;
    int unsigned order    [$];
    int unsigned swap_at;
    int unsigned swap;
    int unsigned start;
    int unsigned elapsed;
    int unsigned ideal;
    bit          withdraw;
    chan_t       chan;
    ref_entry_t  list     [$];

    @(posedge clk);
    #1;
    mode.field  = phase.field;
    mode.nm     = NM_W'(phase.nm);
    mode.offset = offset_t'($urandom);
    mode.minmax = 1'($urandom);
    m           = field_m(phase.field);
    close_pct   = phase.close_pct;

    order.delete();
    for (int unsigned n = 0; n < phase.symbols; n++) begin
      order.push_back(n);
    end
    if (phase.shuffle) begin
      for (int unsigned n = phase.symbols - 1; n > 0; n--) begin
        swap_at        = $urandom_range(n);
        swap           = order[n];
        order[n]       = order[swap_at];
        order[swap_at] = swap;
      end
    end

    start = edges;
    foreach (order[position]) begin
      chan = random_chan(m, phase);
      intrinsic_list(m, phase.nm, chan.hard, chan.mag, list);
      while ($urandom_range(
          99
      ) >= phase.valid_pct) begin
        sym_valid = 1'b0;
        sym_index = SYMIDX_W'($urandom);
        @(posedge clk);
        #1;
      end
      sym_valid = 1'b1;
      sym_index = SYMIDX_W'(order[position]);
      sym_chan  = chan;
      offer     = '{list: list, chan: chan, next_beat: 0, passed: 1'b0};
      // The rate matcher drops the offer of an aborted job, and that symbol
      // is not sent again
      withdraw  = ($urandom_range(99) < phase.withdraw_pct);
      do begin
        @(posedge clk);
        if (!sym_ready && withdraw) begin
          withdrawn++;
          break;
        end
      end while (!sym_ready);
      #1;
    end
    sym_valid = 1'b0;
    sym_index = SYMIDX_W'($urandom);
    sym_chan  = chan_t'($urandom);

    wait (outstanding == 0);
    close_pct = 0;
    elapsed = edges - start;
    // Search bound (nm cycles a list per lane) or input bound (a symbol a cycle)
    ideal = ((phase.symbols + LANES - 1) / LANES) * phase.nm + LANES;
    if (ideal < phase.symbols + phase.nm) begin
      ideal = phase.symbols + phase.nm;
    end
    $display("intrinsic: %s, %0d symbols in %0d cycles (ideal %0d)", phase.name, phase.symbols,
             elapsed, ideal);
    // Only an in-order stream at full rate can keep every lane busy
    if (phase.valid_pct == 100 && !phase.shuffle && phase.close_pct == 0 &&
        elapsed > ideal + SLACK) begin
      fail($sformatf(
           "%s: %0d cycles for %0d symbols, more than %0d",
           phase.name,
           elapsed,
           phase.symbols,
           ideal + SLACK
           ));
    end
    repeat (3) @(posedge clk);
  endtask

  function automatic phase_t make_phase(input string name, input field_e field,
                                        input int unsigned nm, input int unsigned symbols);
    phase_t phase;
    phase.name         = name;
    phase.field        = field;
    phase.nm           = nm;
    phase.symbols      = symbols;
    phase.valid_pct    = 100;
    phase.forced_pct   = 0;
    phase.mag_kind     = 0;
    phase.shuffle      = 1'b0;
    phase.close_pct    = 0;
    phase.withdraw_pct = 0;
    return phase;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================
  initial begin
    phase_t phase;
    field_e field;
    errors      = 0;
    edges       = 0;
    beats_seen  = 0;
    lists_done  = 0;
    outstanding = 0;
    passes      = 0;
    held_closed = 0;
    withdrawn   = 0;
    close_pct   = 0;
    shown       = 1'b0;
    sym_open    = 1'b1;
    rst_n       = 1'b1;
    sym_valid   = 1'b0;
    sym_index   = '0;
    sym_chan    = '0;
    mode        = '{field: GF64, nm: NM_W'(16), offset: '0, minmax: 1'b0};
    // A falling edge after time 0, so the asynchronous reset acts at once
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Full rate in every field, then the corner cases
    run_phase(make_phase("gf64 nm16", GF64, 16, 384));
    run_phase(make_phase("gf256 nm32", GF256, 32, 256));
    run_phase(make_phase("gf16 nm4", GF16, 4, 128));
    run_phase(make_phase("gf16 nm16", GF16, 16, 128));

    phase = make_phase("ties", GF256, 32, 192);
    phase.mag_kind = 1;
    run_phase(phase);

    phase = make_phase("zero magnitudes", GF64, 24, 128);
    phase.mag_kind = 2;
    run_phase(phase);

    phase = make_phase("large magnitudes", GF256, 20, 96);
    phase.mag_kind = 3;
    run_phase(phase);

    phase = make_phase("forced mix", GF64, 20, 128);
    phase.forced_pct = 50;
    run_phase(phase);

    phase = make_phase("all forced", GF256, 32, 64);
    phase.forced_pct = 100;
    run_phase(phase);

    phase = make_phase("stalls, any order", GF256, 7, 160);
    phase.valid_pct = 40;
    phase.shuffle = 1'b1;
    phase.mag_kind = 1;
    run_phase(phase);

    phase = make_phase("gate closures", GF64, 12, 256);
    phase.close_pct = 50;
    run_phase(phase);

    phase              = make_phase("withdrawn offers", GF256, 9, 192);
    phase.close_pct    = 30;
    phase.withdraw_pct = 30;
    phase.valid_pct    = 60;
    phase.shuffle      = 1'b1;
    run_phase(phase);

    phase = make_phase("full frame", GF64, 32, CFG.n_max);
    phase.shuffle = 1'b1;
    run_phase(phase);

    // Every nm from 4 to 32 in a field that allows it
    for (int unsigned nm = 4; nm <= 32; nm++) begin
      field = (nm > 16) ? (($urandom_range(1) == 0) ? GF64 : GF256) : field_e'($urandom_range(2));
      phase = make_phase($sformatf("nm %0d", nm), field, nm, 48);
      phase.mag_kind = $urandom_range(3);
      phase.valid_pct = ($urandom_range(1) == 0) ? 100 : 70;
      phase.close_pct = ($urandom_range(1) == 0) ? 0 : 25;
      run_phase(phase);
    end

    if (expected.size() != 0) begin
      fail($sformatf("%0d lists never completed", expected.size()));
    end
    if (lists_done < 2000) begin
      fail($sformatf("only %0d lists checked", lists_done));
    end
    if (accepted.size() != 0 || passes != lists_done || held_closed == 0 || withdrawn == 0) begin
      fail($sformatf(
           "gate: %0d symbols left, %0d passed for %0d lists, %0d cycles held closed, %0d withdrawn",
           accepted.size(),
           passes,
           lists_done,
           held_closed,
           withdrawn
           ));
    end
    if (errors == 0) begin
      $display("PASS intrinsic (%0d lists, %0d beats)", lists_done, beats_seen);
      $finish;
    end else begin
      $display("FAIL intrinsic: %0d errors (%0d lists, %0d beats)", errors, lists_done, beats_seen);
      $fatal(1, "intrinsic failed");
    end
  end

endmodule
