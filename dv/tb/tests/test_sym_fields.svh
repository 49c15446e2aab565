// ============================================================================
// test_sym_fields.svh : validation of the symbol output fields
// ============================================================================

localparam bit [31:0] VERSION_SYM_OUT = 32'h0001_0002;

// Vectors 0 to 3 are GF(16) at nm 8 and K 8, vector 4 at nm = q = 16 and
// K 16. Entry 0 holds the code and entry 9 is never programmed.
class test_sym_fields extends bxb_tb_test;
  localparam int unsigned UNPROGRAMMED = 9;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function bxb_tb_job flagged(int unsigned id, int unsigned k, bxb_tb_expect_e expect_kind,
                              int unsigned entry = 0);
    bxb_tb_job job = env.make_job(id, env.rng.range(0, 1), entry);
    job.sym_k       = k;
    job.expect_kind = expect_kind;
    return job;
  endfunction

  virtual task run();
    bxb_tb_job list[$];
    bxb_tb_job job;
    env.mem.set_profile("random");
    env.setup();
    env.program_code(0, 0);
    env.host.expect_read(REG_VERSION, VERSION_SYM_OUT);

    // valid: K = nm, K = 1, K = nm = q with junk in the reserved bytes
    list.push_back(flagged(0, 8, EXPECT_MODEL));
    job = env.make_job(1, 0, 0);
    env.set_sym(job, 1);
    list.push_back(job);
    job = flagged(4, 16, EXPECT_MODEL);
    job.reserved_junk = 1;
    list.push_back(job);

    // step 1: misaligned address, K of 0 and of 33
    for (int unsigned offset = 1; offset < 16; offset += 7) begin
      job = flagged(1, 8, EXPECT_INVALID_DESC);
      job.sym_address = job.sym.base + 64'(offset);
      list.push_back(job);
    end
    list.push_back(flagged(2, 0, EXPECT_INVALID_DESC));
    list.push_back(flagged(3, 33, EXPECT_INVALID_DESC));
    list.push_back(flagged(3, 255, EXPECT_INVALID_DESC));

    // step 3: K above nm, below the limit of step 1
    list.push_back(flagged(0, 9, EXPECT_INVALID_DESC));
    list.push_back(flagged(4, 17, EXPECT_INVALID_DESC));
    list.push_back(flagged(4, 32, EXPECT_INVALID_DESC));

    // step 1 is decided before the code, step 3 after it
    list.push_back(flagged(1, 0, EXPECT_INVALID_DESC, UNPROGRAMMED));
    job = flagged(2, 8, EXPECT_INVALID_DESC, UNPROGRAMMED);
    job.sym_address = job.sym.base + 64'd4;
    list.push_back(job);
    list.push_back(flagged(3, 9, EXPECT_INVALID_CODE, UNPROGRAMMED));

    // without the flag, K and the address are ignored and the buffer is left
    // alone
    job = env.make_job(2, 1, 0);
    env.drop_sym(job);
    job.sym_k       = 0;
    job.sym_address = job.sym.base + 64'd8;
    list.push_back(job);
    job = env.make_job(3, 0, 0);
    env.drop_sym(job);
    job.sym_k = 40;
    list.push_back(job);

    run_jobs(list);
    env.check_quiet();
    foreach (list[i]) begin
      check(list[i].sym != null, {list[i].name(), " has no symbol output buffer"});
    end
  endtask
endclass
