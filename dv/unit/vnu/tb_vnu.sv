// ============================================================================
// tb_vnu.sv : VNU testbench against a reference of the update rules
// ============================================================================

module tb_vnu;
  import bxb_pkg::*;
  import tb_intrinsic_ref_pkg::*;

`ifndef TB_VNU_LANES
  `define TB_VNU_LANES 2
`endif

  // Every lane is the same module, so a few lanes keep the simulation small
  function automatic cfg_t tb_cfg();
    cfg_t cfg;
    cfg       = CFG_DEFAULT;
    cfg.lanes = `TB_VNU_LANES;
    return cfg;
  endfunction

  localparam cfg_t CFG = tb_cfg();
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LATENCY = VNU_LATENCY;
  localparam int unsigned CYCLES_MAX = 400000;

  typedef logic [15:0] tag_t;

  // One check-to-variable message as the testbench sees it
  typedef struct {
    bit          absent;
    int unsigned count;
    ref_entry_t  entries[$];
  } ref_msg_t;

  typedef struct {
    vnu_req_t    beats[2];
    ref_entry_t  expected[$];
    int unsigned nm;
    bit          soft_pass;
    int unsigned count;
    int unsigned gamma;
  } lane_job_t;

  typedef struct {
    int unsigned due;
    tag_t        tag;
    int unsigned beat;
    int unsigned slot;
  } due_t;

  // Knobs of one phase
  typedef struct {
    string       name;
    field_e      field;
    int unsigned nm;
    int unsigned offset;
    bit          minmax;
    bit          back_to_back;
    int unsigned messages;
    int unsigned gap_pct;
    int unsigned absent_pct;
    int unsigned forced_pct;
    int unsigned short_pct;
    int unsigned dv3_pct;
    int unsigned step_max;
    int unsigned mag_kind;
    int unsigned near_pct;
    int unsigned soft_pct;
  } phase_t;

  logic        clk;
  logic        rst_n;
  mode_t       mode;
  logic        in_valid;
  tag_t        in_tag;
  vnu_req_t    in_req         [LANES];
  logic        out_valid;
  tag_t        out_tag;
  msg_beat_t   out_msg        [LANES];
  ldr_t        out_gamma      [LANES];

  int unsigned errors;
  int unsigned edges;
  int unsigned checked;
  int unsigned beats_in;
  int unsigned mm_gammas;
  int unsigned mm_saturated;
  int unsigned mm_full;
  lane_job_t   jobs           [int unsigned][LANES];
  due_t        pending        [    $];
  int unsigned slot_next;
  int unsigned soft_checked;
  int unsigned soft_short;
  int unsigned soft_full;
  int unsigned soft_gammas;
  int unsigned soft_gamma_mm;
  int unsigned soft_two_beats;
  // Gamma of each lane, due at the edge after a soft output beat
  bit          gamma_due;
  int unsigned gamma_slot;
  int unsigned gamma_beat;
  int unsigned gamma_expected [LANES];

  bxb_vnu #(
      .CFG    (CFG),
      .tag_t  (tag_t),
      .LATENCY(LATENCY)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .mode     (mode),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_msg  (out_msg),
      .out_gamma(out_gamma)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR vnu: %s", what);
    end
  endtask

  // ==========================================================================
  // Reference update
  // ==========================================================================
  function automatic int unsigned lq(input int unsigned k);
    return $rtoi($floor(2.0 * $ln(real'(k)) + 0.5));
  endfunction

  // gamma in EMS mode, gamma_mm in min-max mode
  function automatic int unsigned gamma_of(input ref_msg_t msg, input int unsigned q,
                                           input int unsigned offset, input bit minmax);
    int unsigned value;
    if (msg.absent) begin
      return 0;
    end
    if (msg.count == q) begin
      mm_full += minmax;
      return 31;
    end
    value = msg.entries[msg.count-1].ldr;
    if (minmax) begin
      value += offset;
      mm_gammas++;
      mm_saturated += (value > 31);
    end else if (lq(q - msg.count) > offset) begin
      value += lq(q - msg.count) - offset;
    end
    return (value > 31) ? 31 : value;
  endfunction

  function automatic bit lookup(input ref_msg_t msg, input int unsigned sym,
                                output int unsigned ldr);
    if (msg.absent) begin
      return 1'b0;
    end
    for (int unsigned k = 0; k < msg.count; k++) begin
      if (msg.entries[k].sym == sym) begin
        ldr = msg.entries[k].ldr;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Keeps the smallest (value, symbol) pairs, ascending
  function automatic void keep_smallest(input int unsigned syms[$], input int unsigned values[$],
                                        input int unsigned keep, output int unsigned out_syms[$],
                                        output int unsigned out_values[$]);
    int unsigned position;
    out_syms.delete();
    out_values.delete();
    for (int unsigned k = 0; k < syms.size(); k++) begin
      position = out_syms.size();
      while (position > 0 && (out_values[position-1] > values[k] ||
             (out_values[position-1] == values[k] && out_syms[position-1] > syms[k]))) begin
        position--;
      end
      out_syms.insert(position, syms[k]);
      out_values.insert(position, values[k]);
    end
    while (out_syms.size() > keep) begin
      void'(out_syms.pop_back());
      void'(out_values.pop_back());
    end
  endfunction

  function automatic void reference_update(
      input int unsigned m, input int unsigned nm, input int unsigned offset, input bit minmax,
      input int unsigned dv, input ref_msg_t v1, input ref_msg_t v2, input ref_entry_t intr[$],
      input chan_t chan, output ref_entry_t result[$]);
    int unsigned q;
    int unsigned g1;
    int unsigned g2;
    int unsigned gm;
    int unsigned ldr;
    int unsigned ldr2;
    int unsigned syms    [$];
    int unsigned values  [$];
    int unsigned m_syms  [$];
    int unsigned m_values[$];
    int unsigned u_syms  [$];
    int unsigned u_values[$];
    bit          seen;

    result.delete();
    if (chan.forced) begin
      for (int unsigned k = 0; k < nm; k++) begin
        result.push_back(intr[k]);
      end
      return;
    end

    q  = 1 << m;
    g1 = gamma_of(v1, q, offset, minmax);
    if (dv == 2) begin
      m_syms.delete();
      m_values.delete();
      if (!v1.absent) begin
        for (int unsigned k = 0; k < v1.count; k++) begin
          m_syms.push_back(v1.entries[k].sym);
          m_values.push_back(v1.entries[k].ldr);
        end
      end
      gm = g1;
    end else begin
      g2 = gamma_of(v2, q, offset, minmax);
      syms.delete();
      values.delete();
      if (!v1.absent) begin
        for (int unsigned k = 0; k < v1.count; k++) begin
          syms.push_back(v1.entries[k].sym);
          values.push_back(v1.entries[k].ldr + (lookup(v2, v1.entries[k].sym, ldr2) ? ldr2 : g2));
        end
      end
      if (!v2.absent) begin
        for (int unsigned k = 0; k < v2.count; k++) begin
          if (!lookup(v1, v2.entries[k].sym, ldr)) begin
            syms.push_back(v2.entries[k].sym);
            values.push_back(g1 + v2.entries[k].ldr);
          end
        end
      end
      keep_smallest(syms, values, nm, m_syms, m_values);
      gm = g1 + g2;
    end

    syms.delete();
    values.delete();
    for (int unsigned k = 0; k < m_syms.size(); k++) begin
      syms.push_back(m_syms[k]);
      values.push_back(m_values[k] + channel_metric(m, m_syms[k], chan.hard, chan.mag));
    end
    for (int unsigned k = 0; k < nm; k++) begin
      seen = 1'b0;
      foreach (m_syms[j]) begin
        if (m_syms[j] == intr[k].sym) begin
          seen = 1'b1;
        end
      end
      if (!seen) begin
        syms.push_back(intr[k].sym);
        values.push_back(gm + channel_metric(m, intr[k].sym, chan.hard, chan.mag));
      end
    end
    keep_smallest(syms, values, nm, u_syms, u_values);
    for (int unsigned k = 0; k < nm; k++) begin
      ldr = u_values[k] - u_values[0];
      result.push_back('{sym: u_syms[k], ldr: (ldr > 31) ? 31 : ldr});
    end
  endfunction

  // Extrinsic list of the soft output: V1 merged with V2 without the channel
  // and intrinsic list, min(nm, |V1 u V2|) entries renormalized and
  // saturated, and the gamma of that list by the mode's rule
  function automatic void reference_soft(
      input int unsigned m, input int unsigned nm, input int unsigned offset, input bit minmax,
      input ref_msg_t v1, input ref_msg_t v2, output ref_entry_t result[$],
      output int unsigned count, output int unsigned gamma);
    int unsigned q;
    int unsigned g1;
    int unsigned g2;
    int unsigned ldr;
    int unsigned diff;
    int unsigned syms    [$];
    int unsigned values  [$];
    int unsigned k_syms  [$];
    int unsigned k_values[$];
    ref_msg_t    list;

    q  = 1 << m;
    g1 = gamma_of(v1, q, offset, minmax);
    g2 = gamma_of(v2, q, offset, minmax);
    for (int unsigned sym = 0; sym < q; sym++) begin
      bit          in1;
      bit          in2;
      int unsigned ldr1;
      int unsigned ldr2;
      in1 = lookup(v1, sym, ldr1);
      in2 = lookup(v2, sym, ldr2);
      if (in1 || in2) begin
        syms.push_back(sym);
        values.push_back((in1 ? ldr1 : g1) + (in2 ? ldr2 : g2));
      end
    end
    keep_smallest(syms, values, nm, k_syms, k_values);
    result.delete();
    foreach (k_syms[k]) begin
      diff = k_values[k] - k_values[0];
      result.push_back('{sym: k_syms[k], ldr: (diff > 31) ? 31 : diff});
    end
    count = result.size();
    list.absent = 1'b0;
    list.count = count;
    list.entries = result;
    gamma = gamma_of(list, q, offset, minmax);
    soft_gamma_mm += minmax;
  endfunction

  // ==========================================================================
  // Stimulus generation
  // ==========================================================================
  function automatic chan_t random_chan(input int unsigned m, input phase_t phase);
    chan_t chan;
    chan.forced = 1'b0;
    chan.hard   = 8'($urandom_range((1 << m) - 1));
    for (int unsigned b = 0; b < BITS_MAX; b++) begin
      case (phase.mag_kind)
        0: chan.mag[b] = 5'($urandom_range(31));
        1: chan.mag[b] = 5'($urandom_range(3) * 4);
        2: chan.mag[b] = ($urandom_range(3) == 0) ? 5'($urandom_range(31)) : 5'd0;
        default: chan.mag[b] = 5'($urandom_range(20, 31));
      endcase
    end
    if ($urandom_range(99) < phase.forced_pct) begin
      chan = forced_chan();
    end
    return chan;
  endfunction

  // Symbols near the hard decision overlap the intrinsic list
  function automatic int unsigned random_symbol(input int unsigned m, input sym_t hard,
                                                input phase_t phase);
    int unsigned sym;
    if ($urandom_range(99) < phase.near_pct) begin
      sym = int'(hard);
      for (int unsigned flips = $urandom_range(2); flips > 0; flips--) begin
        sym ^= 1 << $urandom_range(m - 1);
      end
      return sym;
    end
    return $urandom_range((1 << m) - 1);
  endfunction

  function automatic ref_msg_t random_msg(input int unsigned m, input int unsigned nm,
                                          input sym_t hard, input phase_t phase);
    ref_msg_t    msg;
    int unsigned sym;
    int unsigned ldr;
    int unsigned swap_at;
    ref_entry_t  swap;
    bit          taken   [256];

    msg.absent = ($urandom_range(99) < phase.absent_pct);
    msg.count  = ($urandom_range(99) < phase.short_pct) ? $urandom_range(1, nm) : nm;
    foreach (taken[s]) begin
      taken[s] = 1'b0;
    end
    ldr = 0;
    msg.entries.delete();
    for (int unsigned k = 0; k < msg.count; k++) begin
      do begin
        sym = random_symbol(m, hard, phase);
      end while (taken[sym]);
      taken[sym] = 1'b1;
      if (k > 0) begin
        ldr += $urandom_range(phase.step_max);
        ldr = (ldr > 31) ? 31 : ldr;
      end
      msg.entries.push_back('{sym: sym, ldr: ldr});
    end
    // Equal LDRs come in no particular symbol order
    for (int unsigned k = 1; k < msg.count; k++) begin
      swap_at = $urandom_range(k);
      if (msg.entries[swap_at].ldr == msg.entries[k].ldr) begin
        swap                 = msg.entries[k];
        msg.entries[k]       = msg.entries[swap_at];
        msg.entries[swap_at] = swap;
      end
    end
    return msg;
  endfunction

  // Entries past the count carry junk, which the unit must ignore
  function automatic beat_t pack_beat(input ref_entry_t list[$], input int unsigned count,
                                      input int unsigned beat);
    beat_t packed_beat;
    for (int unsigned k = 0; k < BEAT_ENTRIES; k++) begin
      if (beat * BEAT_ENTRIES + k < count) begin
        packed_beat[k].sym = 8'(list[beat*BEAT_ENTRIES+k].sym);
        packed_beat[k].ldr = 5'(list[beat*BEAT_ENTRIES+k].ldr);
      end else begin
        packed_beat[k] = entry_t'($urandom);
      end
    end
    return packed_beat;
  endfunction

  function automatic lane_job_t make_job(input phase_t phase, input bit soft_pass);
    lane_job_t   job;
    int unsigned m;
    int unsigned dv;
    chan_t       chan;
    ref_msg_t    v1;
    ref_msg_t    v2;
    ref_entry_t  intr [$];

    m    = field_m(phase.field);
    chan = random_chan(m, phase);
    // Junk above the field width must not reach the metric
    for (int unsigned b = m; b < BITS_MAX; b++) begin
      chan.mag[b] = 5'($urandom);
    end
    dv = ($urandom_range(99) < phase.dv3_pct) ? 3 : 2;
    intrinsic_list(m, phase.nm, chan.hard, chan.mag, intr);
    v1            = random_msg(m, phase.nm, chan.hard, phase);
    v2            = random_msg(m, phase.nm, chan.hard, phase);
    job.nm        = phase.nm;
    job.soft_pass = soft_pass;
    if (job.soft_pass) begin
      // Both messages present and a zero record, with the intrinsic beat
      // left as whatever word the read returned, junk here
      dv        = 3;
      chan      = '0;
      v1.absent = 1'b0;
      v2.absent = 1'b0;
      if ($urandom_range(1) == 0) begin
        intr.delete();
      end
      reference_soft(m, phase.nm, phase.offset, phase.minmax, v1, v2, job.expected, job.count,
                     job.gamma);
    end else begin
      reference_update(m, phase.nm, phase.offset, phase.minmax, dv, v1, v2, intr, chan,
                       job.expected);
      job.count = phase.nm;
      job.gamma = 0;
    end

    for (int unsigned beat = 0; beat < 2; beat++) begin
      job.beats[beat].first     = (beat == 0);
      job.beats[beat].last      = (beat == 1) || (phase.nm <= BEAT_ENTRIES);
      job.beats[beat].dv        = 2'(dv);
      job.beats[beat].absent1   = v1.absent;
      job.beats[beat].absent2   = v2.absent;
      job.beats[beat].count1    = v1.absent ? count_t'($urandom) : count_t'(v1.count);
      job.beats[beat].count2    = v2.absent ? count_t'($urandom) : count_t'(v2.count);
      job.beats[beat].v1        = pack_beat(v1.entries, v1.absent ? 0 : v1.count, beat);
      job.beats[beat].v2        = pack_beat(v2.entries, v2.absent ? 0 : v2.count, beat);
      job.beats[beat].intr      = pack_beat(intr, intr.size(), beat);
      job.beats[beat].chan      = chan;
      job.beats[beat].soft_pass = job.soft_pass;
    end
    return job;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  task automatic idle_inputs();
    logic [$bits(vnu_req_t)-1:0] junk;
    in_valid = 1'b0;
    in_tag   = tag_t'($urandom);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < $bits(vnu_req_t); b++) begin
        junk[b] = 1'($urandom);
      end
      in_req[lane] = junk;
    end
  endtask

  task automatic run_phase(input phase_t phase);
    int unsigned beats;
    int unsigned slot;
    bit          soft_pass;

    // The mode may change only with the pipeline empty. A back-to-back phase
    // changes it right after the last output beat and sends its first beat
    // in the next cycle, the earliest that the lanes allow.
    if (phase.back_to_back) begin
      while (pending.size() != 0) begin
        @(posedge clk);
        #1;
      end
    end else begin
      repeat (LATENCY + 4) @(posedge clk);
      #1;
    end
    mode.field  = phase.field;
    mode.nm     = NM_W'(phase.nm);
    mode.offset = offset_t'(phase.offset);
    mode.minmax = phase.minmax;
    beats       = (phase.nm > BEAT_ENTRIES) ? 2 : 1;

    for (int unsigned message = 0; message < phase.messages; message++) begin
      slot = slot_next++;
      // The soft flag is common to every lane of a message
      soft_pass = ($urandom_range(99) < phase.soft_pct);
      for (int lane = 0; lane < LANES; lane++) begin
        jobs[slot][lane] = make_job(phase, soft_pass);
      end
      while ($urandom_range(
          99
      ) < phase.gap_pct) begin
        @(posedge clk);
        #1;
        idle_inputs();
      end
      for (int unsigned beat = 0; beat < beats; beat++) begin
        @(posedge clk);
        #1;
        in_valid = 1'b1;
        in_tag   = tag_t'(slot * 2 + beat);
        for (int lane = 0; lane < LANES; lane++) begin
          in_req[lane] = jobs[slot][lane].beats[beat];
        end
        pending.push_back('{due: edges + 1 + LATENCY, tag: in_tag, beat: beat, slot: slot});
        beats_in++;
      end
    end
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // The same knobs in EMS, min-max and EMS again, each phase starting as
  // soon as the one before has drained
  task automatic run_mode_pair(input phase_t phase);
    phase.minmax = 1'b0;
    run_phase(phase);
    phase.minmax       = 1'b1;
    phase.back_to_back = 1'b1;
    run_phase(phase);
    phase.minmax = 1'b0;
    run_phase(phase);
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    edges++;
    if (rst_n && gamma_due) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (out_gamma[lane] !== 5'(gamma_expected[lane])) begin
          fail($sformatf(
               "lane %0d slot %0d beat %0d: gamma %0d, expected %0d",
               lane,
               gamma_slot,
               gamma_beat,
               out_gamma[lane],
               gamma_expected[lane]
               ));
        end
        soft_gammas++;
      end
    end
    gamma_due = 1'b0;
    if (rst_n) begin
      if (pending.size() != 0 && pending[0].due < edges) begin
        fail($sformatf("output beat of tag %0h missing at edge %0d", pending[0].tag, pending[0].due
             ));
        void'(pending.pop_front());
      end
      if (out_valid) begin
        if (pending.size() == 0 || pending[0].due != edges) begin
          fail($sformatf("unexpected output beat at edge %0d", edges));
        end else begin
          check_beat(pending.pop_front());
        end
      end
    end
  end

  task automatic check_beat(input due_t item);
    lane_job_t   job;
    int unsigned index;
    bit          last;
    if (out_tag !== item.tag) begin
      fail($sformatf("tag %0h, expected %0h", out_tag, item.tag));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      job  = jobs[item.slot][lane];
      last = (item.beat == 1) || (job.nm <= BEAT_ENTRIES);
      if (job.soft_pass) begin
        gamma_due            = 1'b1;
        gamma_slot           = item.slot;
        gamma_beat           = item.beat;
        gamma_expected[lane] = job.gamma;
        if (item.beat == 0) begin
          soft_short += (job.count < job.nm);
          soft_full += (job.count == (1 << field_m(mode.field)));
          soft_two_beats += (job.nm > BEAT_ENTRIES);
        end
      end
      if (out_msg[lane].first !== (item.beat == 0) || out_msg[lane].last !== last ||
          out_msg[lane].count !== count_t'(job.count)) begin
        fail($sformatf(
             "lane %0d slot %0d beat %0d: flags first %b last %b count %0d",
             lane,
             item.slot,
             item.beat,
             out_msg[lane].first,
             out_msg[lane].last,
             out_msg[lane].count
             ));
      end
      for (int unsigned k = 0; k < BEAT_ENTRIES; k++) begin
        index = item.beat * BEAT_ENTRIES + k;
        if (index < job.count) begin
          if (out_msg[lane].entries[k].sym !== 8'(job.expected[index].sym) ||
              out_msg[lane].entries[k].ldr !== 5'(job.expected[index].ldr)) begin
            fail($sformatf(
                 "lane %0d slot %0d entry %0d: (%0d, %0d), expected (%0d, %0d)",
                 lane,
                 item.slot,
                 index,
                 out_msg[lane].entries[k].sym,
                 out_msg[lane].entries[k].ldr,
                 job.expected[index].sym,
                 job.expected[index].ldr
                 ));
          end
          checked++;
          soft_checked += job.soft_pass;
        end
      end
    end
    if (last) begin
      jobs.delete(item.slot);
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  function automatic phase_t make_phase(input string name, input field_e field,
                                        input int unsigned nm, input int unsigned messages);
    phase_t phase;
    phase.name         = name;
    phase.field        = field;
    phase.nm           = nm;
    phase.offset       = $urandom_range(15);
    phase.minmax       = 1'b0;
    phase.back_to_back = 1'b0;
    phase.messages     = messages;
    phase.gap_pct      = 0;
    phase.absent_pct   = 10;
    phase.forced_pct   = 3;
    phase.short_pct    = 25;
    phase.dv3_pct      = 50;
    phase.step_max     = 4;
    phase.mag_kind     = 0;
    phase.near_pct     = 60;
    phase.soft_pct     = 0;
    return phase;
  endfunction

  // Every message soft, with the list lengths and spacing given
  function automatic phase_t soft_phase(
      input string name, input field_e field, input int unsigned nm, input int unsigned messages,
      input int unsigned short_pct, input int unsigned near_pct, input int unsigned step_max);
    phase_t phase;
    phase           = make_phase(name, field, nm, messages);
    phase.soft_pct  = 100;
    phase.short_pct = short_pct;
    phase.near_pct  = near_pct;
    phase.step_max  = step_max;
    return phase;
  endfunction

  initial begin
    phase_t phase;
    field_e field;
    errors         = 0;
    edges          = 0;
    checked        = 0;
    beats_in       = 0;
    mm_gammas      = 0;
    mm_saturated   = 0;
    mm_full        = 0;
    slot_next      = 0;
    soft_checked   = 0;
    soft_short     = 0;
    soft_full      = 0;
    soft_gammas    = 0;
    soft_gamma_mm  = 0;
    soft_two_beats = 0;
    gamma_due      = 1'b0;
    rst_n          = 1'b1;
    mode           = '{field: GF64, nm: NM_W'(16), offset: '0, minmax: 1'b0};
    idle_inputs();
    // A falling edge after time 0, so the asynchronous reset acts at once
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Back-to-back traffic in every field and length
    run_phase(make_phase("gf64 nm16", GF64, 16, 60));
    run_phase(make_phase("gf64 nm32", GF64, 32, 40));
    run_phase(make_phase("gf256 nm32", GF256, 32, 40));
    run_phase(make_phase("gf256 nm17", GF256, 17, 30));
    run_phase(make_phase("gf16 nm4", GF16, 4, 40));
    run_phase(make_phase("gf256 nm4", GF256, 4, 30));
    run_phase(make_phase("gf64 nm24", GF64, 24, 30));

    // nm = q in GF(16): short messages with gamma, full ones at 31
    phase = make_phase("gf16 nm16 short", GF16, 16, 60);
    phase.short_pct = 70;
    run_phase(phase);

    // First iteration, absent slots
    phase = make_phase("absent", GF64, 20, 40);
    phase.absent_pct = 60;
    run_phase(phase);

    // Shortened symbols
    phase = make_phase("forced", GF256, 16, 30);
    phase.forced_pct = 50;
    run_phase(phase);

    // Large values, saturation and ties after renormalization
    phase = make_phase("saturation", GF64, 32, 30);
    phase.step_max = 12;
    phase.mag_kind = 3;
    run_phase(phase);

    phase = make_phase("ties", GF256, 16, 40);
    phase.step_max = 1;
    phase.mag_kind = 1;
    run_phase(phase);

    phase = make_phase("zero magnitudes", GF64, 12, 40);
    phase.mag_kind = 2;
    phase.step_max = 2;
    run_phase(phase);

    // Short V1 and V2 only, far and near symbols, random gaps
    phase = make_phase("short", GF256, 32, 30);
    phase.short_pct = 100;
    phase.near_pct = 20;
    phase.gap_pct = 30;
    run_phase(phase);

    phase = make_phase("gaps", GF16, 8, 40);
    phase.gap_pct = 50;
    run_phase(phase);

    phase = make_phase("dv2 only", GF64, 32, 20);
    phase.dv3_pct = 0;
    run_phase(phase);

    phase = make_phase("dv3 only", GF16, 12, 30);
    phase.dv3_pct = 100;
    run_phase(phase);

    // Min-max gamma, with only the mode bit changing between phases
    run_mode_pair(make_phase("gf64 nm16", GF64, 16, 30));
    run_mode_pair(make_phase("gf256 nm32", GF256, 32, 20));
    run_mode_pair(make_phase("gf16 nm4", GF16, 4, 30));
    run_mode_pair(make_phase("gf256 nm17", GF256, 17, 20));

    phase = make_phase("gf16 nm16 short", GF16, 16, 40);
    phase.short_pct = 70;
    run_mode_pair(phase);

    phase = make_phase("absent", GF64, 24, 30);
    phase.absent_pct = 60;
    run_mode_pair(phase);

    // The largest offset clamps the EMS addend to 0 and saturates gamma_mm
    phase = make_phase("offset 15", GF256, 32, 30);
    phase.offset = 15;
    phase.step_max = 3;
    phase.short_pct = 60;
    run_mode_pair(phase);

    phase = make_phase("min-max saturation", GF64, 32, 30);
    phase.offset = 15;
    phase.minmax = 1'b1;
    phase.step_max = 12;
    phase.mag_kind = 3;
    run_phase(phase);

    phase = make_phase("min-max offset 0", GF256, 20, 30);
    phase.offset = 0;
    phase.minmax = 1'b1;
    phase.back_to_back = 1'b1;
    run_phase(phase);

    // Every nm from 4 to 32 with random knobs and mode
    for (int unsigned nm = 4; nm <= 32; nm++) begin
      field = (nm > 16) ? (($urandom_range(1) == 0) ? GF64 : GF256) : field_e'($urandom_range(2));
      phase = make_phase($sformatf("nm %0d", nm), field, nm, 24);
      phase.gap_pct = $urandom_range(1) * 20;
      phase.absent_pct = $urandom_range(30);
      phase.forced_pct = $urandom_range(10);
      phase.short_pct = $urandom_range(60);
      phase.step_max = $urandom_range(1, 10);
      phase.mag_kind = $urandom_range(3);
      phase.near_pct = $urandom_range(20, 90);
      phase.minmax = 1'($urandom_range(1));
      phase.back_to_back = 1'($urandom_range(1));
      run_phase(phase);
    end

    // Soft messages: two full lists as at dv = 2, a stored list against
    // slot 2 as in pass 2, small unions below nm, and nm = q
    run_mode_pair(soft_phase("soft full lists", GF64, 16, 60, 0, 60, 4));
    run_mode_pair(soft_phase("soft pass 2", GF256, 32, 50, 60, 60, 12));
    run_mode_pair(soft_phase("soft small unions", GF16, 8, 40, 100, 95, 4));
    run_mode_pair(soft_phase("soft small unions two beats", GF64, 24, 30, 100, 95, 2));
    run_mode_pair(soft_phase("soft nm = q", GF16, 16, 40, 30, 0, 4));

    // Soft and decode messages mixed back to back, with and without gaps
    for (int unsigned nm = 4; nm <= 32; nm += 7) begin
      field = (nm > 16) ? GF256 : GF64;
      phase = make_phase($sformatf("soft mixed nm %0d", nm), field, nm, 40);
      phase.soft_pct = 50;
      phase.gap_pct = (nm % 2) * 30;
      phase.short_pct = 50;
      phase.absent_pct = 0;
      phase.forced_pct = 0;
      phase.minmax = 1'($urandom_range(1));
      run_phase(phase);
    end

    repeat (LATENCY + 4) @(posedge clk);
    if (soft_checked < 20000 || soft_short < 100 || soft_full < 20 || soft_two_beats < 100 ||
        soft_gammas < 2000 || soft_gamma_mm < 300) begin
      fail($sformatf(
           "soft: %0d entries, %0d short, %0d full, %0d two-beat, %0d gammas, %0d min-max",
           soft_checked,
           soft_short,
           soft_full,
           soft_two_beats,
           soft_gammas,
           soft_gamma_mm
           ));
    end
    if (pending.size() != 0) begin
      fail($sformatf("%0d output beats never came", pending.size()));
    end
    if (mm_gammas < 1000 || mm_saturated == 0 || mm_full == 0) begin
      fail($sformatf(
           "min-max gamma: %0d formed, %0d saturated, %0d full", mm_gammas, mm_saturated, mm_full));
    end
    if (checked < 30000) begin
      fail($sformatf("only %0d entries checked", checked));
    end
    if (errors == 0) begin
      $display("PASS vnu (%0d beats in, %0d entries checked, min-max gamma %0d, saturated %0d)",
               beats_in, checked, mm_gammas, mm_saturated);
      $display("PASS vnu soft (%0d entries, %0d gammas, %0d with c < nm, %0d with c = q)",
               soft_checked, soft_gammas, soft_short, soft_full);
      $finish;
    end else begin
      $display("FAIL vnu: %0d errors (%0d beats in, %0d entries checked)", errors, beats_in,
               checked);
      $fatal(1, "vnu failed");
    end
  end

  initial begin
    wait (edges > CYCLES_MAX);
    $display("FAIL vnu: watchdog after %0d cycles", edges);
    $fatal(1, "watchdog");
  end

endmodule
