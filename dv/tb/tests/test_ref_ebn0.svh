// ============================================================================
// test_ref_ebn0.svh : reference code over a range of Eb/N0
// ============================================================================

// Every vector of the set decodes on the reference code in entry 0, spread
// over both rings, with a random memory.
class test_ref_ebn0 extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    env.setup();
    env.program_code(0, 0);
    foreach (env.vectors.vecs[id]) list.push_back(env.make_job(id, env.rng.range(0, 1), 0));
    run_jobs(list);
    env.check_quiet();
    check(env.sb.early_stops > 0, "no frame stopped early");
    check(env.sb.limit_failures > 0, "no frame reached the iteration limit");
    check(env.sb.crc_checks > 0, "no CRC was checked");
    check(env.sb.status_count[STATUS_CRC_FAIL] > 0, "no CRC failure");
  endtask
endclass
