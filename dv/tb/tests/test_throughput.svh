// ============================================================================
// test_throughput.svh : frame interval at ten fixed iterations
// ============================================================================

localparam int unsigned FRAME_INTERVAL_TARGET = 4500;

// Back-to-back reference frames with a fast memory. The interval is taken
// between completion record writes once the pipeline is full.
class test_throughput extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bxb_tb_job       list     [$];
    longint unsigned first;
    longint unsigned last;
    int unsigned     frames;
    real             interval;
    env.mem.set_profile("fast");
    env.host.delay_pct = 0;
    env.setup(4, 4, 4, 1, 0);
    env.program_code(0, 0);
    foreach (env.vectors.vecs[id]) list.push_back(env.make_job(id, 0, 0));
    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) begin
      check(list[i].record.iterations == 10, $sformatf(
            "%s ran %0d iterations", list[i].name(), list[i].record.iterations));
    end
    frames = env.mem.cpl_cycles.size();
    if (frames < 4) begin
      env.fail("fewer than four completions to measure the frame interval");
      return;
    end
    first    = env.mem.cpl_cycles[1];
    last     = env.mem.cpl_cycles[frames-1];
    interval = real'(last - first) / real'(frames - 2);
    $display(
        "%s: frame interval %0.1f cycles over %0d frames (target %0d), measured by make test-top_%s",
        env.test_name, interval, frames - 2, FRAME_INTERVAL_TARGET, env.test_name);
    check(interval <= real'(FRAME_INTERVAL_TARGET), $sformatf(
          "frame interval %0.1f cycles above %0d", interval, FRAME_INTERVAL_TARGET));
  endtask
endclass

// The same frames with symbol output at K = 16, against the same target
class test_sym_throughput extends test_throughput;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    super.run();
    foreach (env.sb.jobs[i]) begin
      check(env.sb.jobs[i].sym_out() && env.sb.jobs[i].sym_k == 16,
            {env.sb.jobs[i].name(), " without symbol output at K = 16"});
    end
  endtask
endclass
