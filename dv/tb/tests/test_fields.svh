// ============================================================================
// test_fields.svh : codes of all three fields and both column weights
// ============================================================================

// Code definition d goes to entry d. The set holds GF(16) at nm = q, GF(256)
// at nm = 32 and weight-3 columns.
class test_fields extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job list      [$];
    bit        field_seen[3];
    env.setup();
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vec(id);
      list.push_back(env.make_job(id, env.rng.range(0, 1), vec.code_def));
    end
    run_jobs(list);
    env.check_quiet();
    foreach (list[i])
      if (list[i].record.status == STATUS_OK) field_seen[list[i].code.field_code()] = 1;
    check(field_seen[0] && field_seen[1] && field_seen[2], "a field has no successful frame");
    plan_hit[COV_FIELD_GF16]  = field_seen[0];
    plan_hit[COV_FIELD_GF64]  = field_seen[1];
    plan_hit[COV_FIELD_GF256] = field_seen[2];
  endtask
endclass
