// ============================================================================
// test_abort_wrap.svh : abort by ring and slot after the ring wrapped
// ============================================================================

// Ring 0 has four slots. Vectors are short GF(16) frames of one code.
class test_abort_wrap extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function bxb_tb_job job(int unsigned ring);
    return env.make_job(env.rng.range(0, env.vectors.vecs.size() - 1), ring, 0);
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    bxb_tb_job batch[$];
    bxb_tb_job target;
    bxb_tb_job other_ring[$];
    env.setup(2, 2, 2, 3, 200);
    env.program_code(0, 0);

    // wrap ring 0 twice and the completion ring more often
    for (int i = 0; i < 9; i++) list.push_back(job((i % 3 == 2) ? 1 : 0));
    run_jobs(list);

    // three waiting jobs in wrapped slots, abort the middle one
    env.enable_rings(2'b10);
    for (int i = 0; i < 3; i++) begin
      batch.push_back(job(0));
      env.submit(batch[i]);
    end
    target = batch[1];
    target.expect_kind = EXPECT_ABORTED;
    batch.push_back(job(1));
    env.submit(batch[3]);
    other_ring.push_back(batch[3]);
    env.wait_jobs(other_ring);
    env.abort(0, target.slot);
    env.abort(0, env.ring_prod[0]);
    env.enable_rings(2'b11);
    env.wait_jobs(batch);
    check(target.record.status == STATUS_ABORTED, "aborted slot did not complete ABORTED");
    check(target.llr.reads_issued == 0, "aborted job read its LLRs");

    // an abort of a slot whose job already completed is ignored
    env.abort(0, batch[0].slot);
    list.delete();
    for (int i = 0; i < 4; i++) list.push_back(job(i % 2));
    run_jobs(list);
    env.check_quiet();
  endtask
endclass
