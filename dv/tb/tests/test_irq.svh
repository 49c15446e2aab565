// ============================================================================
// test_irq.svh : interrupt coalescing, enables and clears against the model
// ============================================================================

// Vectors 0 to 5 are short GF(16) frames that finish in a few hundred
// cycles, so completions arrive both in bursts and far apart.
class test_irq extends bxb_tb_test;
  bxb_tb_irq_model model;
  bit              polling;
  bit              toggling;
  bit              racing;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  // Count, timer and enable of each batch, with its job count. Batches
  // without a timer hold a multiple of the count, so that none ends with
  // completions left unsignalled.
  localparam int unsigned BATCHES = 9;
  localparam int unsigned COUNTS[BATCHES] = '{1, 3, 0, 4, 8, 2, 255, 5, 2};
  localparam int unsigned TIMERS[BATCHES] = '{0, 0, 0, 150, 40, 1, 600, 0, 3000};
  localparam int unsigned JOBS[BATCHES] = '{4, 6, 3, 7, 5, 5, 4, 5, 3};
  localparam bit [1:0] ENABLES[BATCHES] = '{3, 0, 1, 2, 3, 1, 0, 2, 1};

  // Reads without clearing, so status reads also fall between the host's
  // own reads and clears
  task poll_status();
    bit [31:0] value;
    while (polling) begin
      env.wait_cycles(env.rng.range(0, 60));
      if (env.rng.chance(80)) env.host.read_ok(REG_IRQ_STATUS, value);
      else env.host.read_ok(REG_IRQ_ENABLE, value);
    end
  endtask

  // Enables written at random times, so that a bit is often unmasked while
  // it is already set
  task toggle_enable();
    while (toggling) begin
      env.wait_cycles(env.rng.range(20, 400));
      if (toggling) env.host.write_ok(REG_IRQ_ENABLE, env.rng.range(0, 3));
    end
  endtask

  // W1C writes of CPL aimed at the edge of a timer event, and 0 to 2
  // cycles after each record write response. A W1C is performed about three
  // cycles after this thread starts it.
  task race_clears();
    int unsigned     seen = env.mem.cpl_ok_time.size();
    longint unsigned aimed = 0;
    while (racing) begin
      env.wait_cycles(1);
      if (model.timer_on && model.timer_setting >= 8 && model.timer_start != aimed) begin
        aimed = model.timer_start;
        aim_clear(model.timer_start, env.rng.range(3, 4));
      end else if (env.mem.cpl_ok_time.size() != seen) begin
        env.wait_cycles(env.rng.range(0, 2));
        env.host.write_ok(REG_IRQ_STATUS, 32'h1);
      end
      seen = env.mem.cpl_ok_time.size();
    end
  endtask

  // Starts a W1C of CPL LEAD samples before the sample whose closing edge
  // sets the bit by the timer started at sample START. A timer that stops
  // first, or the end of the batch, cancels the write.
  task aim_clear(longint unsigned start, int unsigned lead);
    longint unsigned due = start + model.timer_setting;
    while (model.sample + lead < due) begin
      if (!model.timer_on || model.timer_start != start || !racing) return;
      env.wait_cycles(1);
    end
    env.host.write_ok(REG_IRQ_STATUS, 32'h1);
  endtask

  // Timer events of single completions, each met by an aimed W1C
  task timer_races();
    wait_quiet();
    env.host.write_ok(REG_IRQ_COUNT, 255);
    env.host.write_ok(REG_IRQ_TIMER, 120);
    env.host.write_ok(REG_IRQ_ENABLE, 1);
    racing = 1;
    for (int i = 0; i < 6; i++) begin
      bxb_tb_job list[$];
      list.push_back(env.make_job(env.rng.range(0, 5), env.rng.range(0, 1), 0));
      env.submit(list[0]);
      while (!model.timer_on) env.wait_cycles(1);
      aim_clear(model.timer_start, 2 + i % 3);
      env.wait_jobs(list);
      wait_quiet();
    end
    racing = 0;
  endtask

  // CPL set by a masked completion, then enabled. The service is stopped
  // and the CPL of the last timer event is cleared before the completion,
  // so the bit is set by that completion and nothing clears it before the
  // enable.
  task unmask_after_set();
    bxb_tb_job   list       [$];
    int unsigned events;
    int unsigned unmasked;
    int unsigned waited = 0;
    wait_quiet();
    unmasked = model.unmasked_while_set[0];
    env.service_poll = 0;
    env.host.write_ok(REG_IRQ_COUNT, 1);
    env.host.write_ok(REG_IRQ_TIMER, 0);
    env.host.write_ok(REG_IRQ_ENABLE, 0);
    wait_service();
    env.host.write_ok(REG_IRQ_STATUS, 32'h1);
    events = model.count_events;
    list.push_back(env.make_job(env.rng.range(0, 5), env.rng.range(0, 1), 0));
    env.submit(list[0]);
    while (!(model.count_events > events && model.status_known_set() [0]) && waited < 50000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(model.count_events > events && model.status_known_set() [0],
          "CPL not set by a masked completion");
    env.wait_cycles(env.rng.range(1, 50));
    env.host.write_ok(REG_IRQ_ENABLE, 1);
    check(model.unmasked_while_set[0] > unmasked,
          "CPL set by a masked completion not enabled while set");
    env.wait_jobs(list);
    env.service_poll = 1;
  endtask

  // IRQ_COUNT lowered below the completions already counted. The timer is
  // off, so the event can only come from the write itself.
  task lower_count();
    bxb_tb_job   list   [$];
    int unsigned events;
    int unsigned waited = 0;
    wait_quiet();
    env.host.write_ok(REG_IRQ_COUNT, 8);
    env.host.write_ok(REG_IRQ_TIMER, 0);
    env.host.write_ok(REG_IRQ_ENABLE, 1);
    for (int j = 0; j < 3; j++) begin
      list.push_back(env.make_job(env.rng.range(0, 5), env.rng.range(0, 1), 0));
      env.submit(list[j]);
    end
    while (model.pending < 3 && waited < 50000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(model.pending == 3, "three completions not pending before IRQ_COUNT is lowered");
    events = model.count_events;
    env.host.write_ok(REG_IRQ_COUNT, 2);
    check(model.count_events > events, "IRQ_COUNT lowered below the pending count raised no event");
    env.wait_jobs(list);
    wait_quiet();
  endtask

  // A collection already under way ends before the stimulus goes on
  task wait_service();
    while (env.collecting) env.wait_cycles(1);
  endtask

  task wait_quiet();
    int unsigned waited = 0;
    while (!model.quiet() && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(model.quiet(), "completions still unsignalled at the end of a batch");
  endtask

  task run_batch(int unsigned batch);
    bxb_tb_job list[$];
    wait_quiet();
    env.host.write_ok(REG_IRQ_COUNT, COUNTS[batch]);
    env.host.write_ok(REG_IRQ_TIMER, TIMERS[batch]);
    env.host.write_ok(REG_IRQ_ENABLE, ENABLES[batch]);
    polling  = 1;
    toggling = 1;
    racing   = 1;
    fork
      poll_status();
      toggle_enable();
      race_clears();
    join_none
    for (int j = 0; j < JOBS[batch]; j++) begin
      bxb_tb_job job = env.make_job(env.rng.range(0, 5), env.rng.range(0, 1), 0);
      list.push_back(job);
      env.submit(job);
      if (env.rng.chance(60)) env.wait_cycles(env.rng.range(0, 600));
    end
    env.wait_jobs(list);
    polling  = 0;
    toggling = 0;
    racing   = 0;
    env.wait_cycles(500);
  endtask

  // A failed record write sets ERR and halts the completion ring until
  // reset. The first round has ERR enabled when it is set, the second
  // enables it afterwards. Polling is stopped in both, so that only an
  // interrupt starts the service and a masked ERR stays set until enabled.
  task error_round(bit err_enabled);
    bit          [ 1:0] enable = {err_enabled, env.rng.chance(50)};
    bit          [31:0] value;
    int unsigned        errors_before = model.err_events;
    int unsigned        unmasked = model.unmasked_while_set[1];
    int unsigned        waited = 0;
    bxb_tb_job          job;

    wait_quiet();
    env.service_poll = 0;
    env.host.write_ok(REG_IRQ_ENABLE, enable);
    wait_service();
    env.cq_region.write_errors = 1;
    job = env.make_job(env.rng.range(0, 5), env.rng.range(0, 1), 0);
    job.expect_kind = EXPECT_LOST;
    env.submit(job);
    while (model.err_events == errors_before && waited < 50000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(model.err_events > errors_before, "no failed completion record write seen");
    env.wait_cycles(env.rng.range(5, 50));
    env.host.read_ok(REG_STATUS, value);
    check(value[0], "STATUS.GLOBAL_ERR not set after a failed completion record write");
    env.host.read_ok(REG_IRQ_STATUS, value);
    if (!err_enabled) begin
      env.host.write_ok(REG_IRQ_ENABLE, {1'b1, enable[0]});
      check(model.unmasked_while_set[1] > unmasked,
            "ERR set by a failed record write not enabled while set");
      env.wait_cycles(env.rng.range(1, 20));
    end
    env.host.write_ok(REG_IRQ_STATUS, 32'h2);
    env.wait_cycles(100);
    env.host.read_ok(REG_IRQ_STATUS, value);
    env.reset_device(4);
    env.service_poll = 1;
    env.setup(3, 3, 4, 1, 0);
    env.program_code(0, 0);
  endtask

  virtual task run();
    int unsigned order[BATCHES];
    bxb_tb_job list[$];

    model = new(env);
    fork
      model.run();
    join_none
    env.service_poll = 1;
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
    foreach (order[b]) run_batch(order[b]);
    timer_races();
    unmask_after_set();
    lower_count();

    error_round(1);
    error_round(0);

    // normal traffic after the last reset
    wait_quiet();
    for (int j = 0; j < 3; j++) list.push_back(env.make_job(env.rng.range(0, 5), j % 2, 0));
    run_jobs(list);
    wait_quiet();
    env.wait_cycles(500);

    model.summary();
    check(model.count_events > 0, "no interrupt raised by the count");
    check(model.timer_events > 0, "no interrupt raised by the timer");
    check(model.err_events >= 2, "fewer than two failed completion record writes");
    check(model.clears[0] > 0, "no W1C of a set IRQ_STATUS.CPL");
    check(model.clears[1] > 0, "no W1C of a set IRQ_STATUS.ERR");
    check(model.status_reads > 0, "IRQ_STATUS never read");
    check(model.enable_reads > 0, "IRQ_ENABLE never read");
    foreach (model.enable_writes[v]) begin
      check(model.enable_writes[v] > 0, $sformatf("IRQ_ENABLE never written with %0d", v));
    end
    check(model.unmasked_while_set[0] > 0, "CPL never enabled while set");
    check(model.unmasked_while_set[1] > 0, "ERR never enabled while set");
    check(model.races_same_edge > 0, "no W1C of CPL at the edge of a setting event");
    env.check_quiet();
  endtask
endclass
