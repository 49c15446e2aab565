// ============================================================================
// test_load_rate.svh : load and decode cycles per code and nm
// ============================================================================

// Vectors come in pairs of one code and nm at ten fixed iterations. Each pair
// is sent to an idle decoder, so the first frame loads alone and the second
// loads while the first decodes. Load runs from the first LLR read address to
// the frame start, decode from the frame start to the first decision write
// address, and the interval from one frame start to the next.
class test_load_rate extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned ids[$];
    env.mem.set_profile("fast");
    env.host.delay_pct = 0;
    env.setup(4, 4, 4, 1, 0);
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    foreach (env.vectors.vecs[id]) ids.push_back(id);
    if (ids.size() == 0 || ids.size() % 2 != 0) begin
      env.fail($sformatf("%0d vectors, expected pairs", ids.size()));
      return;
    end

    for (int i = 0; i < ids.size(); i += 2) begin
      bxb_tb_job pair[$];
      pair.push_back(env.make_job(ids[i], 0, env.vec(ids[i]).code_def));
      pair.push_back(env.make_job(ids[i+1], 0, env.vec(ids[i+1]).code_def));
      check(pair[0].vec.code_def == pair[1].vec.code_def && pair[0].nm == pair[1].nm,
            $sformatf("vectors %0d and %0d are not one code and nm", ids[i], ids[i+1]));
      run_jobs(pair);
      measure(pair[0], pair[1]);
    end
    env.check_quiet();
  endtask

  function void measure(bxb_tb_job first, bxb_tb_job second);
    bxb_tb_code code = first.code;
    longint     load;
    longint     decode;
    longint     interval;

    // Completion, status, decisions and messages are checked against the
    // model by the scoreboard; here only the timing events
    if (!first.done || !second.done) return;
    if (!first.frame_seen || !second.frame_seen || first.llr.reads_issued == 0 ||
        first.dec.writes_issued == 0) begin
      env.fail($sformatf("%s: a frame start, LLR read or decision write was not seen",
                         first.name()));
      return;
    end
    check(first.record.iterations == 10 && second.record.iterations == 10, $sformatf(
          "%s ran %0d and %0d iterations", first.name(), first.record.iterations,
          second.record.iterations));

    load     = longint'(first.start_cycle) - longint'(first.llr.first_read_cycle);
    decode   = longint'(first.dec.first_write_cycle) - longint'(first.start_cycle);
    interval = longint'(second.start_cycle) - longint'(first.start_cycle);
    if (load <= 0 || decode <= 0 || interval <= 0) begin
      env.fail($sformatf("%s: load %0d, decode %0d, interval %0d cycles out of order",
                         first.name(), load, decode, interval));
      return;
    end
    $display("%s: code %0d q %0d n %0d nm %0d load %0d decode %0d interval %0d", env.test_name,
             first.vec.code_def, code.q, code.n(), first.nm, load, decode, interval);

    // The reference code keeps its frame interval target
    if (code.q == 64 && code.z == 64 && code.n() == 384 && first.nm == 16) begin
      check(interval <= longint'(FRAME_INTERVAL_TARGET), $sformatf(
            "reference frame interval %0d cycles above %0d", interval, FRAME_INTERVAL_TARGET));
    end
  endfunction
endclass
