// ============================================================================
// test_abort_late.svh : abort at every reachable point of a job
// ============================================================================

// Vectors 0 to 3 decode gf16_z16_n64 in six iterations, vector 4 in 24, all
// without early stop. Vectors 5 and 6 encode the same code. Each case holds
// a transfer of the memory so that the abort is performed in a known state,
// and fails when that state was not reached. The queued case runs alone in
// test abort_queued.
class test_abort_late extends bxb_tb_test;
  localparam int unsigned WAIT_MAX = 40000;

  int unsigned reached;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function bit decisions_written(bxb_tb_job job);
    for (int unsigned i = 0; i < job.dec.length; i++) begin
      if (env.mem.read_byte(job.dec.base + 64'(i)) == DEC_CANARY) return 0;
    end
    return job.dec.writes_issued > 0 && job.dec.writes_done == job.dec.writes_issued;
  endfunction

  // Record of a job that never reached the decoder
  function void check_no_traffic(bxb_tb_job job);
    check(job.llr.reads_issued == 0,
          $sformatf("%s: %0d LLR bursts read after the abort, the first at cycle %0d", job.name(),
                    job.llr.reads_issued, job.llr.first_read_cycle));
    check(job.dec.writes_issued == 0, {job.name(), ": decision write after the abort"});
    check(job.record.iterations == 0 && job.record.flags == 0,
          $sformatf("%s: iterations %0d and flags %h without a decode", job.name(),
                    job.record.iterations, job.record.flags));
  endfunction

  function void case_done(string name, bit condition);
    check(condition, {name, ": abort timing not reached"});
    if (condition) begin
      reached++;
      $display("%s: case %s reached at cycle %0d", env.test_name, name, env.cycle);
    end
  endfunction

  // ==========================================================================
  // Cases before the decoder
  // ==========================================================================
  // An abort left pending by a ring size write must not reach the next job
  // in the same slot
  task size_write();
    bxb_tb_job dropped;
    bxb_tb_job list[$];
    env.enable_rings(2'b01);
    dropped = env.make_job(0, 1, 0);
    env.submit(dropped);
    env.abort(1, dropped.slot);
    case_done("size_write", !dropped.fetched);
    env.clear_ring(1);
    list.push_back(env.make_job(1, 1, 0));
    env.submit(list[0]);
    check(list[0].slot == dropped.slot, "slot not reused after the size write");
    env.enable_rings(2'b11);
    env.wait_jobs(list);
  endtask

  // Ring 1 stopped. The first job is aborted and its descriptor read fails;
  // the second is named with slots above the ring size only.
  task unread_cases();
    bxb_tb_job failed;
    bxb_tb_job named;
    bxb_tb_job list[$];
    env.enable_rings(2'b01);
    failed = env.make_job(0, 1, 0);
    failed.expect_kind = EXPECT_DESC_ERROR;
    named = env.make_job(1, 1, 0);
    env.submit(failed);
    env.submit(named);
    env.abort(1, failed.slot);
    env.abort(1, named.slot + (1 << env.ring_log2[1]));
    env.abort(1, named.slot + 128);
    env.ring_region[1].read_errors = 1;
    case_done("unread", !failed.fetched && !named.fetched);
    env.enable_rings(2'b11);
    list.push_back(failed);
    list.push_back(named);
    env.wait_jobs(list);
    check(env.ring_region[1].read_errors_given == 1, "descriptor read error never met a read");
    check_no_traffic(failed);
  endtask

  // Descriptor data held back until after the abort
  task descriptor_held();
    bxb_tb_job job;
    bxb_tb_job list[$];
    bit open;
    job = env.make_job(2, 1, 0);
    job.expect_kind = EXPECT_ABORTED;
    env.ring_region[1].hold_reads = 1;
    env.submit(job);
    open = env.ring_region[1].reads_open() > 0;
    for (int unsigned waited = 0; !open && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      open = env.ring_region[1].reads_open() > 0;
    end
    env.wait_cycles(env.rng.range(1, 30));
    env.abort(1, job.slot);
    case_done("descriptor_held", env.ring_region[1].reads_open() > 0);
    env.wait_cycles(50);
    env.ring_region[1].hold_reads = 0;
    list.push_back(job);
    env.wait_jobs(list);
    check_no_traffic(job);
  endtask

  // The first job waits for its LLR data, so the second is read and
  // validated but not handed to the decoder
  task queued();
    bxb_tb_job first;
    bxb_tb_job second;
    bxb_tb_job list[$];
    bit ready;
    first = env.make_job(0, 0, 0);
    first.llr.hold_reads = 1;
    second = env.make_job(3, 0, 0);
    second.expect_kind = EXPECT_ABORTED;
    env.submit(first);
    ready = first.llr.reads_open() > 0;
    for (int unsigned waited = 0; !ready && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ready = first.llr.reads_open() > 0;
    end
    env.submit(second);
    ready = second.fetched && env.ring_region[0].reads_open() == 0;
    for (int unsigned waited = 0; !ready && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ready = second.fetched && env.ring_region[0].reads_open() == 0;
    end
    env.wait_cycles(200);
    env.abort(0, second.slot);
    case_done("queued", second.llr.reads_issued == 0 && first.llr.reads_open() > 0);
    env.wait_cycles(100);
    $display("%s: LLR data of %s released at cycle %0d", env.test_name, first.name(), env.cycle);
    first.llr.hold_reads = 0;
    list.push_back(first);
    list.push_back(second);
    env.wait_jobs(list);
    check_no_traffic(second);
  endtask

  // ==========================================================================
  // Cases after the decode
  // ==========================================================================
  // A region's write responses are held from its first write burst until
  // the abort has been performed. A decision write shows that the decode
  // has finished, and the result is reported only after every response.
  task writes_held(bxb_tb_job job, bxb_tb_region region, string name);
    bxb_tb_job list[$];
    int unsigned written = region.writes_issued;
    bit issued;
    region.hold_writes = 1;
    env.submit(job);
    issued = region.writes_issued > written;
    for (int unsigned waited = 0; !issued && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      issued = region.writes_issued > written;
    end
    env.wait_cycles(env.rng.range(1, 20));
    env.abort(job.ring, job.slot);
    case_done(name, issued && region.writes_done == written && !job.done);
    env.wait_cycles(50);
    region.hold_writes = 0;
    list.push_back(job);
    env.wait_jobs(list);
  endtask

  // The completion ring holds one record. With the host's service stopped,
  // the first record fills it and the second job's result waits with every
  // data write answered.
  task result_pending();
    bxb_tb_job first;
    bxb_tb_job second;
    bxb_tb_job list[$];
    int unsigned records;
    bit ready;
    while (env.collecting) env.wait_cycles(1);
    env.host.write_ok(REG_IRQ_ENABLE, 0);
    while (env.collecting) env.wait_cycles(1);
    records = env.cq_region.writes_issued;
    first = env.make_job(1, 0, 0);
    second = env.make_job(2, 0, 0);
    env.submit(first);
    env.submit(second);
    ready = decisions_written(second) && env.cq_region.writes_done > records;
    for (int unsigned waited = 0; !ready && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ready = decisions_written(second) && env.cq_region.writes_done > records;
    end
    env.wait_cycles(env.rng.range(1, 20));
    env.abort(0, second.slot);
    case_done("result_pending", ready && env.cq_region.writes_issued == records + 1);
    env.wait_cycles(300);
    check(env.cq_region.writes_issued == records + 1, "record written into a full completion ring");
    env.host.write_ok(REG_IRQ_ENABLE, 32'h3);
    list.push_back(first);
    list.push_back(second);
    env.wait_jobs(list);
  endtask

  // ==========================================================================
  // Completion ring halted
  // ==========================================================================
  // A failed record write halts the ring. The next job is aborted in its
  // decode and must write no decisions, while the job behind it still
  // writes its own. An abort left pending in ring 1 at the reset must not
  // reach the first job after it.
  task halted();
    bxb_tb_job failed;
    bxb_tb_job aborted;
    bxb_tb_job behind;
    bxb_tb_job pending;
    bxb_tb_job list[$];
    byte unsigned decisions[];
    bit [31:0] status;
    bit ready;
    int unsigned polls = 0;
    env.enable_rings(2'b01);
    env.clear_ring(1);
    pending = env.make_job(2, 1, 0);
    env.submit(pending);
    env.abort(1, pending.slot);
    env.service_poll = 1;
    env.cq_region.write_errors = 1;
    failed = env.make_job(0, 0, 0);
    failed.expect_kind = EXPECT_LOST;
    env.submit(failed);
    do begin
      env.wait_cycles(100);
      env.host.read_ok(REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 400);
    check(status[0], "STATUS.GLOBAL_ERR not set after a failed completion write");

    aborted = env.make_job(4, 0, 0);
    behind = env.make_job(1, 0, 0);
    env.submit(aborted);
    env.submit(behind);
    ready = aborted.frame_seen && aborted.u_next >= aborted.vec.u_total / 4;
    for (int unsigned waited = 0; !ready && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ready = aborted.frame_seen && aborted.u_next >= aborted.vec.u_total / 4;
    end
    env.abort(0, aborted.slot);
    case_done("halted", status[0] && ready && aborted.u_next < aborted.vec.u_total);
    ready = decisions_written(behind);
    for (int unsigned waited = 0; !ready && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ready = decisions_written(behind);
    end
    check(ready, "decisions of the job behind the abort not written with the ring halted");
    env.mem.dump(behind.dec.base, behind.dec.length, decisions);
    foreach (decisions[i]) begin
      if (decisions[i] != behind.vec.decisions[i]) begin
        env.fail($sformatf("%s: decision %0d is %h, model %h", behind.name(), i, decisions[i],
                           behind.vec.decisions[i]));
        break;
      end
    end
    env.wait_cycles(500);
    check(aborted.dec.writes_issued == 0, "decisions written by a job aborted in its decode");
    check(!failed.done && !aborted.done && !behind.done, "record written with the ring halted");

    // recovery
    case_done("reset", !pending.fetched);
    env.reset_device(4);
    env.service_poll = 0;
    env.setup(4, 4, 1, 1, 300);
    env.program_code(0, 0);
    list.push_back(env.make_job(3, 1, 0));
    run_jobs(list);
    check(list[0].slot == pending.slot, "slot of the pending abort not reused after the reset");
  endtask

  virtual task run();
    bxb_tb_job job;
    env.mem.set_profile("random");
    env.setup(4, 4, 1, 1, 300);
    env.program_code(0, 0);

    size_write();
    unread_cases();
    descriptor_held();

    job = env.make_job(0, 0, 0);
    writes_held(job, job.dec, "decisions_held");
    job = env.make_encode_job(5, 1, 0);
    writes_held(job, job.cw, "codeword_held");
    job = env.make_job(3, 0, 0);
    writes_held(job, env.cq_region, "record_held");
    job = env.make_encode_job(6, 0, 0);
    writes_held(job, env.cq_region, "encode_record_held");
    result_pending();
    env.check_quiet();

    halted();
    env.check_quiet();
    check(reached == 10, $sformatf("%0d of 10 abort cases reached", reached));
  endtask
endclass
