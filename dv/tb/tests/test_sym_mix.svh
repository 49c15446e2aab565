// ============================================================================
// test_sym_mix.svh : flagged and plain jobs back to back, trailing loads
// ============================================================================

// Vectors 0, 3 and 4 are flagged reference frames (K 16, 16 and 5), 1 and 5
// plain ones that stop after two iterations and 2 a plain one with early
// stop. Vectors 6 to 9 are flagged frames of N = 576 at K = nm = 32 and four
// fixed iterations, and vector 10 a reference frame with HARQ_OUT.
class test_sym_mix extends bxb_tb_test;
  localparam int unsigned HARQ_VECTOR = 10;
  localparam int unsigned WAIT_MAX = 400000;

  int unsigned harq_trailing;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  // Symbol output beats per cycle from its first AW to its last response
  function real readout_rate(bxb_tb_job job);
    longint unsigned last = 0;
    if (job.sym == null || job.sym.writes_done == 0) return 0.0;
    foreach (job.sym.write_done_cycles[i]) begin
      if (job.sym.write_done_cycles[i] > last) last = job.sym.write_done_cycles[i];
    end
    return real'(job.sym.length / 16) / real'(last - job.sym.first_write_cycle + 1);
  endfunction

  // A flagged or not, then B stopping after two iterations and C, whose
  // load goes into A's half while A's records are read out. Returns the
  // cycles from B's frame start to C's.
  task trio(bit flag, output longint unsigned gap, output bxb_tb_job a);
    bxb_tb_job list[$];
    a = env.make_job(0, 0, 0);
    if (!flag) env.drop_sym(a);
    list.push_back(a);
    list.push_back(env.make_job(1, 0, 0));
    list.push_back(env.make_job(2, 0, 0));
    run_jobs(list);
    gap = list[2].start_cycle - list[1].start_cycle;
    check(list[1].record.iterations == 2, {list[1].name(), " did not stop after two iterations"});
  endtask

  task measure_wait();
    longint unsigned plain_gap;
    longint unsigned flagged_gap;
    bxb_tb_job a;
    env.mem.set_profile("fixed");
    env.host.delay_pct = 0;
    trio(0, plain_gap, a);
    trio(1, flagged_gap, a);
    $display("%s: C starts %0d cycles after B behind a plain A and %0d behind a flagged A, a wait of %0d cycles; A's readout %0.2f beats a cycle, measured by make test-top_sym_mix",
             env.test_name, plain_gap, flagged_gap, longint'(flagged_gap) - longint'(plain_gap),
             readout_rate(a));
  endtask

  // Flagged and plain jobs in a row with random write response latency,
  // among them plain jobs two places behind flagged ones
  task mix();
    bxb_tb_job   list [$];
    int unsigned order[] = '{0, 1, 2, 3, 5, 2, 4, 0, 1, 2, 3, 2};
    real         rate_min = 1.0e9;
    real         rate_max = 0.0;
    env.mem.set_profile("random");
    env.host.delay_pct = 30;
    foreach (order[i]) list.push_back(env.make_job(order[i], 0, 0));
    run_jobs(list);
    foreach (list[i]) begin
      real rate;
      if (!list[i].sym_out()) continue;
      rate = readout_rate(list[i]);
      if (rate < rate_min) rate_min = rate;
      if (rate > rate_max) rate_max = rate;
    end
    $display("%s: readout %0.2f to %0.2f beats a cycle with random write responses", env.test_name,
             rate_min, rate_max);
  endtask

  // Flagged A, flagged B, then H with HARQ_OUT right behind B and a plain
  // job. H's load half is A's, so H is offered while A's records are read
  // out and must not start its load before that readout ends.
  task harq_behind_readout();
    bxb_tb_job       list    [$];
    bxb_tb_job       a;
    bxb_tb_job       b;
    bxb_tb_job       h;
    bit              fetch_seen;
    longint unsigned fetch_cycle;
    int unsigned     soft_seen;
    longint unsigned soft_last;
    longint unsigned offered;
    longint unsigned readout_floor;
    env.mem.set_profile("random");
    env.host.delay_pct = 0;
    a = env.make_job(0, 0, 0);
    b = env.make_job(4, 0, 0);
    h = env.make_job(HARQ_VECTOR, 0, 0);
    list.push_back(a);
    list.push_back(b);
    list.push_back(h);
    list.push_back(env.make_job(2, 0, 0));
    check((h.flags & FLAG_HARQ_OUT) != 0 && h.soft_out != null,
          $sformatf("vector %0d carries no HARQ_OUT", HARQ_VECTOR));
    foreach (list[i]) env.submit(list[i]);

    // Watch H's descriptor read and A's soft pass until every job is done
    for (int unsigned waited = 0; !env.all_done(list) && waited < WAIT_MAX; waited++) begin
      if (h.fetched && !fetch_seen) begin
        fetch_seen  = 1;
        fetch_cycle = env.cycle;
      end
      if (a.soft_messages != soft_seen) begin
        soft_seen = a.soft_messages;
        soft_last = env.cycle;
      end
      env.wait_cycles(1);
    end
    env.wait_jobs(list, 0);

    // The readout of A starts after its soft pass and issues at most one
    // beat a cycle, so it cannot end within half its beats of A's last soft
    // beat. H counts as trailing only when it was fetched, and B had
    // flipped the halves, before that floor.
    readout_floor = soft_last + 64'(a.sym.length / 16 / 2);
    offered       = (fetch_cycle > b.start_cycle) ? fetch_cycle : b.start_cycle;
    if (!fetch_seen || soft_seen == 0 || !b.frame_seen || offered >= readout_floor) begin
      env.fail($sformatf("HARQ_OUT job not offered during the readout: fetched %b at %0d, B started at %0d, %0d soft beats of A, the last at %0d, readout floor %0d",
                         fetch_seen, fetch_cycle, b.start_cycle, soft_seen, soft_last, readout_floor));
      return;
    end
    harq_trailing++;
    check(h.llr.first_read_cycle >= readout_floor && h.soft_out.first_write_cycle >= readout_floor,
          $sformatf("HARQ_OUT job read its LLRs at %0d and wrote its soft output at %0d, before the readout floor %0d",
                    h.llr.first_read_cycle, h.soft_out.first_write_cycle, readout_floor));
    $display("%s: %0d HARQ_OUT job offered behind a readout, %0d cycles before it could end; its load began %0d cycles after the offer",
             env.test_name, harq_trailing, readout_floor - offered,
             longint'(h.llr.first_read_cycle) - longint'(offered));
  endtask

  // Interval between completion records at K = nm = 32 and N = 576
  task large_interval();
    bxb_tb_job list[$];
    int unsigned first_record;
    int unsigned frames;
    real interval;
    env.mem.set_profile("fast");
    env.host.delay_pct = 0;
    first_record = env.mem.cpl_cycles.size();
    for (int unsigned id = 6; id <= 9; id++) list.push_back(env.make_job(id, 0, 1));
    run_jobs(list);
    frames = env.mem.cpl_cycles.size() - first_record;
    if (frames != 4) begin
      env.fail($sformatf("%0d completions for the four frames of N = 576", frames));
      return;
    end
    interval = real'(env.mem.cpl_cycles[first_record+3] - env.mem.cpl_cycles[first_record+1]) / 2.0;
    $display("%s: frame interval %0.1f cycles at K = nm = 32, N = 576, four iterations; readout %0.2f beats a cycle, measured by make test-top_sym_mix",
             env.test_name, interval, readout_rate(list[3]));
  endtask

  virtual task run();
    env.setup(4, 4, 4, 1, 0);
    env.program_code(0, 0);
    env.program_code(1, 1);
    measure_wait();
    mix();
    harq_behind_readout();
    check(harq_trailing > 0, "no HARQ_OUT job trailed a readout");
    large_interval();
    env.check_quiet();
  endtask
endclass
