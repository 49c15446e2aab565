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
// memory, so the output stage is free the moment each decode drains. Two
// jobs without the flag that stop early sit two places behind flagged ones,
// so their loads trail a soft pass or a readout.
class test_sym_small extends test_sym_out;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.mem.set_profile("fast");
    env.host.delay_pct = 0;
  endfunction

  function bit matched(bxb_tb_job job);
    return job.done && job.mismatches == 0 && job.decoded(job.record.status);
  endfunction

  function bit stopped_early(bxb_tb_job job);
    return matched(job) && job.record.status == STATUS_OK && job.record.iterations < job.iter_max;
  endfunction

  // First LLR read between the first soft-pass message of a flagged job
  // ahead and its completion
  function bit trails(bxb_tb_job list[$], int unsigned index);
    bxb_tb_job job = list[index];
    if (job.llr.reads_issued == 0) return 0;
    for (int unsigned ahead = 0; ahead < index; ahead++) begin
      bxb_tb_job flagged = list[ahead];
      if (!flagged.sym_out() || flagged.soft_messages == 0) continue;
      if (job.llr.first_read_cycle >= flagged.soft_first_cycle &&
          job.llr.first_read_cycle <= flagged.done_cycle)
        return 1;
    end
    return 0;
  endfunction

  virtual task run();
    bxb_tb_job       list        [$];
    int unsigned     order       [] = '{0, 1, 0, 2, 3, 3, 4, 5, 6, 7, 8};
    bit              plain       [] = '{0, 0, 1, 0, 0, 1, 0, 0, 0, 0, 0};
    int unsigned     flagged_ok  [2];
    int unsigned     idle_ok     [2];
    int unsigned     early       [2];
    int unsigned     trailing    [2];
    longint unsigned ahead_done  = 0;
    longint          slack_min   = -1;
    configure();
    env.setup(4, 4, 4, 1, 0);
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    foreach (order[i]) begin
      bxb_tb_job job = env.make_job(order[i], 0, env.vec(order[i]).code_def);
      if (plain[i]) env.drop_sym(job);
      list.push_back(job);
    end
    run_jobs(list);
    env.check_quiet();

    // output stage idle when a flagged job drained: every job ahead of it
    // completed before its first soft-pass message
    foreach (list[i]) begin
      bxb_tb_job job = list[i];
      bit        weight3 = job.code.column_weight(0) == 3;
      if (stopped_early(job)) early[job.sym_out()]++;
      if (trails(list, i)) trailing[job.sym_out()]++;
      if (job.sym_out() && matched(job)) begin
        flagged_ok[weight3]++;
        if (job.soft_messages > 0 && ahead_done < job.soft_first_cycle) begin
          idle_ok[weight3]++;
          if (slack_min < 0 || longint'(job.soft_first_cycle - ahead_done) < slack_min)
            slack_min = longint'(job.soft_first_cycle - ahead_done);
        end
      end
      if (job.done_cycle > ahead_done) ahead_done = job.done_cycle;
    end
    $display("%s: matching symbol outputs, %0d of weight-2 columns and %0d of weight-3", env.test_name,
             flagged_ok[0], flagged_ok[1]);
    $display("%s: of them with the output stage idle at the soft pass, %0d of weight 2 and %0d of weight 3, at least %0d cycles idle",
             env.test_name, idle_ok[0], idle_ok[1], slack_min);
    $display("%s: early stops %0d without the flag and %0d with it; loads trailing a soft pass or readout, %0d without the flag and %0d with it",
             env.test_name, early[0], early[1], trailing[0], trailing[1]);
    check(flagged_ok[0] > 0 && flagged_ok[1] > 0, "a column weight has no matching symbol output");
    check(idle_ok[0] > 0 && idle_ok[1] > 0,
          "a column weight has no matching symbol output with the output stage idle at its soft pass");
    check(early[0] > 0 && early[1] > 0, "no early stop of a job with and of one without the flag");
    check(trailing[0] > 0, "no job without the flag loaded behind a soft pass or readout");
  endtask
endclass
