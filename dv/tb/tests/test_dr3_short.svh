// ============================================================================
// test_dr3_short.svh : short check messages at nm = 32 after another code
// ============================================================================

// Vector 0 decodes on code 0, which fills the edge memory with full
// messages. Vectors 1 and 2 use code 1 at nm = 32, where the model gives
// check-to-variable messages shorter than nm.
class test_dr3_short extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    env.setup();
    env.program_code(0, 0);
    env.program_code(1, 1);
    list.push_back(env.make_job(0, 0, 0));
    list.push_back(env.make_job(1, 0, 1));
    list.push_back(env.make_job(0, 0, 0));
    list.push_back(env.make_job(2, 0, 1));
    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) begin
      if (list[i].vec.nm == 32) begin
        check(list[i].vec.v_short > 0, {list[i].name(), ": the model gives no short message"});
        check(list[i].short_seen > 0, {list[i].name(), ": no short message seen on wr_msg"});
      end
    end
  endtask
endclass
