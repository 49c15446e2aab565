// ============================================================================
// test_abort_queued.svh : abort of a job waiting for the decoder
// ============================================================================

class test_abort_queued extends test_abort_late;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.mem.set_profile("random");
    env.setup(4, 4, 1, 1, 300);
    env.program_code(0, 0);
    queued();
    env.check_quiet();
    check(reached == 1, "queued abort case not reached");
  endtask
endclass
