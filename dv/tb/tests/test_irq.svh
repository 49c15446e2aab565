// ============================================================================
// test_irq.svh : interrupt coalescing against the host's model
// ============================================================================

// Vectors 0 to 5 are short GF(16) frames that finish in a few hundred
// cycles, so completions arrive both in bursts and far apart.
class test_irq extends bxb_tb_test;
  bxb_tb_irq_model model;
  bit              polling;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  // Count and timer of each batch, with its job count. Batches without a
  // timer hold a multiple of the count, so that none ends with completions
  // left unsignalled.
  localparam int unsigned BATCHES = 9;
  localparam int unsigned COUNTS[BATCHES] = '{1, 3, 0, 4, 8, 2, 255, 5, 2};
  localparam int unsigned TIMERS[BATCHES] = '{0, 0, 0, 150, 40, 1, 600, 0, 3000};
  localparam int unsigned JOBS[BATCHES] = '{4, 6, 3, 7, 5, 5, 4, 5, 3};

  // Reads without clearing, so status reads also fall between the host's
  // own reads and clears
  task poll_status();
    bit [31:0] value;
    while (polling) begin
      env.wait_cycles(env.rng.range(0, 60));
      env.host.read_ok(REG_IRQ_STATUS, value);
    end
  endtask

  task wait_quiet();
    int unsigned waited = 0;
    while (!model.quiet() && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(model.quiet(), "completions still unsignalled at the end of a batch");
  endtask

  virtual task run();
    int unsigned order[BATCHES];
    bxb_tb_job list[$];

    model = new(env);
    fork
      model.run();
    join_none
    env.mem.set_profile("random");
    env.setup(3, 3, 4, 1, 0);
    env.program_code(0, 0);

    // batches in a seeded order
    foreach (order[i]) order[i] = i;
    for (int i = BATCHES - 1; i > 0; i--) begin
      int unsigned other = env.rng.range(0, i);
      int unsigned held = order[i];
      order[i]     = order[other];
      order[other] = held;
    end

    foreach (order[b]) begin
      int unsigned batch = order[b];
      wait_quiet();
      env.host.write_ok(REG_IRQ_COUNT, COUNTS[batch]);
      env.host.write_ok(REG_IRQ_TIMER, TIMERS[batch]);
      list.delete();
      polling = 1;
      fork
        poll_status();
      join_none
      for (int j = 0; j < JOBS[batch]; j++) begin
        bxb_tb_job job = env.make_job(env.rng.range(0, 5), env.rng.range(0, 1), 0);
        list.push_back(job);
        env.submit(job);
        if (env.rng.chance(60)) env.wait_cycles(env.rng.range(0, 600));
      end
      env.wait_jobs(list);
      polling = 0;
    end
    wait_quiet();
    env.wait_cycles(100);

    model.summary();
    check(model.count_events > 0, "no interrupt raised by the count");
    check(model.timer_events > 0, "no interrupt raised by the timer");
    check(model.clears > 0, "no W1C of IRQ_STATUS.CPL seen");
    check(model.status_reads > 0, "IRQ_STATUS never read");
    env.check_quiet();
  endtask
endclass
