// ============================================================================
// test_abort_bus_error.svh : abort of a job that also meets a bus error
// ============================================================================

// Vectors 0 and 1 decode gf16_z16_n64 in six iterations, vectors 2 and 3 are
// HARQ decodes of gf16_z32_n384 whose LLR and soft input buffers take six
// bursts each, vectors 4 and 5 encode gf16_z16_n64 and vector 6 encodes
// gf256_dense_z64_n512, whose information takes two bursts. Each case arms
// one SLVERR and holds a transfer so that the abort is performed before the
// error reaches the job, after it while the job still runs, or after the
// job has reported its result.
class test_abort_bus_error extends bxb_tb_test;
  typedef enum int {
    ERROR_LLR,
    ERROR_SOFT_IN,
    ERROR_DECISIONS,
    ERROR_INFORMATION,
    ERROR_CODEWORD,
    ERROR_KINDS
  } error_e;

  typedef enum int {
    ABORT_BEFORE,
    ABORT_DURING,
    ABORT_AFTER,
    ABORT_TIMES
  } when_e;

  localparam int unsigned WAIT_MAX = 40000;

  int unsigned reached;
  int unsigned count;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function string error_name(error_e kind);
    case (kind)
      ERROR_LLR:         return "LLR read";
      ERROR_SOFT_IN:     return "soft input read";
      ERROR_DECISIONS:   return "decision write";
      ERROR_INFORMATION: return "information read";
      default:           return "codeword write";
    endcase
  endfunction

  function string when_name(when_e when);
    case (when)
      ABORT_BEFORE: return "before";
      ABORT_DURING: return "during";
      default:      return "after";
    endcase
  endfunction

  // Outcome of the interface specification, section 9.5: the abort wins
  // while the job loads, decodes, reads its information or encodes, and is
  // ignored once the decode has finished, the codeword write has started or
  // the result has been reported
  function bxb_tb_expect_e outcome(error_e kind, when_e when);
    bit write_error = kind inside {ERROR_DECISIONS, ERROR_CODEWORD};
    if (when == ABORT_BEFORE || (when == ABORT_DURING && !write_error)) return EXPECT_ABORTED;
    case (kind)
      ERROR_LLR, ERROR_SOFT_IN: return EXPECT_READ_ERROR;
      ERROR_DECISIONS:          return EXPECT_DEC_WRITE_ERROR;
      ERROR_INFORMATION:        return EXPECT_INFO_READ_ERROR;
      default:                  return EXPECT_CW_WRITE_ERROR;
    endcase
  endfunction

  // Reached when the transfer or the decode that the case waits for is seen
  function bit ready(error_e kind, when_e when, bxb_tb_job job, bxb_tb_region region,
                     int unsigned records);
    if (when == ABORT_AFTER) return env.cq_region.writes_issued > records;
    if (kind == ERROR_DECISIONS && when == ABORT_BEFORE) begin
      return job.frame_seen && job.u_next >= job.vec.u_total / 4;
    end
    if (kind == ERROR_CODEWORD && when == ABORT_BEFORE) return job.info.reads_open() > 0;
    if (kind inside {ERROR_DECISIONS, ERROR_CODEWORD}) return region.writes_issued > 0;
    if (when == ABORT_BEFORE) return region.reads_open() > 0;
    return region.reads_done > 0 && region.reads_open() > 0;
  endfunction

  // The state at the abort: the error not yet returned, returned while the
  // job still reads or writes, or the result reported with its record held
  function bit held_state(error_e kind, when_e when, bxb_tb_job job, bxb_tb_region region,
                          int unsigned records);
    if (when == ABORT_AFTER) begin
      return env.cq_region.writes_issued > records && env.cq_region.writes_done == records;
    end
    if (kind == ERROR_DECISIONS && when == ABORT_BEFORE) begin
      return job.frame_seen && job.u_next < job.vec.u_total && region.writes_issued == 0;
    end
    if (kind == ERROR_CODEWORD && when == ABORT_BEFORE) begin
      return job.info.reads_done == 0 && region.writes_issued == 0;
    end
    if (kind inside {ERROR_DECISIONS, ERROR_CODEWORD}) begin
      return region.write_errors_given == 1 && region.writes_done == 0;
    end
    if (when == ABORT_BEFORE) return region.read_errors_given == 1 && region.reads_done == 0;
    return region.read_errors_given == 1 && region.reads_done > 0 && region.reads_open() > 0;
  endfunction

  task run_case(error_e kind, when_e when);
    bxb_tb_job    job;
    bxb_tb_job    behind;
    bxb_tb_job    list    [$];
    bxb_tb_region region;
    int unsigned  records;
    int unsigned  waited = 0;
    bit           read_error = kind inside {ERROR_LLR, ERROR_SOFT_IN, ERROR_INFORMATION};
    string        name = $sformatf("abort %s the %s error", when_name(when), error_name(kind));

    case (kind)
      ERROR_LLR, ERROR_SOFT_IN: job = env.make_job(2 + count % 2, 0, 1);
      ERROR_DECISIONS:          job = env.make_job(count % 2, 0, 0);
      ERROR_INFORMATION:        job = env.make_encode_job(6, 0, 2);
      default:                  job = env.make_encode_job(4 + count % 2, 0, 0);
    endcase
    case (kind)
      ERROR_LLR:         region = job.llr;
      ERROR_SOFT_IN:     region = job.soft_in;
      ERROR_DECISIONS:   region = job.dec;
      ERROR_INFORMATION: region = job.info;
      default:           region = job.cw;
    endcase
    behind = env.make_encode_job(5 - count % 2, 0, 0);
    count++;
    job.expect_kind = outcome(kind, when);
    if (read_error) region.read_errors = 1;
    else region.write_errors = 1;

    // Hold the transfer that the case waits on. The decode itself holds the
    // job for an abort before a decision write.
    if (when == ABORT_AFTER) begin
      env.cq_region.hold_writes = 1;
    end else if (kind == ERROR_CODEWORD && when == ABORT_BEFORE) begin
      job.info.hold_reads = 1;
    end else if (read_error) begin
      region.hold_reads = 1;
      region.hold_from  = (when == ABORT_DURING) ? 1 : 0;
    end else if (when == ABORT_DURING) begin
      region.hold_writes = 1;
    end

    records = env.cq_region.writes_issued;
    list.push_back(job);
    list.push_back(behind);
    env.submit(job);
    env.submit(behind);
    while (!ready(kind, when, job, region, records) && waited < WAIT_MAX) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(env.rng.range(1, 10));
    env.abort(job.ring, job.slot);
    if (held_state(kind, when, job, region, records)) begin
      reached++;
      $display("%s: %s reached at cycle %0d", env.test_name, name, env.cycle);
    end else begin
      env.fail({name, ": state at the abort not reached"});
    end
    env.wait_cycles(50);
    env.cq_region.hold_writes = 0;
    region.hold_reads         = 0;
    region.hold_writes        = 0;
    if (job.encode) job.info.hold_reads = 0;
    env.wait_jobs(list);

    // the armed error met its transfer, or the abort left no transfer for it
    if (read_error) begin
      check(region.read_errors_given == 1, {name, ": the read error never met a burst"});
    end else if (when == ABORT_BEFORE) begin
      check(region.writes_issued == 0, {name, ": write issued after the abort"});
    end else begin
      check(region.write_errors_given == 1, {name, ": the write error never met a burst"});
    end
    if (!job.encode && job.record.status == STATUS_ABORTED) begin
      check(!job.record.flags[2], {name, ": SOFT_OUT_FULL set"});
      check(job.dec.writes_issued == 0, {name, ": decision write"});
    end
    $display("%s: %s, status %0d, the job behind it status %0d", env.test_name, name,
             job.record.status, behind.record.status);
  endtask

  virtual task run();
    env.mem.set_profile("fast");
    env.setup();
    for (int d = 0; d < 3; d++) env.program_code(d, d);
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      for (int when = 0; when < ABORT_TIMES; when++) run_case(error_e'(kind), when_e'(when));
    end
    env.check_quiet();
    check(reached == ERROR_KINDS * ABORT_TIMES, $sformatf("%0d of %0d abort cases reached",
          reached, ERROR_KINDS * ABORT_TIMES));
  endtask
endclass
