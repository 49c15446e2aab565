// ============================================================================
// test_sym_abort.svh : flagged jobs ended in every stage, then two more
// ============================================================================

// Vectors 0 to 3 are flagged GF(16) frames at N = 64 that decode six
// iterations, 4 to 7 the same code without the flag, and 8 a flagged frame
// of N = 576 at nm 32 and one iteration, whose soft pass is the longest.
// Each case ends a flagged job A in one way and submits a flagged job B and
// a job C without the flag right behind it, so C would load into A's half.
// All three must complete with their expected outcome.
class test_sym_abort extends bxb_tb_test;
  localparam int unsigned WAIT_MAX = 40000;
  localparam int unsigned LARGE = 8;

  int unsigned reached;
  int unsigned cases;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function bxb_tb_job flagged_job(int unsigned ring);
    return env.make_job(env.rng.range(0, 3), ring, 0);
  endfunction

  function bxb_tb_job plain_job(int unsigned ring);
    return env.make_job(env.rng.range(4, 7), ring, 0);
  endfunction

  task wait_until_open(bxb_tb_region region, output bit ok);
    ok = region.reads_open() > 0;
    for (int unsigned waited = 0; !ok && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ok = region.reads_open() > 0;
    end
  endtask

  function void case_done(string name, bit condition);
    cases++;
    check(condition, {name, ": abort timing not reached"});
    if (condition) begin
      reached++;
      $display("%s: case %s reached at cycle %0d", env.test_name, name, env.cycle);
    end
  endfunction

  // B and C right behind A, then all three to the end
  task follow(bxb_tb_job a, string name);
    bxb_tb_job list[$];
    list.push_back(a);
    list.push_back(flagged_job(a.ring));
    list.push_back(plain_job(a.ring));
    env.submit(list[1]);
    env.submit(list[2]);
    env.wait_jobs(list, 200000);
    foreach (list[i]) begin
      check(list[i].done, $sformatf("%s: %s never completed", name, list[i].name()));
    end
    check(list[1].mismatches == 0 && list[2].mismatches == 0,
          $sformatf("%s: a job behind the case did not match the model", name));
  endtask

  // A never fetched: ring 1 stopped, its slot aborted
  task queued();
    bxb_tb_job a;
    env.enable_rings(2'b01);
    a = flagged_job(1);
    a.expect_kind = EXPECT_ABORTED;
    env.submit(a);
    env.abort(1, a.slot);
    case_done("queued", !a.fetched);
    env.enable_rings(2'b11);
    follow(a, "queued");
    check(a.llr.reads_issued == 0, "queued: LLR read for a job aborted before its fetch");
  endtask

  // A read and validated while the job ahead of it holds the load stage
  task offered();
    bxb_tb_job ahead;
    bxb_tb_job a;
    bxb_tb_job list[$];
    bit ok;
    ahead = plain_job(0);
    ahead.llr.hold_reads = 1;
    a = flagged_job(0);
    a.expect_kind = EXPECT_ABORTED;
    env.submit(ahead);
    wait_until_open(ahead.llr, ok);
    env.submit(a);
    ok = a.fetched && env.ring_region[0].reads_open() == 0;
    for (int unsigned waited = 0; !ok && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ok = a.fetched && env.ring_region[0].reads_open() == 0;
    end
    env.wait_cycles(200);
    env.abort(0, a.slot);
    case_done("offered", a.llr.reads_issued == 0 && ahead.llr.reads_open() > 0);
    env.wait_cycles(100);
    ahead.llr.hold_reads = 0;
    list.push_back(ahead);
    env.wait_jobs(list);
    follow(a, "offered");
    check(a.llr.reads_issued == 0, "offered: LLR read after the abort");
  endtask

  // A aborted with its LLR bursts outstanding and held
  task loading();
    bxb_tb_job a = flagged_job(0);
    bit ok;
    a.expect_kind = EXPECT_ABORTED;
    a.llr.hold_reads = 1;
    env.submit(a);
    wait_until_open(a.llr, ok);
    env.wait_cycles(env.rng.range(1, 40));
    env.abort(0, a.slot);
    case_done("loading", ok && a.llr.reads_open() > 0);
    env.wait_cycles(env.rng.range(20, 200));
    a.llr.hold_reads = 0;
    follow(a, "loading");
  endtask

  // A aborted in its third iteration
  task decoding();
    bxb_tb_job a = flagged_job(1);
    int unsigned target;
    a.expect_kind = EXPECT_ABORTED;
    env.submit(a);
    target = 2 * a.vec.u_total / a.vec.iterations + 10;
    for (int unsigned waited = 0; a.u_next < target && !a.done && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
    end
    env.abort(1, a.slot);
    case_done("decoding", a.frame_seen && a.u_next < a.vec.u_total && !a.done);
    follow(a, "decoding");
  endtask

  // A aborted as soon as the last check message of its only iteration has
  // been written. The abort lands between the stop and the soft pass, which
  // is then skipped, so no soft-pass message may be seen.
  task before_soft_pass();
    bxb_tb_job a = env.make_job(LARGE, 0, 1);
    bit ok;
    a.expect_kind = EXPECT_ABORTED_OR_MODEL;
    env.host.delay_pct = 0;
    env.submit(a);
    ok = 0;
    for (int unsigned waited = 0; !ok && !a.done && waited < 4 * WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      ok = a.frame_seen && a.v_group >= env.sb.v_groups(a.vec);
    end
    env.abort(0, a.slot);
    env.host.delay_pct = 30;
    follow(a, "before_soft_pass");
    case_done("before_soft_pass", ok && a.record.status == STATUS_ABORTED && a.soft_messages == 0);
    $display("%s: abort before the soft pass: %0d soft-pass messages seen, status %0d",
             env.test_name, a.soft_messages, a.record.status);
  endtask

  // A aborted once its first soft-pass message has been seen. ABORTED then
  // shows that the abort was taken before the soft pass ended, because a
  // later one meets the readout and is ignored.
  task soft_pass();
    bxb_tb_job a = env.make_job(LARGE, 0, 1);
    int unsigned seen;
    a.expect_kind = EXPECT_ABORTED_OR_MODEL;
    env.host.delay_pct = 0;
    env.submit(a);
    for (int unsigned waited = 0; a.soft_messages == 0 && !a.done && waited < 4 * WAIT_MAX;
         waited++) begin
      env.wait_cycles(1);
    end
    seen = a.soft_messages;
    env.abort(0, a.slot);
    env.host.delay_pct = 30;
    follow(a, "soft_pass");
    case_done("soft_pass", seen > 0 && a.record.status == STATUS_ABORTED);
    $display("%s: abort in the soft pass: %0d soft-pass messages seen at the abort and %0d in all, status %0d",
             env.test_name, seen, a.soft_messages, a.record.status);
  endtask

  // A's symbol output under way, its responses held: the abort is ignored
  task readout();
    bxb_tb_job a = flagged_job(1);
    bit issued;
    a.sym.hold_writes = 1;
    env.submit(a);
    issued = 0;
    for (int unsigned waited = 0; !issued && waited < WAIT_MAX; waited++) begin
      env.wait_cycles(1);
      issued = a.sym.writes_issued > 0;
    end
    env.wait_cycles(env.rng.range(1, 20));
    env.abort(1, a.slot);
    case_done("readout", issued && !a.done);
    env.wait_cycles(50);
    a.sym.hold_writes = 0;
    follow(a, "readout");
  endtask

  task read_error();
    bxb_tb_job a = flagged_job(0);
    a.llr.read_errors = 1;
    a.expect_kind = EXPECT_READ_ERROR;
    env.submit(a);
    follow(a, "llr_read_error");
    case_done("llr_read_error", a.llr.read_errors_given > 0);
  endtask

  task decision_error();
    bxb_tb_job a = flagged_job(1);
    a.dec.write_errors = 1;
    a.expect_kind = EXPECT_DEC_WRITE_ERROR;
    env.submit(a);
    follow(a, "decision_write_error");
    case_done("decision_write_error", a.dec.write_errors_given > 0);
  endtask

  task symbol_error();
    bxb_tb_job a = flagged_job(0);
    a.sym.write_errors = 1;
    a.expect_kind = EXPECT_SYM_WRITE_ERROR;
    env.submit(a);
    follow(a, "symbol_write_error");
    case_done("symbol_write_error", a.sym.write_errors_given > 0);
  endtask

  virtual task run();
    env.mem.set_profile("random");
    env.setup();
    env.program_code(0, 0);
    env.program_code(1, 1);
    queued();
    offered();
    loading();
    decoding();
    before_soft_pass();
    soft_pass();
    readout();
    read_error();
    decision_error();
    symbol_error();
    env.check_quiet();
    $display("%s: %0d of %0d cases reached", env.test_name, reached, cases);
  endtask
endclass
