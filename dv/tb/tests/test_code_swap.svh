// ============================================================================
// test_code_swap.svh : code table updates with jobs in flight
// ============================================================================

// Code definitions 0 and 1 take turns in entry 2, definitions 2 and 3 in
// entry 3. Vectors 4 * d to 4 * d + 3 belong to definition d.
class test_code_swap extends bxb_tb_test;
  bit held_seen;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  // Window data and commit are refused while the inactive slot is held
  task check_busy(int unsigned entry, bxb_tb_job holders[$]);
    bit [31:0] busy;
    bit        held;

    // a job that has not started decoding surely still holds its slot
    held = !holders[holders.size()-1].frame_seen;
    env.host.read_ok(REG_CT_BUSY, busy);
    if (held) begin
      held_seen = 1;
      check(busy[entry], $sformatf("CT_BUSY[%0d] clear while jobs hold the old slot", entry));
    end
    if (busy[entry]) begin
      env.host.write_ok(REG_CT_SEL, 32'(entry));
      env.host.expect_slverr_write(REG_CT_DATA, 0, "window of a busy code");
      env.host.expect_slverr_write(REG_CT_COMMIT, 32'(1 << entry), "commit of a busy code");
    end
  endtask

  task wait_validated(bxb_tb_job list[$]);
    foreach (list[i]) begin
      while (list[i].llr.reads_issued == 0 && !list[i].done) env.wait_cycles(1);
    end
  endtask

  virtual task run();
    bxb_tb_job old_two[$];
    bxb_tb_job list[$];
    bit [31:0] busy;
    int unsigned polls = 0;
    env.setup();
    env.program_code(2, 0);
    env.program_code(3, 2);

    // jobs on the first contents of both entries
    old_two.push_back(env.make_job(0, 0, 2));
    list.push_back(env.make_job(8, 0, 3));
    old_two.push_back(env.make_job(1, 1, 2));
    foreach (old_two[i]) list.push_back(old_two[i]);
    foreach (list[i]) env.submit(list[i]);
    wait_validated(list);

    // entry 2 takes definition 1 while its old jobs run
    env.host.write_window(2, env.vectors.codes[1]);
    env.host.commit(16'h0004, 16'h0004);
    check_busy(2, old_two);
    list.push_back(env.make_job(4, 0, 2));
    list.push_back(env.make_job(9, 1, 3));
    env.submit(list[$]);
    env.submit(list[$-1]);

    // entry 3 then takes definition 3; entry 2 must keep definition 1
    wait_validated(list);
    env.host.write_window(3, env.vectors.codes[3]);
    env.host.commit(16'h0008, 16'h0008);
    for (int i = 0; i < 2; i++) begin
      list.push_back(env.make_job(5 + i, i, 2));
      list.push_back(env.make_job(12 + i, 1 - i, 3));
    end
    for (int i = 4; i > 0; i--) env.submit(list[list.size()-i]);
    env.wait_jobs(list);

    // every hold released
    do begin
      env.host.read_ok(REG_CT_BUSY, busy);
      polls++;
    end while (busy[15:0] != 0 && polls < 100);
    check(busy[15:0] == 0, $sformatf("CT_BUSY %h with no job in flight", busy[15:0]));
    env.host.expect_read(REG_CT_ACTIVE, 32'h0000, 32'h000c);
    check(held_seen, "no job still held the old slot when CT_BUSY was read");
    if (held_seen) plan_hit[COV_CT_HELD] = 1'b1;
    env.check_quiet();
  endtask
endclass
