// ============================================================================
// test_enc_rate.svh : codeword interval of back-to-back encode jobs
// ============================================================================

// Reference code encode jobs on a fast memory. The interval is taken between
// completion record writes once the pipeline is full, and one circulant row
// per cycle allows at most mb*Z cycles per codeword.
class test_enc_rate extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job       list     [$];
    bxb_tb_code      code;
    longint unsigned first;
    longint unsigned last;
    int unsigned     count;
    real             interval;
    env.mem.set_profile("fast");
    env.host.delay_pct = 0;
    env.setup(4, 4, 4, 1, 0);
    env.program_code(0, 0);
    code = env.vectors.codes[0];
    foreach (env.vectors.vecs[id]) list.push_back(env.make_encode_job(id, 0, 0));
    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) begin
      check(list[i].record.status == STATUS_OK, $sformatf(
            "%s completed with status %0d", list[i].name(), list[i].record.status));
    end
    count = env.mem.cpl_cycles.size();
    if (count < 6) begin
      env.fail("fewer than six completions to measure the codeword interval");
      return;
    end
    first    = env.mem.cpl_cycles[2];
    last     = env.mem.cpl_cycles[count-1];
    interval = real'(last - first) / real'(count - 3);
    $display("%s: %0.1f cycles per codeword over %0d codewords of %s (bound mb*Z = %0d), measured by make enc-rate",
             env.test_name, interval, count - 3, code.name, code.mb * code.z);
    check(interval <= real'(code.mb * code.z), $sformatf(
          "codeword interval %0.1f cycles above mb*Z = %0d", interval, code.mb * code.z));
    if (interval <= real'(code.mb * code.z)) plan_hit[COV_ENC_BACK_TO_BACK] = 1'b1;
  endtask
endclass
