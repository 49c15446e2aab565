// ============================================================================
// test_harq_chain.svh : chained HARQ pair on a slow memory
// ============================================================================

// Vector 2k writes a soft output, vector 2k + 1 reads it as its soft input
// and writes its own. The second job of a pair is submitted right behind
// the first, so only the ordering of the device keeps it from reading
// stale soft values.
class test_harq_chain extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    env.mem.set_profile("slow");
    env.setup();
    env.program_code(0, 0);
    for (int unsigned pair = 0; 2 * pair + 1 < env.vectors.vecs.size(); pair++) begin
      bxb_tb_job first = env.make_job(2 * pair, pair % 2, 0);
      bxb_tb_job second = env.make_job(2 * pair + 1, pair % 2, 0);
      first.soft_out.readable = 1;
      second.soft_in = first.soft_out;
      second.soft_in_copy = second.vec.soft_in;
      list.push_back(first);
      list.push_back(second);
    end
    run_jobs(list, 1500000);
    env.check_quiet();
  endtask
endclass
