// ============================================================================
// test_random.svh : seeded random mix of jobs, faults, aborts and code swaps
// ============================================================================

// Vectors 0 to 15 are directed corners (nm = q at GF(16), limits 1 and 32,
// CRC failure, limit failures, early stop, a fully shortened block column,
// HARQ input and output, Z = 48, dc = 8, N = 576, and two min-max frames),
// then a drawn pool over the eight test codes with min-max mode drawn per
// frame, then two encode vectors of each of the ten codes.
// Definition d sits in entry d, and definitions 8 and 9 (encode only, not
// encodable) sit in entries 12 and 13. Entries 8 to 11 hold drawn encodable
// definitions and are rewritten while jobs run. Entry 15 is never
// programmed.
class test_random extends bxb_tb_test;
  localparam int unsigned DIRECTED = 16;
  localparam int unsigned DEFINITIONS = 8;
  localparam int unsigned ENCODE_ONLY = 2;
  localparam int unsigned ENCODE_ONLY_ENTRY = 12;
  localparam int unsigned SWAP_FIRST = 8;
  localparam int unsigned SWAP_LAST = 11;
  localparam int unsigned UNPROGRAMMED = 15;

  typedef enum int {
    MIX_NORMAL,
    MIX_ABORT_LOADING,
    MIX_ABORT_ANYWHERE,
    MIX_LLR_READ_ERROR,
    MIX_SOFT_READ_ERROR,
    MIX_DEC_WRITE_ERROR,
    MIX_SOFT_WRITE_ERROR,
    MIX_DESC_READ_ERROR,
    MIX_INVALID_DESC,
    MIX_INVALID_CODE,
    MIX_ENCODE,
    MIX_ENC_ABORT_READING,
    MIX_ENC_ABORT_ANYWHERE,
    MIX_ENC_INFO_ERROR,
    MIX_ENC_CW_ERROR,
    MIX_KINDS
  } mix_e;

  int          entry_def          [16];
  bit          entry_locked       [16];
  bxb_tb_job   entry_jobs         [16] [  $];
  bit          abort_pending      [ 2] [256];
  int unsigned decode_ids         [ $];
  int unsigned encode_ids         [ $];
  int unsigned encodable_ids      [ $];
  bit          desc_error_armed;
  bit          submitting;
  int unsigned job_count;
  int unsigned batch_count;

  // jobs that a check at the end looks at again
  bxb_tb_job   armed              [ $];
  bxb_tb_job   loading_aborts     [ $];
  bxb_tb_job   unfetched_aborts   [ $];
  bxb_tb_job   reading_aborts     [ $];

  // scenarios reached
  int unsigned held_aborts;
  int unsigned strict_aborts;
  int unsigned late_aborts;
  int unsigned rewrites;
  int unsigned rewrites_in_flight;
  int unsigned ring_jobs          [ 2];
  int unsigned mix_count          [MIX_KINDS];
  int unsigned encode_held_aborts;
  int unsigned encode_strict_aborts;
  int unsigned encode_late_aborts;
  int unsigned rewrites_with_encodes;

  // SYM_OUT and K are drawn per decode job by a generator of their own, so
  // the job mix of a seed is unchanged
  localparam int unsigned SYM_OUT_PCT = 35;
  bxb_tb_rng   sym_rng;
  int unsigned sym_jobs;
  int unsigned sym_errors;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  // ==========================================================================
  // Job choice
  // ==========================================================================
  function bit has_flag(int unsigned id, int unsigned flag);
    return (env.vectors.vecs[id].flags & flag) != 0;
  endfunction

  // Entry holding the definition of vector id, -1 when none is free to use.
  // Swap entries are preferred so that rewrites meet jobs in flight.
  function int entry_for(int unsigned id);
    int candidates[$];
    int swaps[$];
    foreach (entry_def[e]) begin
      if (!entry_locked[e] && entry_def[e] == int'(env.vectors.vecs[id].code_def)) begin
        candidates.push_back(e);
        if (e >= int'(SWAP_FIRST)) swaps.push_back(e);
      end
    end
    if (swaps.size() > 0 && env.rng.chance(60)) return swaps[env.rng.range(0, swaps.size()-1)];
    if (candidates.size() == 0) return -1;
    return candidates[env.rng.range(0, candidates.size()-1)];
  endfunction

  function bit is_encode_mix(mix_e mix);
    return mix inside {MIX_ENCODE, MIX_ENC_ABORT_READING, MIX_ENC_ABORT_ANYWHERE,
                       MIX_ENC_INFO_ERROR, MIX_ENC_CW_ERROR};
  endfunction

  // Encode vectors of a code that is not encodable only run plain, since
  // their jobs end at validation
  function int unsigned draw_id(mix_e mix);
    if (mix == MIX_ENCODE) return encode_ids[env.rng.range(0, encode_ids.size() - 1)];
    if (is_encode_mix(mix)) return encodable_ids[env.rng.range(0, encodable_ids.size() - 1)];
    return decode_ids[env.rng.range(0, decode_ids.size() - 1)];
  endfunction

  // A vector that suits the mix entry and has a usable code entry
  function int pick_vector(mix_e mix, int forced);
    for (int attempt = 0; attempt < 200; attempt++) begin
      int unsigned id = (forced >= 0) ? forced : draw_id(mix);
      if (mix == MIX_SOFT_READ_ERROR && !has_flag(id, FLAG_HARQ_IN)) continue;
      if (mix == MIX_SOFT_WRITE_ERROR && !has_flag(id, FLAG_HARQ_OUT)) continue;
      if (mix == MIX_INVALID_CODE || entry_for(id) >= 0) return id;
      if (forced >= 0) return -1;
    end
    return -1;
  endfunction

  function mix_e draw_encode_mix();
    int unsigned roll = env.rng.range(0, 99);
    if (roll < 10) return MIX_ENC_ABORT_READING;
    if (roll < 22) return MIX_ENC_ABORT_ANYWHERE;
    if (roll < 30) return MIX_ENC_INFO_ERROR;
    if (roll < 38) return MIX_ENC_CW_ERROR;
    return MIX_ENCODE;
  endfunction

  function mix_e draw_mix();
    int unsigned roll;
    if (env.rng.chance(25)) return draw_encode_mix();
    roll = env.rng.range(0, 99);
    if (roll < 6) return MIX_ABORT_LOADING;
    if (roll < 14) return MIX_ABORT_ANYWHERE;
    if (roll < 17) return MIX_LLR_READ_ERROR;
    if (roll < 19) return MIX_SOFT_READ_ERROR;
    if (roll < 22) return MIX_DEC_WRITE_ERROR;
    if (roll < 24) return MIX_SOFT_WRITE_ERROR;
    if (roll < 26) return MIX_DESC_READ_ERROR;
    if (roll < 29) return MIX_INVALID_DESC;
    if (roll < 31) return MIX_INVALID_CODE;
    return MIX_NORMAL;
  endfunction

  // Breaks one validation rule: step 1 (type, nm below 4) or step 3 (nm
  // above q, LLR length)
  function void break_descriptor(bxb_tb_job job);
    case (env.rng.range(
        0, 3
    ))
      0: job.type_field = env.rng.range(2, 255);
      1: job.nm = env.rng.range(0, 3);
      2: job.llr_len += 16 * env.rng.range(1, 4);
      default: begin
        if (job.code.q < 32) job.nm = env.rng.range(job.code.q + 1, 32);
        else job.llr_len -= job.code.bits();
      end
    endcase
    job.expect_kind = EXPECT_INVALID_DESC;
  endfunction

  // ==========================================================================
  // Aborts
  // ==========================================================================
  // Slots with an abort under way are not refilled, so the abort cannot
  // reach a later job in the same slot.
  task abort_job(bxb_tb_job job);
    abort_pending[job.ring][job.slot] = 1;
    env.abort(job.ring, job.slot);
    abort_pending[job.ring][job.slot] = 0;
  endtask

  // LLR data held back until after the abort, so the job is surely loading
  task abort_loading(bxb_tb_job job);
    while (job.llr.reads_open() == 0 && !job.done) env.wait_cycles(1);
    if (job.done) begin
      env.fail({job.name(), ": completed with its LLR reads held"});
      job.llr.hold_reads = 0;
      return;
    end
    env.wait_cycles(env.rng.range(1, 40));
    if (job.llr.reads_open() > 0) held_aborts++;
    abort_job(job);
    env.wait_cycles(env.rng.range(20, 200));
    job.llr.hold_reads = 0;
  endtask

  // Abort at a drawn point. When the response comes back before the
  // decoder has sent its last message, the decode had not finished when
  // the abort was performed, so the job must end ABORTED.
  task abort_anywhere(bxb_tb_job job);
    if (env.rng.chance(50)) begin
      env.wait_cycles(env.rng.range(0, 3000));
    end else begin
      int unsigned target = env.rng.range(0, job.vec.u_total);
      while (!job.frame_seen && !job.done) env.wait_cycles(1);
      while (job.u_next < target && !job.done) env.wait_cycles(1);
    end
    if (job.done) return;
    abort_job(job);
    if (!job.done && (!job.frame_seen || job.u_next < job.vec.u_total)) begin
      job.expect_kind = EXPECT_ABORTED;
      strict_aborts++;
    end else begin
      late_aborts++;
    end
  endtask

  // Information data held back until after the abort, so the codeword
  // write cannot have started
  task abort_reading(bxb_tb_job job);
    while (job.info.reads_open() == 0 && !job.done) env.wait_cycles(1);
    if (job.done) begin
      env.fail({job.name(), ": completed with its information reads held"});
      job.info.hold_reads = 0;
      return;
    end
    env.wait_cycles(env.rng.range(1, 40));
    if (job.info.reads_open() > 0) encode_held_aborts++;
    abort_job(job);
    env.wait_cycles(env.rng.range(20, 200));
    job.info.hold_reads = 0;
  endtask

  // The codeword is written only after every information beat has arrived.
  // With a burst still open, or none issued, once the abort write has
  // finished, the write had not started, so the job must end ABORTED.
  task abort_encode_anywhere(bxb_tb_job job);
    env.wait_cycles(env.rng.range(0, 800));
    if (job.done) return;
    abort_job(job);
    if (!job.done && (job.info.reads_issued == 0 || job.info.reads_open() > 0)) begin
      job.expect_kind = EXPECT_ABORTED;
      encode_strict_aborts++;
    end else begin
      encode_late_aborts++;
    end
  endtask

  // ==========================================================================
  // Submission
  // ==========================================================================
  // Two threads submit, the batch and the code rewrite. Each submission
  // holds the others off until its producer write is done, because the host
  // model does not keep the order of waiting writes and a later producer
  // value written first would move the index back.
  task submit_one(bxb_tb_job job);
    while (submitting || abort_pending[job.ring][env.ring_prod[job.ring]]) env.wait_cycles(1);
    submitting = 1;
    env.submit(job);
    submitting = 0;
    ring_jobs[job.ring]++;
  endtask

  // Descriptor read errors go to a ring with nothing left to fetch, so the
  // armed error meets the descriptor of this job
  task arm_descriptor_error(bxb_tb_job job);
    int unsigned waited = 0;
    do begin
      env.sb.take_descriptor_reads(env.ring_base, env.ring_log2);
      if (env.sb.unfetched[job.ring].size() == 0) break;
      env.wait_cycles(1);
      waited++;
    end while (waited < 100000);
    check(env.sb.unfetched[job.ring].size() == 0, "ring never drained for a descriptor error");
    env.ring_region[job.ring].read_errors = 1;
    desc_error_armed = 1;
    job.expect_kind = EXPECT_DESC_ERROR;
  endtask

  // The first flagged job of a plain mix, and about one in ten after it,
  // gets SLVERR on a symbol output write. A job whose CRC fails keeps its
  // status, because the test must see a CRC failure and the bus error
  // takes precedence.
  function void draw_sym(bxb_tb_job job, mix_e mix);
    if (!job.vec.has_lists() || !sym_rng.chance(SYM_OUT_PCT)) return;
    env.set_sym(job, sym_rng.range(1, job.vec.nm));
    sym_jobs++;
    if (mix == MIX_NORMAL && job.vec.status != STATUS_CRC_FAIL &&
        (sym_errors == 0 || sym_rng.chance(10))) begin
      job.sym.write_errors = 1;
      job.expect_kind      = EXPECT_SYM_WRITE_ERROR;
      armed.push_back(job);
      sym_errors++;
    end
  endfunction

  task add_job(mix_e mix, int forced_vector, bit ring1_stopped);
    bxb_tb_job   job;
    int          id;
    int          entry;
    int unsigned ring;

    id = pick_vector(mix, forced_vector);
    if (id < 0) begin
      mix = MIX_NORMAL;
      id  = pick_vector(mix, -1);
    end
    if (id < 0) begin
      env.fail("no vector with a programmed entry");
      return;
    end
    entry = (mix == MIX_INVALID_CODE) ? UNPROGRAMMED : entry_for(id);
    if (entry < 0) begin
      mix   = MIX_INVALID_CODE;
      entry = UNPROGRAMMED;
    end
    ring = env.rng.range(0, 1);
    if (ring1_stopped && (mix == MIX_DESC_READ_ERROR || env.ring_free(1) == 0)) ring = 0;
    if (is_encode_mix(mix)) job = env.make_encode_job(id, ring, entry);
    else job = env.make_job(id, ring, entry);
    entry_jobs[entry].push_back(job);
    mix_count[int'(mix)]++;
    if (!is_encode_mix(mix)) draw_sym(job, mix);

    case (mix)
      MIX_ABORT_LOADING: begin
        job.expect_kind    = EXPECT_ABORTED;
        job.llr.hold_reads = 1;
        loading_aborts.push_back(job);
      end
      MIX_ABORT_ANYWHERE:  job.expect_kind = EXPECT_ABORTED_OR_MODEL;
      MIX_LLR_READ_ERROR: begin
        job.llr.read_errors = 1;
        job.expect_kind     = EXPECT_READ_ERROR;
        armed.push_back(job);
      end
      MIX_SOFT_READ_ERROR: begin
        job.soft_in.read_errors = 1;
        job.expect_kind         = EXPECT_READ_ERROR;
        armed.push_back(job);
      end
      MIX_DEC_WRITE_ERROR: begin
        job.dec.write_errors = 1;
        job.expect_kind      = EXPECT_DEC_WRITE_ERROR;
        armed.push_back(job);
      end
      MIX_SOFT_WRITE_ERROR: begin
        job.soft_out.write_errors = 1;
        job.expect_kind           = EXPECT_SOFT_WRITE_ERROR;
        armed.push_back(job);
      end
      MIX_INVALID_DESC:    break_descriptor(job);
      MIX_INVALID_CODE:    job.expect_kind = EXPECT_INVALID_CODE;
      MIX_DESC_READ_ERROR: arm_descriptor_error(job);
      MIX_ENC_ABORT_READING: begin
        job.expect_kind     = EXPECT_ABORTED;
        job.info.hold_reads = 1;
        reading_aborts.push_back(job);
      end
      MIX_ENC_ABORT_ANYWHERE: job.expect_kind = EXPECT_ABORTED_OR_MODEL;
      MIX_ENC_INFO_ERROR: begin
        job.info.read_errors = 1;
        job.expect_kind      = EXPECT_INFO_READ_ERROR;
        armed.push_back(job);
      end
      MIX_ENC_CW_ERROR: begin
        job.cw.write_errors = 1;
        job.expect_kind     = EXPECT_CW_WRITE_ERROR;
        armed.push_back(job);
      end
      default: ;
    endcase

    submit_one(job);
    desc_error_armed = 0;
    case (mix)
      MIX_ABORT_LOADING: begin
        fork
          automatic bxb_tb_job held = job;
          abort_loading(held);
        join_none
      end
      MIX_ABORT_ANYWHERE: begin
        fork
          automatic bxb_tb_job target = job;
          abort_anywhere(target);
        join_none
      end
      MIX_ENC_ABORT_READING: begin
        fork
          automatic bxb_tb_job held = job;
          abort_reading(held);
        join_none
      end
      MIX_ENC_ABORT_ANYWHERE: begin
        fork
          automatic bxb_tb_job target = job;
          abort_encode_anywhere(target);
        join_none
      end
      default: ;
    endcase
  endtask

  // With ring 1 stopped, one of its jobs is aborted before its descriptor
  // can be read, and an empty slot is aborted too
  task abort_unfetched();
    bxb_tb_job job;
    int id = pick_vector(MIX_NORMAL, -1);
    job = env.make_job(id, 1, entry_for(id));
    job.expect_kind = EXPECT_ABORTED;
    entry_jobs[job.code_entry].push_back(job);
    submit_one(job);
    abort_job(job);
    env.abort(1, env.ring_prod[1]);
    unfetched_aborts.push_back(job);
  endtask

  task run_batch(int unsigned batch, mix_e mixes[$], int forced[$]);
    bit ring1_stopped = (batch == 1) || env.rng.chance(25);
    int unsigned restart = env.rng.range(1, mixes.size());
    int unsigned gap_max = env.rng.chance(40) ? 0 : env.rng.range(50, 1500);
    if (ring1_stopped) begin
      env.enable_rings(2'b01);
      abort_unfetched();
    end
    foreach (mixes[i]) begin
      if (ring1_stopped && i == restart) begin
        env.enable_rings(2'b11);
        ring1_stopped = 0;
      end
      add_job(mixes[i], forced[i], ring1_stopped);
      if (gap_max > 0) env.wait_cycles(env.rng.range(0, gap_max));
    end
    if (ring1_stopped) env.enable_rings(2'b11);
  endtask

  // ==========================================================================
  // Code table rewrite with jobs in flight
  // ==========================================================================
  function bit validated(bxb_tb_job job);
    if (job.encode) return job.done || job.info.reads_issued > 0;
    return job.done || job.llr.reads_issued > 0;
  endfunction

  function int unsigned draw_swap_definition();
    int unsigned encodable[$];
    for (int unsigned d = 0; d < DEFINITIONS; d++) begin
      if (env.vectors.codes[d].encodable) encodable.push_back(d);
    end
    return encodable[env.rng.range(0, encodable.size() - 1)];
  endfunction

  // An encode job of the entry's old code, its information held until after
  // the commit. It goes in once every other job on the entry has taken its
  // slot, because an encode job behind it could not start before the commit.
  task submit_swap_encode(int unsigned entry, output bxb_tb_job job);
    int unsigned candidates[$];
    foreach (encodable_ids[i]) begin
      if (int'(env.vec(encodable_ids[i]).code_def) == entry_def[entry])
        candidates.push_back(encodable_ids[i]);
    end
    job = null;
    if (candidates.size() == 0) begin
      env.fail($sformatf("no encode vector of definition %0d for entry %0d", entry_def[entry], entry));
      return;
    end
    job = env.make_encode_job(candidates[env.rng.range(0, candidates.size()-1)], 0, entry);
    job.info.hold_reads = 1;
    entry_jobs[entry].push_back(job);

    // no wait between the checks and the descriptor write, so an armed
    // descriptor error still meets its own job
    while (desc_error_armed || submitting || abort_pending[0][env.ring_prod[0]] ||
           env.ring_free(0) == 0) begin
      env.wait_cycles(1);
    end
    submitting = 1;
    env.submit(job);
    submitting = 0;
    ring_jobs[0]++;
  endtask

  // The swap entry with the most jobs still running
  function int unsigned busiest_swap_entry();
    int unsigned best = env.rng.range(SWAP_FIRST, SWAP_LAST);
    int unsigned best_count = 0;
    for (int unsigned e = SWAP_FIRST; e <= SWAP_LAST; e++) begin
      int unsigned running = 0;
      for (int i = 0; i < entry_jobs[e].size(); i++) if (!entry_jobs[e][i].done) running++;
      if (running > best_count) begin
        best       = e;
        best_count = running;
      end
    end
    return best;
  endfunction

  // The window goes to the inactive slot while jobs keep using the entry.
  // New jobs stay off the entry only from the wait before the commit until
  // the active bit turns.
  task rewrite_entry();
    int unsigned entry;
    int unsigned definition = draw_swap_definition();
    int unsigned old_jobs = 0;
    int unsigned old_encodes = 0;
    bxb_tb_job   held;
    bit [31:0] busy;
    int unsigned polls = 0;

    env.wait_cycles(env.rng.range(200, 2000));
    entry = busiest_swap_entry();
    do begin
      env.host.read_ok(REG_CT_BUSY, busy);
      if (busy[entry]) env.wait_cycles(100);
      polls++;
    end while (busy[entry] && polls < 2000);
    if (busy[entry]) begin
      env.fail($sformatf("CT_BUSY[%0d] never cleared", entry));
      return;
    end
    env.host.write_window(entry, env.vectors.codes[definition]);

    // every job on the entry has taken its slot, so none meets the commit
    entry_locked[entry] = 1;
    for (int i = 0; i < entry_jobs[entry].size(); i++) begin
      while (!validated(entry_jobs[entry][i])) env.wait_cycles(1);
    end
    submit_swap_encode(entry, held);
    if (held != null) begin
      while (!validated(held)) env.wait_cycles(1);
    end
    for (int i = 0; i < entry_jobs[entry].size(); i++) begin
      if (!entry_jobs[entry][i].done) begin
        old_jobs++;
        if (entry_jobs[entry][i].encode) old_encodes++;
      end
    end
    env.host.commit(16'(1 << entry), 16'(1 << entry));
    entry_def[entry]    = definition;
    entry_locked[entry] = 0;
    rewrites++;
    if (old_jobs > 0) rewrites_in_flight++;
    if (old_encodes > 0) rewrites_with_encodes++;
    if (held != null) begin
      env.wait_cycles(env.rng.range(20, 300));
      held.info.hold_reads = 0;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  function void plan(ref mix_e mixes[$], ref int forced[$]);
    mix_e needed[15] = '{
        MIX_ABORT_LOADING,
        MIX_ABORT_ANYWHERE,
        MIX_ABORT_ANYWHERE,
        MIX_LLR_READ_ERROR,
        MIX_SOFT_READ_ERROR,
        MIX_DEC_WRITE_ERROR,
        MIX_SOFT_WRITE_ERROR,
        MIX_DESC_READ_ERROR,
        MIX_INVALID_DESC,
        MIX_INVALID_CODE,
        MIX_ENC_ABORT_READING,
        MIX_ENC_ABORT_ANYWHERE,
        MIX_ENC_ABORT_ANYWHERE,
        MIX_ENC_INFO_ERROR,
        MIX_ENC_CW_ERROR
    };
    for (int i = 0; i < int'(DIRECTED); i++) begin
      mixes.push_back(MIX_NORMAL);
      forced.push_back(i);
    end
    foreach (encode_ids[i]) begin
      mixes.push_back(MIX_ENCODE);
      forced.push_back(encode_ids[i]);
    end
    foreach (needed[i]) begin
      mixes.push_back(needed[i]);
      forced.push_back(-1);
    end
    while (mixes.size() < job_count) begin
      mixes.push_back(draw_mix());
      forced.push_back(-1);
    end
    for (int i = mixes.size() - 1; i > 0; i--) begin
      int unsigned other = env.rng.range(0, i);
      mix_e held_mix = mixes[i];
      int held_forced = forced[i];
      mixes[i]      = mixes[other];
      forced[i]     = forced[other];
      mixes[other]  = held_mix;
      forced[other] = held_forced;
    end
  endfunction

  function void final_checks();
    int unsigned ok_by_field[3];
    int unsigned by_mode[2];
    bit limits_seen[33];
    int unsigned full_short = 0;
    int unsigned encoded_by_field[3];
    int unsigned encoded_weight3 = 0;
    int unsigned refused = 0;
    int unsigned info_errors = 0;
    int unsigned cw_errors = 0;
    int unsigned sym_matched = 0;
    foreach (armed[i]) begin
      bxb_tb_job job = armed[i];
      if (job.llr.read_errors + job.dec.write_errors != 0 ||
          (job.soft_in != null && job.soft_in.read_errors != 0) ||
          (job.soft_out != null && job.soft_out.write_errors != 0) ||
          (job.sym != null && job.sym.write_errors != 0) ||
          (job.encode && job.info.read_errors + job.cw.write_errors != 0)) begin
        env.fail({job.name(), ": injected error never met a transfer"});
      end
    end
    foreach (env.ring_region[r]) begin
      check(env.ring_region[r].read_errors == 0, "armed descriptor error never met a read");
    end
    foreach (loading_aborts[i]) begin
      bxb_tb_job job = loading_aborts[i];
      check(job.dec.writes_issued == 0, {job.name(), ": decision write after a load abort"});
      check(!job.record.flags[2], {job.name(), ": SOFT_OUT_FULL after a load abort"});
    end
    foreach (unfetched_aborts[i]) begin
      check(unfetched_aborts[i].llr.reads_issued == 0, {
            unfetched_aborts[i].name(), ": LLR read for a job aborted before its fetch"});
    end
    foreach (reading_aborts[i]) begin
      bxb_tb_job job = reading_aborts[i];
      check(job.cw.writes_issued == 0, {job.name(), ": codeword write after an abort while reading"});
    end
    foreach (env.sb.jobs[i]) begin
      bxb_tb_job job = env.sb.jobs[i];
      if (!job.done || !job.encode) continue;
      case (job.record.status)
        STATUS_OK: begin
          encoded_by_field[job.code.field_code()]++;
          if (job.code.column_weight(job.code.nb - job.code.mb) == 3) encoded_weight3++;
        end
        STATUS_NOT_ENCODABLE: refused++;
        STATUS_DATA_BUS_ERR: begin
          if (job.info.read_errors_given > 0) info_errors++;
          if (job.cw.write_errors_given > 0) cw_errors++;
        end
        default: ;
      endcase
    end
    foreach (env.sb.jobs[i]) begin
      bxb_tb_job job = env.sb.jobs[i];
      if (!job.done || job.encode || !job.decoded(job.record.status)) continue;
      if (job.record.status == STATUS_OK) ok_by_field[job.code.field_code()]++;
      if (job.expect_kind == EXPECT_MODEL && job.mismatches == 0) by_mode[job.min_max()]++;
      limits_seen[job.iter_max] = 1;
      if (job.vec.short_len >= job.code.z && job.vec.short_start % job.code.z == 0) full_short++;
    end

    $display("random: %0d batches, %0d jobs, ring jobs %p, mix %p", batch_count,
             env.sb.jobs.size(), ring_jobs, mix_count);
    $display(
        "random: aborts %0d held, %0d before decode end, %0d late; %0d rewrites, %0d with old jobs in flight",
        held_aborts, strict_aborts, late_aborts, rewrites, rewrites_in_flight);
    $display("random: decoded jobs matching the model, %0d EMS and %0d min-max", by_mode[0],
             by_mode[1]);
    foreach (ok_by_field[f])
    check(ok_by_field[f] > 0, $sformatf("no successful job in field %0d", f));
    check(by_mode[0] > 0 && by_mode[1] > 0, "a mode has no decoded job that matched the model");
    check(ring_jobs[0] > 0 && ring_jobs[1] > 0, "one ring was never used");
    check(held_aborts > 0, "no abort with LLR bursts outstanding");
    check(strict_aborts > 0, "no abort before the end of a decode");
    check(rewrites_in_flight > 0, "no code rewrite with jobs of the old code in flight");
    check(env.sb.early_stops > 0, "no early stop");
    check(env.sb.limit_failures > 0, "no iteration-limit failure");
    check(env.sb.status_count[STATUS_CRC_FAIL] > 0, "no CRC failure");
    check(limits_seen[1] && limits_seen[32], "limits 1 and 32 not both decoded");
    check(full_short > 0, "no decoded job with a fully shortened block column");
    $display("random: %0d jobs with SYM_OUT, %p matching by field and mode, %0d partial after %0d armed errors",
             sym_jobs, env.sb.sym_matched, env.sb.sym_partial, sym_errors);
    foreach (env.sb.sym_matched[f, m]) sym_matched += env.sb.sym_matched[f][m];
    check(sym_matched > 0, "no symbol output matched the model");
    check(env.sb.sym_partial > 0, "no symbol output write error met");

    // encode jobs
    $display(
        "random: encodes by field %p, %0d weight-3, %0d refused, aborts %0d held, %0d before the write, %0d late; %0d rewrites with encode jobs in flight",
        encoded_by_field, encoded_weight3, refused, encode_held_aborts, encode_strict_aborts,
        encode_late_aborts, rewrites_with_encodes);
    foreach (encoded_by_field[f])
    check(encoded_by_field[f] > 0, $sformatf("no encoded codeword in field %0d", f));
    check(encoded_weight3 > 0, "no codeword of a weight-3 first parity column");
    check(refused > 0, "no encode job refused as NOT_ENCODABLE");
    check(info_errors > 0, "no information read error met");
    check(cw_errors > 0, "no codeword write error met");
    check(encode_held_aborts > 0, "no encode abort with information reads outstanding");
    check(rewrites_with_encodes > 0, "no code rewrite with encode jobs of the old code in flight");
    check(env.sb.dumped == env.sb.encodes_ok, $sformatf(
          "%0d codewords dumped for %0d encoded", env.sb.dumped, env.sb.encodes_ok));
  endfunction

  virtual task run();
    mix_e mixes[$];
    int forced[$];
    int per_batch;

    foreach (env.vectors.vecs[id]) begin
      if (!env.vectors.vecs[id].encode) decode_ids.push_back(id);
      else begin
        encode_ids.push_back(id);
        if (env.vectors.vecs[id].status == STATUS_OK) encodable_ids.push_back(id);
      end
    end
    if (env.vectors.codes.size() != DEFINITIONS + ENCODE_ONLY || encodable_ids.size() == 0) begin
      env.fail($sformatf("vector set has %0d codes and %0d encodable vectors",
                         env.vectors.codes.size(), encodable_ids.size()));
      return;
    end
    sym_rng = new(env.seed ^ 32'h7379_6d00);
    if (!$value$plusargs("random_jobs=%d", job_count)) job_count = 64;
    if (!$value$plusargs("random_batches=%d", batch_count)) batch_count = 4;
    foreach (entry_def[e]) entry_def[e] = -1;

    env.setup(env.rng.range(2, 4), env.rng.range(2, 4), env.rng.range(2, 4), env.rng.range(1, 4),
              env.rng.range(50, 1500));
    for (int d = 0; d < int'(DEFINITIONS); d++) begin
      env.program_code(d, d);
      entry_def[d] = d;
    end
    for (int d = 0; d < int'(ENCODE_ONLY); d++) begin
      env.program_code(ENCODE_ONLY_ENTRY + d, DEFINITIONS + d);
      entry_def[ENCODE_ONLY_ENTRY+d] = DEFINITIONS + d;
    end
    for (int e = SWAP_FIRST; e <= int'(SWAP_LAST); e++) begin
      entry_def[e] = draw_swap_definition();
      env.program_code(e, entry_def[e]);
    end

    plan(mixes, forced);
    per_batch = (mixes.size() + batch_count - 1) / batch_count;
    for (int batch = 0; batch < int'(batch_count); batch++) begin
      mix_e batch_mixes [$];
      int   batch_forced[$];
      bit   rewrite;
      case (env.rng.range(
          0, 9
      ))
        0, 1:    env.mem.set_profile("slow");
        2, 3, 4: env.mem.set_profile("fast");
        default: env.mem.set_profile("random");
      endcase
      for (int i = batch * per_batch; i < (batch + 1) * per_batch && i < mixes.size(); i++) begin
        batch_mixes.push_back(mixes[i]);
        batch_forced.push_back(forced[i]);
      end
      rewrite = batch > 0 || env.rng.chance(50);
      fork
        run_batch(batch, batch_mixes, batch_forced);
        if (rewrite) rewrite_entry();
      join
      env.wait_all(2_000_000);
    end
    env.wait_cycles(200);
    final_checks();
    env.check_quiet();
  endtask
endclass
