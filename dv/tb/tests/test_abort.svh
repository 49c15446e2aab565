// ============================================================================
// test_abort.svh : abort before fetch, during load and during decode
// ============================================================================

// Vectors 0 to 5 are reference frames without early stop. Vectors 0 and 1
// combine HARQ input and output, so a load abort shows whether the soft
// input stays untouched and the soft output is reported partial.
class test_abort extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job   list [$];
    bxb_tb_job   job;
    int unsigned seen;
    env.mem.set_profile("random");
    env.setup();
    env.program_code(0, 0);

    // abort while LLR bursts are outstanding, their data held back
    job = env.make_job(0, 0, 0);
    job.expect_kind = EXPECT_ABORTED;
    job.llr.hold_reads = 1;
    env.submit(job);
    while (job.llr.reads_open() == 0) env.wait_cycles(1);
    env.wait_cycles(env.rng.range(1, 40));
    check(job.llr.reads_open() > 0, "LLR bursts not outstanding at the abort");
    if (job.llr.reads_open() > 0) plan_hit[COV_ABORT_READS] = 1'b1;
    env.abort(0, job.slot);
    env.wait_cycles(env.rng.range(20, 200));
    job.llr.hold_reads = 0;
    list.push_back(job);

    // a normal job right behind it
    list.push_back(env.make_job(2, 0, 0));
    env.submit(list[1]);
    env.wait_jobs(list);
    check(!list[0].record.flags[2], "SOFT_OUT_FULL set after a load abort");
    check(list[0].dec.writes_issued == 0, "decision write after a load abort");

    // abort during decode
    list.delete();
    job = env.make_job(3, 1, 0);
    job.expect_kind = EXPECT_ABORTED;
    env.submit(job);
    while (!job.frame_seen && !job.done) env.wait_cycles(1);
    seen = env.sb.u_messages;
    while (env.sb.u_messages < seen + 40 && !job.done) env.wait_cycles(1);
    env.abort(1, job.slot);
    list.push_back(job);
    list.push_back(env.make_job(4, 1, 0));
    env.submit(list[1]);
    env.wait_jobs(list);

    // abort before the descriptor is read: the job still completes once,
    // and an abort of an empty slot and of the other ring changes nothing
    list.delete();
    env.enable_rings(2'b01);
    job = env.make_job(5, 1, 0);
    job.expect_kind = EXPECT_ABORTED;
    env.submit(job);
    list.push_back(job);
    list.push_back(env.make_job(1, 1, 0));
    env.submit(list[1]);
    env.abort(1, job.slot);
    env.abort(1, env.ring_prod[1]);
    env.abort(0, job.slot);
    env.wait_cycles(200);
    env.enable_rings(2'b11);
    env.wait_jobs(list);
    check(list[0].llr.reads_issued == 0, "LLR read for a job aborted before its fetch");
    env.check_quiet();
  endtask
endclass
