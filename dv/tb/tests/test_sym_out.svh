// ============================================================================
// test_sym_out.svh : symbol records of every field, mode and stride
// ============================================================================

// Definition d goes to entry d. Every record byte of every job is compared
// with the model, and the cases below must all be met by a job whose
// records matched.
class test_sym_out extends bxb_tb_test;
  typedef enum int {
    CASE_GF16,
    CASE_GF64,
    CASE_GF256,
    CASE_EMS,
    CASE_MIN_MAX,
    CASE_DV2,
    CASE_DV3,
    CASE_MIXED,
    CASE_NM_Q,
    CASE_K1,
    CASE_K_BELOW_NM,
    CASE_K_NM,
    CASE_PUNCTURED,
    CASE_SHORTENED,
    CASE_STOP_AT_1,
    CASE_LIMIT_1,
    CASE_DECODE_FAIL,
    CASES
  } case_e;

  int unsigned met[CASES];

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.mem.set_profile("random");
  endfunction

  function void tally(bxb_tb_job job);
    bxb_tb_code  code = job.code;
    int unsigned weights[4];
    foreach (weights[w]) weights[w] = 0;
    if (!job.done || job.mismatches != 0 || !job.decoded(job.record.status)) return;
    for (int unsigned col = 0; col < code.nb; col++) weights[code.column_weight(col)]++;
    met[CASE_GF16+job.code.field_code()]++;
    met[job.min_max() ? CASE_MIN_MAX : CASE_EMS]++;
    if (weights[3] == 0) met[CASE_DV2]++;
    else if (weights[2] == 0) met[CASE_DV3]++;
    else met[CASE_MIXED]++;
    if (job.nm == code.q) met[CASE_NM_Q]++;
    if (job.sym_k == 1) met[CASE_K1]++;
    if (job.sym_k < job.nm) met[CASE_K_BELOW_NM]++;
    if (job.sym_k == job.nm) met[CASE_K_NM]++;
    if (job.vec.punct_len > 0) met[CASE_PUNCTURED]++;
    if (job.vec.short_len > 0) met[CASE_SHORTENED]++;
    if (job.record.iterations == 1 && job.iter_max > 1) met[CASE_STOP_AT_1]++;
    if (job.iter_max == 1) met[CASE_LIMIT_1]++;
    if (job.record.status == STATUS_DECODE_FAIL) met[CASE_DECODE_FAIL]++;
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    configure();
    env.setup();
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    foreach (env.vectors.vecs[id]) begin
      bxb_tb_job job = env.make_job(id, env.rng.range(0, 1), env.vec(id).code_def);
      check(job.sym_out(), {job.name(), " has no SYM_OUT"});
      list.push_back(job);
    end
    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) tally(list[i]);
    $display("%s: matching jobs per case %p", env.test_name, met);
    for (int c = 0; c < int'(CASES); c++) begin
      case_e kind = case_e'(c);
      check(met[c] > 0, $sformatf("no job with matching records in case %s", kind.name()));
    end
  endtask
endclass

// Short GF(16) frames submitted back to back on one ring with a fast
// memory, so the output stage is free the moment each decode drains
class test_sym_small extends test_sym_out;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.mem.set_profile("fast");
    env.host.delay_pct = 0;
  endfunction

  virtual task run();
    bxb_tb_job   list   [$];
    int unsigned matched[2];
    configure();
    env.setup(4, 4, 4, 1, 0);
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    foreach (env.vectors.vecs[id]) list.push_back(env.make_job(id, 0, env.vec(id).code_def));
    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) begin
      bxb_tb_code code = list[i].code;
      if (list[i].mismatches == 0 && list[i].decoded(list[i].record.status))
        matched[code.column_weight(0) == 3]++;
    end
    $display("%s: matching symbol outputs, %0d of weight-2 columns and %0d of weight-3", env.test_name,
             matched[0], matched[1]);
    check(matched[0] > 0 && matched[1] > 0, "a column weight has no matching symbol output");
  endtask
endclass
