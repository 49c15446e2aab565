// ============================================================================
// test_dr1_early_stop.svh : squashed groups, then a job of the same code
// ============================================================================

// Vectors 0 to 3 stop early well before their limit, 4 and 5 run to their
// limit without early stop. Every job uses the reference code, so the second
// job of each pair reads the nodes whose hazard bits the first one left.
class test_dr1_early_stop extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    bxb_tb_job victim;
    int unsigned seen;
    env.setup();
    env.program_code(0, 0);

    // early stops back to back
    for (int unsigned id = 0; id < 4; id++) list.push_back(env.make_job(id, 0, 0));
    run_jobs(list);
    foreach (list[i]) begin
      check(list[i].record.iterations < list[i].iter_max, {list[i].name(), " did not stop early"});
    end

    // abort during decode, then a job of the same code
    list.delete();
    victim = env.make_job(4, 0, 0);
    victim.expect_kind = EXPECT_ABORTED;
    env.submit(victim);
    while (!victim.frame_seen && !victim.done) env.wait_cycles(1);
    seen = env.sb.u_messages;
    while (env.sb.u_messages < seen + 24 && !victim.done) env.wait_cycles(1);
    env.abort(0, victim.slot);
    list.push_back(victim);
    list.push_back(env.make_job(5, 0, 0));
    list.push_back(env.make_job(0, 1, 0));
    env.submit(list[1]);
    env.submit(list[2]);
    env.wait_jobs(list);
    env.check_quiet();
  endtask
endclass
