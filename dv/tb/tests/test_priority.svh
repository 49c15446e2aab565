// ============================================================================
// test_priority.svh : descriptor fetch order between the two rings
// ============================================================================

// Vectors 0 to 3 are reference frames at two fixed iterations, long enough
// that four jobs in flight hold back the rest of a ring.
//
// Fetch times are read handshakes and ring 0 work counts from the response
// of the write that made it fetchable. A ring 1 fetch chosen before that
// write was performed may still be issued after its response, but each
// such fetch holds one of the four places in flight. Between that response
// and the fetch of the ring 0 descriptor, ring 1 may therefore be fetched
// at most 4 - F times, F being the fetches issued minus the completions
// counted at the response.
class test_priority extends bxb_tb_test;
  localparam int unsigned IN_FLIGHT_MAX = 4;

  time         submit_time[int unsigned];
  time         ready_time[int unsigned];
  int unsigned bound_zero_checks;
  int unsigned ring0_checked;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function int unsigned ring_of(longint unsigned address);
    for (int r = 0; r < 2; r++) begin
      if (address >= env.ring_base[r] && address < env.ring_base[r] + 64'(64 << env.ring_log2[r]))
        return r;
    end
    return 2;
  endfunction

  function int unsigned in_flight_at(time moment);
    int unsigned fetched = 0;
    int unsigned completed = 0;
    foreach (env.mem.desc_read_time[i]) if (env.mem.desc_read_time[i] <= moment) fetched++;
    foreach (env.mem.cpl_ok_time[i]) if (env.mem.cpl_ok_time[i] <= moment) completed++;
    return fetched - completed;
  endfunction

  function int fetch_index(bxb_tb_job job);
    foreach (env.mem.desc_read_address[i]) begin
      if (env.mem.desc_read_address[i] == job.desc_address &&
          env.mem.desc_read_time[i] >= submit_time[job.id]) begin
        return i;
      end
    end
    return -1;
  endfunction

  task wait_in_flight(int unsigned count);
    int unsigned waited = 0;
    while (in_flight_at(
        $time
    ) < count && waited < 50000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(in_flight_at($time) >= count, $sformatf("fewer than %0d jobs ever in flight", count));
  endtask

  task submit(bxb_tb_job job, bit ring_enabled = 1);
    submit_time[job.id] = $time;
    env.submit(job);
    if (ring_enabled) ready_time[job.id] = $time;
  endtask

  // Every ring 0 job is fetched before more than 4 - F later ring 1 fetches
  function void check_ring0(bxb_tb_job job);
    int          index = fetch_index(job);
    int unsigned allowed;
    int unsigned ring1_fetches = 0;
    if (index < 0) begin
      env.fail({job.name(), ": no descriptor read seen"});
      return;
    end
    allowed = IN_FLIGHT_MAX - in_flight_at(ready_time[job.id]);
    for (int i = 0; i < index; i++) begin
      if (env.mem.desc_read_time[i] > ready_time[job.id] && ring_of(
              env.mem.desc_read_address[i]
          ) == 1) begin
        ring1_fetches++;
      end
    end
    ring0_checked++;
    if (allowed == 0) bound_zero_checks++;
    if (ring1_fetches > allowed) begin
      env.fail($sformatf(
               "%s: %0d ring 1 descriptors fetched while it waited, at most %0d allowed",
               job.name(),
               ring1_fetches,
               allowed
               ));
    end
  endfunction

  // Size writes in mid-traffic are refused and leave every index alone,
  // which the ring and counter checks at the end confirm. With both rings
  // stopped the jobs in flight can only fall, so one left at the end was in
  // flight during every refused write.
  task refuse_clears();
    bit [31:0] ring1_size = REG_RING_BASE + 32 + RING_SIZE;
    env.host.expect_slverr_write(ring1_size, env.ring_log2[1], "ring 1 size written while enabled");
    env.host.expect_slverr_write(REG_RING_BASE + RING_SIZE, env.ring_log2[0],
                                 "ring 0 size written while enabled");
    env.host.expect_slverr_write(REG_CQ_SIZE, env.cq_log2,
                                 "completion ring size written while enabled");
    env.enable_rings(2'b00);
    env.host.expect_slverr_write(ring1_size, env.ring_log2[1],
                                 "ring 1 size written with its jobs in flight");
    env.host.expect_slverr_write(REG_CQ_SIZE, env.cq_log2,
                                 "completion ring size written with jobs in flight");
    check(in_flight_at($time) > 0, "ring 1 drained during the refused size writes");
    env.enable_rings(2'b11);
  endtask

  function bxb_tb_job new_job(int unsigned ring);
    return env.make_job(env.rng.range(0, 3), ring, 0);
  endfunction

  virtual task run();
    bxb_tb_job   list    [$];
    bxb_tb_job   ring0   [$];
    int unsigned first;
    time         enabled;

    env.mem.set_profile("random");
    env.setup(3, 3, 4, 1, 0);
    env.program_code(0, 0);

    // both rings filled while stopped, then started by one write: every
    // ring 0 descriptor goes first
    env.enable_rings(2'b00);
    first = env.mem.desc_read_address.size();
    for (int i = 0; i < 3; i++) begin
      list.push_back(new_job(1));
      submit(list[$], 0);
    end
    for (int i = 0; i < 3; i++) begin
      list.push_back(new_job(0));
      submit(list[$], 0);
      ring0.push_back(list[$]);
    end
    env.wait_cycles(env.rng.range(10, 100));
    check(env.mem.desc_read_address.size() == first, "descriptor read with both rings stopped");
    env.enable_rings(2'b11);
    enabled = $time;
    foreach (ring0[i]) ready_time[ring0[i].id] = enabled;
    env.wait_jobs(list);
    for (int i = 0; i < 6; i++) begin
      int unsigned want = (i < 3) ? 0 : 1;
      if (first + i >= env.mem.desc_read_address.size()) begin
        env.fail("fewer than six descriptor reads after the start");
        break;
      end
      if (ring_of(env.mem.desc_read_address[first+i]) != want) begin
        env.fail($sformatf(
                 "descriptor read %0d after the start is from ring %0d, expected %0d",
                 i,
                 ring_of(
                     env.mem.desc_read_address[first+i]
                 ),
                 want
                 ));
      end
    end

    // ring 1 holds four jobs in flight and more waiting when ring 0 work
    // arrives
    for (int round = 0; round < 2; round++) begin
      list.delete();
      for (int i = 0; i < 6; i++) begin
        list.push_back(new_job(1));
        submit(list[$]);
      end
      wait_in_flight(IN_FLIGHT_MAX);
      if (round == 0) refuse_clears();
      env.wait_cycles(env.rng.range(0, 30));
      for (int i = 0; i < 2 + round; i++) begin
        list.push_back(new_job(0));
        submit(list[$]);
        ring0.push_back(list[$]);
      end
      env.wait_jobs(list);
    end

    // ring 0 stopped with work in it, then started while ring 1 fetches
    list.delete();
    env.enable_rings(2'b10);
    first = env.mem.desc_read_address.size();
    for (int i = 0; i < 3; i++) begin
      list.push_back(new_job(0));
      submit(list[$], 0);
      ring0.push_back(list[$]);
    end
    for (int i = 0; i < 6; i++) begin
      list.push_back(new_job(1));
      submit(list[$]);
    end
    wait_in_flight(IN_FLIGHT_MAX);
    for (int i = first; i < env.mem.desc_read_address.size(); i++) begin
      if (ring_of(env.mem.desc_read_address[i]) == 0) env.fail("ring 0 fetched while stopped");
    end
    env.enable_rings(2'b11);
    enabled = $time;
    for (int i = ring0.size() - 3; i < ring0.size(); i++) ready_time[ring0[i].id] = enabled;
    env.wait_jobs(list);

    foreach (ring0[i]) check_ring0(ring0[i]);
    $display("priority: %0d ring 0 jobs checked, %0d of them with no ring 1 fetch allowed",
             ring0_checked, bound_zero_checks);
    check(bound_zero_checks > 0, "ring 0 work never arrived with four jobs in flight");
    env.check_quiet();
  endtask
endclass
