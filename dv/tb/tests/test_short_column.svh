// ============================================================================
// test_short_column.svh : fully shortened block column and puncturing
// ============================================================================

// Vector 0 shortens block column 0 of the reference code, vector 1 also
// punctures a parity column, vector 2 adds HARQ output.
class test_short_column extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    env.setup();
    env.program_code(0, 0);
    foreach (env.vectors.vecs[id]) list.push_back(env.make_job(id, 0, 0));
    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) begin
      check(
          list[i].vec.short_len >= list[i].code.z && list[i].vec.short_start % list[i].code.z == 0,
          {list[i].name(), " does not shorten a whole block column"});
    end
  endtask
endclass
