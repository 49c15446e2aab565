// ============================================================================
// test_abort_enc.svh : encode abort swept over the life of a job
// ============================================================================

// A group is one doorbell on ring 0 for the jobs ahead, the aborted job and
// one job behind it. The memory answers in fixed time and the host writes
// without gaps, so a group repeats its cycles from the doorbell, and each
// group of a sweep aims its abort one cycle later than the group before.
// An offset is the cycle in which the job table compares the abort, counted
// from the doorbell's write edge.
class test_abort_enc extends bxb_tb_test;
  typedef enum int {
    STAGE_RING,
    STAGE_FETCH,
    STAGE_VALIDATION,
    STAGE_OFFERED,
    STAGE_TAKE,
    STAGE_READ,
    STAGE_PASS1,
    STAGE_ENCODE,
    STAGE_OUTPUT,
    STAGE_RESULT,
    STAGE_DONE,
    STAGE_NONE
  } stage_e;

  // Cycles of one group, absolute, -1 where the event did not occur
  typedef struct {
    longint bell;
    longint fetch;
    longint offer;
    longint take;
    longint read_end;
    longint write;
    longint written;
    longint record;
  } timeline_t;

  localparam int unsigned AHEAD = 4;
  localparam int unsigned WAIT_MAX = 20000;

  longint unsigned write_edge    [bit [31:0]];
  int unsigned     hits          [STAGE_NONE+1];
  int unsigned     host_latency;
  int unsigned     release_after;
  int unsigned     pass1_cycles;
  int unsigned     groups;
  int unsigned     next_vector;
  stage_e          stage;
  timeline_t       line;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function string stage_name(stage_e value);
    case (value)
      STAGE_RING:       return "ring";
      STAGE_FETCH:      return "descriptor fetch";
      STAGE_VALIDATION: return "descriptor read or validation";
      STAGE_OFFERED:    return "offered";
      STAGE_TAKE:       return "take";
      STAGE_READ:       return "information read";
      STAGE_PASS1:      return "pass 1";
      STAGE_ENCODE:     return "solve";
      STAGE_OUTPUT:     return "codeword write";
      STAGE_RESULT:     return "result";
      STAGE_DONE:       return "after completion";
      default:          return "no abort";
    endcase
  endfunction

  // The write edge of every AXI4-Lite write, by register. The job table
  // compares an abort one cycle after its write edge.
  task watch_writes();
    bit previous = 0;
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.bvalid === 1'b1 && !previous) begin
        write_edge[env.vif.awaddr] = env.cycle;
        if (env.vif.awaddr == REG_ABORT) env.enc.compare_cycle = env.cycle + 1;
      end
      previous = (env.vif.bvalid === 1'b1);
    end
  endtask

  // Stage table of the encoder: every information block costs G = Z/16
  // cycles, one more for a shift off a beat when G > 1, and pass 1 adds 8
  function int unsigned pass1_length(bxb_tb_code code);
    int unsigned beats = code.z / 16;
    int unsigned length = 8;
    for (int unsigned b = 0; b < code.blocks(); b++) begin
      if (code.block_col[b] >= code.nb - code.mb) continue;
      length += beats + ((beats > 1 && code.block_shift[b] % 16 != 0) ? 1 : 0);
    end
    return length;
  endfunction

  function bxb_tb_job next_job();
    bxb_tb_job job = env.make_encode_job(next_vector, 0, 0);
    next_vector = (next_vector + 1) % env.vectors.vecs.size();
    return job;
  endfunction

  task release_reads(bxb_tb_job held[$], bxb_tb_job target, longint unsigned bell);
    int unsigned waited = 0;
    if (release_after > 0) begin
      while (env.cycle < bell + release_after) env.wait_cycles(1);
    end else begin
      while (!(target.fetched && env.enc.offer_cycle.exists(target.seq)) && waited < WAIT_MAX) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(6);
      release_after = 32'(env.cycle - bell);
    end
    foreach (held[i]) held[i].info.hold_reads = 0;
  endtask

  function longint cycle_of(longint unsigned values[$], int unsigned index);
    return (index < values.size()) ? longint'(values[index]) : -1;
  endfunction

  function stage_e stage_at(longint unsigned edge_cycle);
    longint compare = longint'(edge_cycle) + 1;
    longint engine = longint'(edge_cycle) + 3;
    if (line.fetch < 0 || line.fetch > compare) return STAGE_RING;
    if (line.fetch == compare) return STAGE_FETCH;
    if (line.offer < 0 || line.offer > compare) return STAGE_VALIDATION;
    if (line.take < 0 || line.take > compare) return STAGE_OFFERED;
    if (line.take == compare) return STAGE_TAKE;
    if (line.read_end < 0 || line.read_end >= engine) return STAGE_READ;
    if (engine <= line.read_end + longint'(pass1_cycles)) return STAGE_PASS1;
    if (line.write < 0 || line.write > engine) return STAGE_ENCODE;
    if (line.written < 0 || line.written >= engine) return STAGE_OUTPUT;
    if (line.record < 0 || line.record >= longint'(edge_cycle)) return STAGE_RESULT;
    return STAGE_DONE;
  endfunction

  // ==========================================================================
  // One group
  // ==========================================================================
  // offset < 0 runs the group without an abort
  task run_group(int unsigned ahead, bit hold, int offset);
    bxb_tb_job       list          [$];
    bxb_tb_job       held          [$];
    bxb_tb_job       target;
    bxb_tb_job       job;
    int unsigned     reads_before   = env.ring_region[0].read_cycles.size();
    int unsigned     records_before = env.cq_region.write_done_cycles.size();
    longint unsigned start;
    longint unsigned bell;
    longint unsigned abort_edge;
    longint          call;
    int unsigned     waited;
    string           where;

    for (int unsigned i = 0; i < ahead; i++) begin
      job = next_job();
      if (hold && i > 0) begin
        job.info.hold_reads = 1;
        held.push_back(job);
      end
      list.push_back(job);
    end
    target = next_job();
    if (offset >= 0) target.expect_kind = EXPECT_ABORTED_OR_MODEL;
    list.push_back(target);
    list.push_back(next_job());
    foreach (list[i]) env.submit(list[i], 0);

    start = env.cycle;
    env.doorbell(0);
    bell = write_edge[REG_RING_BASE+RING_PROD];
    if (host_latency == 0) host_latency = 32'(bell - start);
    if (hold) begin
      fork
        automatic bxb_tb_job waiting[$] = held;
        automatic bxb_tb_job named = target;
        automatic longint unsigned doorbell_edge = bell;
        release_reads(waiting, named, doorbell_edge);
      join_none
    end

    // The abort write takes as long as the doorbell write did
    if (offset >= 0) begin
      call = longint'(bell) + offset - 1 - longint'(host_latency);
      while (longint'(env.cycle) < call) env.wait_cycles(1);
      env.abort(0, target.slot);
      abort_edge = write_edge[REG_ABORT];
    end

    // Records are collected here, so that no other host access delays an
    // abort
    waited = 0;
    while (env.cq_region.write_done_cycles.size() < records_before + list.size() &&
           waited < WAIT_MAX) begin
      env.wait_cycles(1);
      waited++;
    end
    env.collect();
    env.wait_jobs(list, 1000);
    groups++;

    line.bell     = longint'(bell);
    line.fetch    = cycle_of(env.ring_region[0].read_cycles, reads_before + ahead);
    line.offer    = env.enc.offer_cycle.exists(target.seq) ? env.enc.offer_cycle[target.seq] : -1;
    line.take     = env.enc.take_cycle.exists(target.seq) ? env.enc.take_cycle[target.seq] : -1;
    line.read_end = env.enc.read_end_cycle.exists(target.info.base) ?
        env.enc.read_end_cycle[target.info.base] : -1;
    line.write    = env.enc.write_cycle.exists(target.cw.base) ? env.enc.write_cycle[target.cw.base] : -1;
    line.written  = cycle_of(target.cw.write_done_cycles, target.cw.write_done_cycles.size() - 1);
    line.record   = cycle_of(env.cq_region.write_done_cycles, records_before + ahead);
    foreach (list[i]) if (list[i].fetched) env.enc.forget(list[i].seq);
    if (offset < 0) begin
      stage = STAGE_NONE;
      $display("%s: %0d ahead, doorbell at cycle %0d, then fetch %0d, offer %0d, take %0d, read end %0d, write %0d, written %0d, record %0d",
               env.test_name, ahead, bell, line.fetch - line.bell, line.offer - line.bell,
               line.take - line.bell, line.read_end - line.bell, line.write - line.bell,
               line.written - line.bell, line.record - line.bell);
      return;
    end

    stage = stage_at(abort_edge);
    hits[stage]++;
    where = $sformatf("%s, offset %0d, write edge %0d cycles after the doorbell, stage %s",
                      target.name(), offset, abort_edge - bell, stage_name(stage));
    $display("%s: %s, %s, status %0d, %0d information bursts", env.test_name, where,
             (line.take < 0) ? "not taken" : $sformatf("taken %0d cycles after the doorbell",
             line.take - line.bell), target.record.status, target.info.reads_issued);

    // Before the take the job never reaches the encoder
    if (line.take < 0 || line.take > longint'(abort_edge)) begin
      check(target.record.status == STATUS_ABORTED,
            $sformatf("%s: status %0d, expected ABORTED", where, target.record.status));
      check(target.info.reads_issued == 0,
            $sformatf("%s: information buffer read at cycle %0d, %0d cycles after the write edge",
                      where, target.info.first_read_cycle,
                      longint'(target.info.first_read_cycle) - longint'(abort_edge)));
    end else begin
      // The encoder receives the abort three cycles after the write edge.
      // Its write command follows its output stage by up to two cycles.
      if (line.write >= 0 && line.write <= longint'(abort_edge) + 3) begin
        check(target.record.status == STATUS_OK, $sformatf(
              "%s: status %0d with the codeword write started, expected its own status", where,
              target.record.status));
      end
      if (target.record.status == STATUS_OK && line.write > longint'(abort_edge) + 5) begin
        env.fail($sformatf("%s: completed OK, its codeword write command came %0d cycles after the abort reached the encoder",
                           where, line.write - longint'(abort_edge) - 3));
      end
    end
  endtask

  // ==========================================================================
  // Sweeps
  // ==========================================================================
  task sweep(int unsigned ahead, bit hold, int first, int last, int step = 1);
    if (step < 1) step = 1;
    for (int offset = first; offset <= last; offset += step) run_group(ahead, hold, offset);
  endtask

  // Groups around an offset until the stage is met, because the host's order
  // of address and data can move a write edge by one cycle
  task aim(int unsigned ahead, bit hold, int offset, stage_e wanted);
    int tries[6] = '{0, 1, -1, 2, -2, 0};
    foreach (tries[i]) begin
      if (hits[wanted] > 0) break;
      run_group(ahead, hold, offset + tries[i]);
    end
  endtask

  virtual task run();
    timeline_t queued;
    timeline_t alone;
    int        fetch;
    int        offer;
    int        take;
    int        read;
    int        write;
    int        done;
    env.mem.set_profile("fixed");
    env.host.delay_pct = 0;
    env.setup(4, 4, 3, 1, 0);
    env.host.write_ok(REG_IRQ_ENABLE, 0);
    env.program_code(0, 0);
    pass1_cycles = pass1_length(env.vectors.codes[0]);
    fork
      watch_writes();
    join_none

    // Four jobs ahead hold every place in flight, and the information reads
    // of three of them hold every encoder set, so the job waits in the ring
    // and then stays offered until the reads are released
    run_group(AHEAD, 1, -1);
    queued = line;
    fetch  = int'(queued.fetch - queued.bell);
    offer  = int'(queued.offer - queued.bell);
    take   = int'(queued.take - queued.bell);
    sweep(AHEAD, 1, 8, fetch - 8, 48);
    sweep(AHEAD, 1, fetch - 1, fetch + 1);
    sweep(AHEAD, 1, offer - 1, offer + 1);
    sweep(AHEAD, 1, (offer + take) / 2, (offer + take) / 2);
    sweep(AHEAD, 1, take - 2, take + 1);
    aim(AHEAD, 1, fetch, STAGE_FETCH);
    aim(AHEAD, 1, take, STAGE_TAKE);

    // Alone, the job is offered and taken in one cycle and runs every
    // encoder stage in turn. The encoder meets the abort two cycles after
    // the job table, so its stages are aimed two cycles early.
    run_group(0, 0, -1);
    alone = line;
    take  = int'(alone.take - alone.bell);
    read  = int'(alone.read_end - alone.bell) - 2;
    write = int'(alone.write - alone.bell) - 2;
    done  = int'(alone.record - alone.bell);
    sweep(0, 0, take - 1, take + 1);
    sweep(0, 0, read - 4, read, 2);
    sweep(0, 0, read + 2, read + int'(pass1_cycles), 5);
    sweep(0, 0, read + int'(pass1_cycles) + 4, write - 4, 16);
    sweep(0, 0, write - 2, write + 2);
    sweep(0, 0, int'(alone.written - alone.bell), done + 4, 4);
    aim(0, 0, take, STAGE_TAKE);

    env.check_quiet();
    $display("%s: %0d groups, %0d encoder takes, %0d in the cycle of an abort compare", env.test_name,
             groups, env.enc.takes, env.enc.takes_at_compare);
    for (int s = 0; s < STAGE_NONE; s++) begin
      $display("%s: %0d aborts in stage %s", env.test_name, hits[s], stage_name(stage_e'(s)));
    end
    foreach (hits[s]) begin
      if (s inside {STAGE_VALIDATION, STAGE_ENCODE, STAGE_RESULT, STAGE_NONE}) continue;
      check(hits[s] > 0, {"no abort in stage ", stage_name(stage_e'(s))});
    end
    check(env.enc.takes_at_compare > 0, "no encoder take in the cycle of an abort compare");
  endtask
endclass
