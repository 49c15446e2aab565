// ============================================================================
// test_bus_errors.svh : SLVERR on every transfer kind, refused accesses
// ============================================================================

// Vectors 0 to 9 are plain reference frames, 10 and 11 combine HARQ input
// and output.
class test_bus_errors extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  task refused_accesses();
    bit [31:0] value;
    env.host.expect_slverr_read('h054, "gap after ring 1");
    env.host.expect_slverr_write('h054, 1, "gap after ring 1");
    env.host.expect_slverr_read('h200, "above the offset tables");
    env.host.expect_slverr_write(REG_ID, 0, "read-only register");
    env.host.expect_slverr_write(REG_CT_ACTIVE, 0, "read-only register");
    env.host.expect_slverr_write(REG_IRQ_TIMER, 5, "partial strobes", 4'h3);
    env.host.expect_slverr_write(REG_RING_BASE + RING_SIZE, 9, "ring LOG2 above 8");
    env.host.expect_slverr_write(REG_CQ_SIZE, 12, "completion LOG2 above 8");
    env.host.expect_slverr_write(REG_RING_BASE + RING_BASE_LO, 0, "ring base while enabled");
    env.host.expect_slverr_write(REG_CQ_BASE_HI, 0, "completion base while a ring is enabled");
    env.host.write_ok(REG_CT_SEL, 32'h6100);
    env.host.expect_slverr_read(REG_CT_DATA, "window word 97");
    env.host.expect_read(REG_IRQ_TIMER, 300);
    env.host.read_ok(REG_ABORT, value);
    check(value == 0, "ABORT does not read 0");
  endtask

  virtual task run();
    bxb_tb_job list[$];
    bxb_tb_job job;
    bit [31:0] status;
    int unsigned polls;

    env.mem.set_profile("slow");
    env.setup();
    env.program_code(0, 0);
    refused_accesses();

    // data errors and invalid jobs, all in flight together
    list.push_back(env.make_job(0, 0, 0));
    job = env.make_job(1, 1, 0);
    job.llr.read_errors = 1;
    job.expect_kind = EXPECT_READ_ERROR;
    list.push_back(job);
    job = env.make_job(10, 0, 0);
    job.soft_in.read_errors = 1;
    job.expect_kind = EXPECT_READ_ERROR;
    list.push_back(job);
    job = env.make_job(2, 0, 0);
    job.dec.write_errors = 1;
    job.expect_kind = EXPECT_DEC_WRITE_ERROR;
    list.push_back(job);
    job = env.make_job(11, 1, 0);
    job.soft_out.write_errors = 1;
    job.expect_kind = EXPECT_SOFT_WRITE_ERROR;
    list.push_back(job);
    job = env.make_job(3, 0, 0);
    job.nm = 3;
    job.expect_kind = EXPECT_INVALID_DESC;
    list.push_back(job);
    job = env.make_job(4, 1, 9);
    job.expect_kind = EXPECT_INVALID_CODE;
    list.push_back(job);
    job = env.make_job(5, 0, 0);
    job.llr_len += 16;
    job.expect_kind = EXPECT_INVALID_DESC;
    list.push_back(job);
    job = env.make_job(6, 1, 0);
    job.type_field = 1;
    job.expect_kind = EXPECT_INVALID_DESC;
    list.push_back(job);
    run_jobs(list);
    foreach (list[i]) begin
      if (list[i].llr.read_errors + list[i].dec.write_errors != 0 ||
          (list[i].soft_in != null && list[i].soft_in.read_errors != 0) ||
          (list[i].soft_out != null && list[i].soft_out.write_errors != 0)) begin
        env.fail({list[i].name(), ": injected error never met a transfer"});
      end
    end
    if (env.error_count() == 0) plan_hit[COV_SLVERR_MET] = 1'b1;

    // descriptor read error with nothing else in flight
    env.mem.set_profile("random");
    list.delete();
    env.ring_region[0].read_errors = 1;
    job = env.make_job(7, 0, 0);
    job.expect_kind = EXPECT_DESC_ERROR;
    list.push_back(job);
    run_jobs(list);
    list.delete();
    list.push_back(env.make_job(8, 0, 0));
    run_jobs(list);
    env.check_quiet();

    // completion record write error halts the completion ring
    env.service_poll = 1;
    env.irq_status_seen = 0;
    env.cq_region.write_errors = 1;
    job = env.make_job(9, 0, 0);
    job.expect_kind = EXPECT_LOST;
    env.submit(job);
    polls = 0;
    do begin
      env.wait_cycles(100);
      env.host.read_ok(REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 4000);
    check(status[0], "STATUS.GLOBAL_ERR not set after a failed completion write");
    env.wait_cycles(2000);
    check(env.irq_status_seen[1], "IRQ_STATUS.ERR never seen");
    check(!job.done, "record of the failed completion write reached the host");
    env.host.expect_read(REG_CQ_PROD, env.cq_cons);
    env.host.expect_read(
        REG_RING_BASE + RING_CONS,
        (env.ring_prod[0] + (1 << env.ring_log2[0]) - 1) % (1 << env.ring_log2[0]));
    env.host.expect_read(REG_CNT_DONE, env.sb.records);

    // recovery after reset
    env.reset_device(4);
    env.service_poll = 0;
    env.setup();
    env.program_code(0, 0);
    list.delete();
    list.push_back(env.make_job(0, 1, 0));
    run_jobs(list);
    env.check_quiet();
  endtask
endclass
