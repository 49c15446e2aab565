// ============================================================================
// bxb_tb_scoreboard.svh : completions, decisions and message traces
// ============================================================================

class bxb_tb_scoreboard;
  bxb_tb_memory    mem;
  bxb_tb_job       jobs                 [$];
  bxb_tb_job       unfetched            [2] [$];
  bxb_tb_job       in_ring              [2] [$];
  bxb_tb_job       by_seq[int unsigned];
  int unsigned     next_seq;
  int              last_record_seq;
  int unsigned     errors;
  string           mismatch_list        [$];
  bit              messages_on;
  bit              wr_rotated;
  int unsigned     lanes;

  // current frame of the message monitors
  bxb_tb_job       frame;
  int unsigned     frames_started;

  // coverage of the run
  int unsigned     records;
  int unsigned     status_count         [STATUS_CODES];
  int unsigned     early_stops;
  int unsigned     limit_failures;
  int unsigned     crc_checks;
  int unsigned     short_messages;
  int unsigned     u_messages;
  int unsigned     v_messages;
  int unsigned     extra_messages;
  longint unsigned record_cycles        [$];

  // min-max jobs that matched the model, by field, and their lane messages
  int unsigned     min_max_matched      [3];
  int unsigned     min_max_u_messages;
  int unsigned     min_max_v_messages;

  // encoded codewords, written out for the galois check
  int              dump_fd;
  string           dump_path;
  int unsigned     dumped;
  int unsigned     encodes_ok;
  int unsigned     information_checked;

  // symbol output: jobs whose records matched, by field and mode, those
  // whose buffer had to stay untouched, and partial outputs after an error
  int unsigned     sym_matched          [3] [2];
  int unsigned     sym_untouched;
  int unsigned     sym_partial;
  int unsigned     sym_bursts;
  int unsigned     soft_messages;

  function new(bxb_tb_memory mem, int unsigned lanes);
    this.mem        = mem;
    this.lanes      = lanes;
    last_record_seq = -1;
    messages_on     = 1;
  endfunction

  function void fail(string what);
    errors++;
    $display("ERROR %0t scoreboard: %s", $time, what);
  endfunction

  function void mismatch(bxb_tb_job job, string what);
    job.mismatches++;
    fail({job.name(), ": ", what});
    mismatch_list.push_back($sformatf("%s seq %0d: %s", job.name(), job.seq, what));
  endfunction

  // Reset drops every job in flight; the jobs still in a ring never complete
  function void device_reset();
    foreach (jobs[i]) begin
      if (!jobs[i].done) begin
        jobs[i].expect_kind = EXPECT_LOST;
        jobs[i].done        = 1;
      end
    end
    foreach (unfetched[r]) unfetched[r].delete();
    foreach (in_ring[r]) in_ring[r].delete();
    by_seq.delete();
    next_seq        = 0;
    last_record_seq = -1;
    frame           = null;
    records         = 0;
    foreach (status_count[i]) status_count[i] = 0;
    mem.desc_reads.delete();
  endfunction

  // A size write empties a stopped ring, whose jobs were never fetched
  function void ring_cleared(int unsigned ring);
    bxb_tb_job dropped[$] = in_ring[ring];
    foreach (dropped[i]) begin
      if (dropped[i].fetched) mismatch(dropped[i], "fetched from a ring being resized");
      dropped[i].expect_kind = EXPECT_LOST;
      dropped[i].done        = 1;
    end
    in_ring[ring].delete();
    unfetched[ring].delete();
  endfunction

  function void submitted(bxb_tb_job job);
    jobs.push_back(job);
    unfetched[job.ring].push_back(job);
    in_ring[job.ring].push_back(job);
  endfunction

  // ==========================================================================
  // Sequence numbers from descriptor reads
  // ==========================================================================
  function void take_descriptor_reads(longint unsigned ring_base[2], int unsigned ring_log2[2]);
    while (mem.desc_reads.size() > 0) begin
      longint unsigned address = mem.desc_reads.pop_front();
      int ring = -1;
      for (int r = 0; r < 2; r++) begin
        if (address >= ring_base[r] && address < ring_base[r] + 64'(64 << ring_log2[r])) ring = r;
      end
      if (ring < 0) begin
        fail($sformatf("descriptor read at %h is in no ring", address));
        continue;
      end
      if (unfetched[ring].size() == 0) begin
        fail($sformatf("descriptor read at %h of ring %0d with no job submitted", address, ring));
        continue;
      end
      begin
        bxb_tb_job job = unfetched[ring].pop_front();
        if (job.desc_address != address) begin
          fail($sformatf(
               "ring %0d fetched %h, next submitted descriptor is at %h",
               ring,
               address,
               job.desc_address
               ));
        end
        job.fetched      = 1;
        job.seq          = next_seq;
        by_seq[next_seq] = job;
        next_seq         = (next_seq + 1) % 256;
      end
    end
  endfunction

  // ==========================================================================
  // Completion record
  // ==========================================================================
  function void complete(bxb_tb_record_t record, longint unsigned cycle,
                         longint unsigned address = 0);
    bxb_tb_job job;
    records++;
    record_cycles.push_back(cycle);
    if (record.ring > 1 || in_ring[record.ring].size() == 0) begin
      fail($sformatf(
           "record for ring %0d slot %0d matches no job in flight", record.ring, record.slot));
      return;
    end
    job = in_ring[record.ring].pop_front();
    if (job.slot != record.slot) begin
      fail($sformatf("%s: ring completed slot %0d out of order", job.name(), record.slot));
    end
    if (job.done) fail({job.name(), ": completed twice"});
    job.done       = 1;
    job.record     = record;
    job.done_cycle = cycle;
    job.record_address = address;
    if (record.status < STATUS_CODES) status_count[record.status]++;

    if (!job.fetched) mismatch(job, "completed without a descriptor read");
    else if (record.seq != job.seq) begin
      mismatch(job, $sformatf("seq %0d, its descriptor read was number %0d", record.seq, job.seq));
    end
    if (last_record_seq >= 0 && record.seq != (last_record_seq + 1) % 256) begin
      fail($sformatf("record seq %0d follows %0d", record.seq, last_record_seq));
    end
    last_record_seq = record.seq;
    if (record.slot_word[15:8] != 0 || record.seq_word[15:8] != 0 ||
        record.phase_word[30:0] != 0 || record.flags[7:3] != 0) begin
      mismatch(job, "reserved record bits not 0");
    end
    check_outcome(job);
  endfunction

  local function void check_outcome(bxb_tb_job job);
    bxb_tb_record_t rec = job.record;
    bxb_tb_vec vec = job.vec;
    bit soft_full = rec.flags[2];
    bit want_tag_zero = (job.expect_kind == EXPECT_DESC_ERROR);

    if (want_tag_zero ? rec.tag != 0 : rec.tag != job.tag) begin
      mismatch(job, $sformatf("tag %h", rec.tag));
    end
    if (job.encode) begin
      check_encode(job);
      return;
    end

    case (job.expect_kind)
      EXPECT_MODEL: check_model(job, 1, 1);
      EXPECT_DEC_WRITE_ERROR: begin
        if (rec.status != STATUS_DATA_BUS_ERR)
          mismatch(job, status_text(rec.status, "DATA_BUS_ERR"));
        check_model(job, 0, 0);
        if (job.soft_out != null && !soft_full)
          mismatch(job, "SOFT_OUT_FULL 0 after a decision write error");
      end
      EXPECT_SOFT_WRITE_ERROR: begin
        if (rec.status != STATUS_DATA_BUS_ERR)
          mismatch(job, status_text(rec.status, "DATA_BUS_ERR"));
        check_model(job, 0, 1);
        if (soft_full) mismatch(job, "SOFT_OUT_FULL 1 after a soft output write error");
      end
      EXPECT_SYM_WRITE_ERROR: begin
        if (rec.status != STATUS_DATA_BUS_ERR)
          mismatch(job, status_text(rec.status, "DATA_BUS_ERR"));
        check_model(job, 0, 1);
      end
      EXPECT_ABORTED, EXPECT_ABORTED_OR_MODEL: begin
        if (rec.status == STATUS_ABORTED) begin
          check_untouched(job.dec, DEC_CANARY, job, "decision buffer written by an aborted job");
        end else if (job.expect_kind == EXPECT_ABORTED_OR_MODEL) begin
          check_model(job, 1, 1);
        end else begin
          mismatch(job, status_text(rec.status, "ABORTED"));
        end
      end
      EXPECT_READ_ERROR: begin
        if (rec.status != STATUS_DATA_BUS_ERR)
          mismatch(job, status_text(rec.status, "DATA_BUS_ERR"));
        if (rec.iterations != 0)
          mismatch(job, $sformatf("%0d iterations after a read error", rec.iterations));
        if (soft_full) mismatch(job, "SOFT_OUT_FULL 1 after a read error");
        check_untouched(job.dec, DEC_CANARY, job, "decisions written after a read error");
      end
      EXPECT_DESC_ERROR, EXPECT_INVALID_DESC, EXPECT_INVALID_CODE: begin
        int unsigned want = (job.expect_kind == EXPECT_DESC_ERROR) ? STATUS_DESC_BUS_ERR :
            (job.expect_kind == EXPECT_INVALID_DESC) ? STATUS_INVALID_DESC : STATUS_INVALID_CODE;
        if (rec.status != want) mismatch(job, status_text(rec.status, $sformatf("%0d", want)));
        if (rec.iterations != 0) mismatch(job, "iterations not 0 without decode");
        if (job.llr.reads_issued != 0 || job.dec.writes_issued != 0) begin
          mismatch(job, "data traffic for a job that was not decoded");
        end
      end
      default: mismatch(job, "completed after the reset that dropped it");
    endcase

    if (job.soft_in != null) check_soft_in(job);
    if (job.source != null && rec.status == STATUS_OK) check_information(job);
    if (job.sym != null) check_sym(job);

    if (job.min_max() && job.expect_kind == EXPECT_MODEL && job.decoded(rec.status) &&
        job.mismatches == 0) begin
      min_max_matched[job.code.field_code()]++;
      case (job.code.field_code())
        0: plan_hit[COV_MINMAX_GF16] = 1'b1;
        1: plan_hit[COV_MINMAX_GF64] = 1'b1;
        default: plan_hit[COV_MINMAX_GF256] = 1'b1;
      endcase
    end
  endfunction

  // ==========================================================================
  // Encode jobs
  // ==========================================================================
  function void open_dump(string path);
    dump_path = path;
    dump_fd   = $fopen(path, "w");
    if (dump_fd == 0) fail({"cannot open the codeword dump ", path});
  endfunction

  function void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  // The codeword as the design wrote it
  local function void dump_codeword(bxb_tb_job job, byte unsigned word[]);
    if (dump_fd == 0) return;
    $fwrite(dump_fd, "codeword %s %0d %0d\n", job.code.name, job.id, word.size());
    foreach (word[i]) $fwrite(dump_fd, "%02h%s", word[i], (i % 32 == 31) ? "\n" : " ");
    $fwrite(dump_fd, "\n");
    dumped++;
  endfunction

  local function void check_encode(bxb_tb_job job);
    bxb_tb_record_t rec = job.record;
    bxb_tb_vec vec = job.vec;
    byte unsigned word[];
    int unsigned wrong = 0;
    int unsigned canary = 0;
    int unsigned want;

    if (rec.iterations != 0 || rec.flags != 0) begin
      mismatch(job, $sformatf("iterations %0d and flags %h in an encode record", rec.iterations,
                              rec.flags));
    end
    mem.dump(job.cw.base, job.code.n(), word);
    foreach (word[i]) begin
      if (word[i] == DEC_CANARY) canary++;
    end
    if (vec.codeword.size() == word.size()) begin
      foreach (word[i]) if (word[i] != vec.codeword[i]) wrong++;
    end else begin
      wrong = word.size();
    end

    case (job.expect_kind)
      EXPECT_MODEL: begin
        if (rec.status != vec.status) begin
          mismatch(job, status_text(rec.status, $sformatf("%0d from the model", vec.status)));
        end
        if (rec.status == STATUS_OK) begin
          encodes_ok++;
          dump_codeword(job, word);
          if (wrong == word.size()) begin
            mismatch(job, "the model has no codeword for this job");
          end else if (wrong != 0) begin
            foreach (word[i]) begin
              if (word[i] != vec.codeword[i]) begin
                mismatch(job, $sformatf("%0d codeword symbols differ from the model, first %0d is %h, model %h",
                                        wrong, i, word[i], vec.codeword[i]));
                break;
              end
            end
          end
        end else if (job.cw != job.info && canary != job.code.n()) begin
          mismatch(job, "codeword buffer written by a job that did not encode");
        end
        if (rec.status != STATUS_OK && vec.status == STATUS_NOT_ENCODABLE &&
            job.info.reads_issued != 0) begin
          mismatch(job, "information read for a code that is not encodable");
        end
      end
      EXPECT_ABORTED, EXPECT_ABORTED_OR_MODEL: begin
        if (rec.status == STATUS_ABORTED) begin
          if (canary != job.code.n()) mismatch(job, "codeword written by an aborted job");
        end else if (job.expect_kind == EXPECT_ABORTED_OR_MODEL && rec.status == STATUS_OK) begin
          encodes_ok++;
          dump_codeword(job, word);
          if (wrong != 0) mismatch(job, $sformatf("%0d codeword symbols differ", wrong));
        end else begin
          mismatch(job, status_text(rec.status, "ABORTED"));
        end
      end
      EXPECT_INFO_READ_ERROR: begin
        if (rec.status != STATUS_DATA_BUS_ERR)
          mismatch(job, status_text(rec.status, "DATA_BUS_ERR"));
        if (canary != job.code.n()) mismatch(job, "codeword written after a read error");
        if (job.info.read_errors_given == 0) mismatch(job, "the read error never met a burst");
      end
      EXPECT_CW_WRITE_ERROR: begin
        if (rec.status != STATUS_DATA_BUS_ERR)
          mismatch(job, status_text(rec.status, "DATA_BUS_ERR"));
        if (job.cw.write_errors_given == 0) mismatch(job, "the write error never met a burst");
        // The burst with the error is not stored, every other byte must be.
        // A codeword of one burst is then not stored at all.
        if (vec.codeword.size() != word.size()) mismatch(job, "the model has no codeword for this job");
        else foreach (word[i]) begin
          if (word[i] != vec.codeword[i] && word[i] != DEC_CANARY) begin
            mismatch(job, $sformatf("codeword symbol %0d is %h, model %h", i, word[i],
                                    vec.codeword[i]));
            break;
          end
        end
        // A byte whose model value is the canary cannot show a missing write
        if (vec.codeword.size() == word.size()) begin
          int unsigned missing = 0;
          foreach (word[i]) if (word[i] == DEC_CANARY && vec.codeword[i] != DEC_CANARY) missing++;
          if (missing > 256) mismatch(job, $sformatf("%0d codeword bytes never written", missing));
        end
      end
      EXPECT_INVALID_DESC, EXPECT_INVALID_CODE: begin
        want = (job.expect_kind == EXPECT_INVALID_DESC) ? STATUS_INVALID_DESC : STATUS_INVALID_CODE;
        if (rec.status != want) mismatch(job, status_text(rec.status, $sformatf("%0d", want)));
        if (job.info.reads_issued != 0 || job.cw.writes_issued != 0) begin
          mismatch(job, "data traffic for an encode job that was refused");
        end
      end
      default: mismatch(job, "completed after the reset that dropped it");
    endcase
    if (job.llr.reads_issued != 0 || job.dec.writes_issued != 0) begin
      mismatch(job, "decode buffers of an encode descriptor were used");
    end

    // Test plan cover points
    if (rec.status == STATUS_OK && wrong == 0) begin
      case (job.code.field_code())
        0: plan_hit[COV_ENC_GF16] = 1'b1;
        1: plan_hit[COV_ENC_GF64] = 1'b1;
        default: plan_hit[COV_ENC_GF256] = 1'b1;
      endcase
      if (job.code.column_weight(job.code.nb - job.code.mb) == 3) plan_hit[COV_ENC_WEIGHT3] = 1'b1;
      if (job.cw == job.info) plan_hit[COV_ENC_IN_PLACE] = 1'b1;
    end
    if (rec.status == STATUS_NOT_ENCODABLE && vec.status == STATUS_NOT_ENCODABLE) begin
      plan_hit[COV_ENC_NOT_ENCODABLE] = 1'b1;
    end
    if (rec.status == STATUS_DATA_BUS_ERR && job.info.read_errors_given != 0) begin
      plan_hit[COV_ENC_INFO_ERR] = 1'b1;
    end
    if (rec.status == STATUS_DATA_BUS_ERR && job.cw.write_errors_given != 0) begin
      plan_hit[COV_ENC_CW_ERR] = 1'b1;
    end
  endfunction

  // A decode of an encoded word must return the information that was encoded
  local function void check_information(bxb_tb_job job);
    byte unsigned decisions[];
    byte unsigned word[];
    information_checked++;
    mem.dump(job.dec.base, job.code.n(), decisions);
    mem.dump(job.source.cw.base, job.code.n(), word);
    for (int unsigned i = 0; i < job.code.k(); i++) begin
      if (decisions[i] != (job.source.vec.info[i] & 8'(job.code.q - 1))) begin
        mismatch(job, $sformatf("decoded information symbol %0d is %h, encoded %h", i,
                                decisions[i], job.source.vec.info[i]));
        return;
      end
    end
    foreach (decisions[i]) begin
      if (decisions[i] != word[i]) begin
        mismatch(job, $sformatf("decision %0d is %h, codeword %h", i, decisions[i], word[i]));
        return;
      end
    end
  endfunction

  function string status_text(int unsigned status, string want);
    return $sformatf("status %0d, expected %s", status, want);
  endfunction

  local function void check_untouched(bxb_tb_region region, byte unsigned canary, bxb_tb_job job,
                                      string what);
    for (int unsigned i = 0; i < region.length; i++) begin
      if (mem.read_byte(region.base + 64'(i)) != canary) begin
        mismatch(job, what);
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Symbol output
  // ==========================================================================
  function string record_field(int unsigned offset, int unsigned k);
    if (offset == 0) return "count";
    if (offset == 1) return "gamma";
    if (offset < 2 + 2 * k) return $sformatf("entry %0d %s", (offset - 2) / 2,
                                            (offset % 2 == 0) ? "symbol" : "LDR");
    return "padding";
  endfunction

  // The records are written in full by a job that decoded, also after a
  // decision or soft output write error; in part, with the failed burst
  // missing, after a symbol output write error; and not at all by a job
  // without the flag or one that ended before its soft pass finished.
  local function void check_sym(bxb_tb_job job);
    bxb_tb_record_t  rec = job.record;
    bxb_tb_region    region = job.sym;
    byte unsigned    want[];
    byte unsigned    got[];
    int unsigned     stride = sym_stride(job.sym_k);
    int unsigned     differ = 0;
    int unsigned     missing = 0;
    int unsigned     symbols_wrong = 0;
    int              last_symbol = -1;
    longint unsigned last_b = 0;
    bit              full = 0;
    bit              partial = 0;

    for (int unsigned i = 0; i < SYM_GUARD_BYTES; i++) begin
      if (mem.read_byte(region.base - 64'(i + 1)) != SYM_GUARD ||
          mem.read_byte(region.base + 64'(region.size + i)) != SYM_GUARD) begin
        mismatch(job, $sformatf("byte written within %0d bytes outside the symbol output",
                                SYM_GUARD_BYTES));
        break;
      end
    end

    if (job.sym_out()) begin
      case (job.expect_kind)
        EXPECT_MODEL, EXPECT_DEC_WRITE_ERROR, EXPECT_SOFT_WRITE_ERROR: full = 1;
        EXPECT_ABORTED_OR_MODEL: full = rec.status != STATUS_ABORTED;
        EXPECT_SYM_WRITE_ERROR: partial = 1;
        default: ;
      endcase
    end
    if (!full && !partial) begin
      sym_untouched++;
      if (region.writes_issued != 0) begin
        mismatch(job, $sformatf("%0d symbol output bursts from a job that %s", region.writes_issued,
                                job.sym_out() ? "must not write them" : "has no SYM_OUT"));
      end
      check_untouched(region, SYM_CANARY, job, "symbol output buffer written");
      return;
    end
    if (!job.vec.has_lists()) begin
      mismatch(job, "the vector has no lists E(n) to check the symbol output against");
      return;
    end

    job.vec.expected_records(job.sym_k, want);
    if (want.size() != region.length) begin
      mismatch(job, $sformatf("%0d expected record bytes for a buffer of %0d", want.size(),
                              region.length));
      return;
    end
    mem.dump(region.base, region.length, got);
    foreach (got[i]) begin
      if (got[i] == want[i]) continue;
      if (partial && got[i] == SYM_CANARY) begin
        missing++;
        continue;
      end
      if (differ == 0) begin
        mismatch(job, $sformatf("symbol %0d record byte %0d (%s) is %h, model %h", i / stride,
                                i % stride, record_field(i % stride, job.sym_k), got[i], want[i]));
      end
      differ++;
      if (int'(i / stride) != last_symbol) symbols_wrong++;
      last_symbol = i / stride;
    end
    if (differ > 1) begin
      mismatch(job, $sformatf("%0d record bytes of %0d symbols differ from the model", differ,
                              symbols_wrong));
    end
    if (partial) begin
      if (region.write_errors_given == 0) mismatch(job, "the symbol output error never met a burst");
      else sym_partial++;
      if (missing > 256) mismatch(job, $sformatf("%0d record bytes never written", missing));
    end else if (differ == 0) begin
      sym_matched[job.code.field_code()][job.min_max()]++;
    end
    sym_bursts += region.writes_done;

    // every response of the data writes came before the completion record
    if (region.writes_done != region.writes_issued || region.writes_issued == 0) begin
      mismatch(job, $sformatf("%0d of %0d symbol output bursts answered at the completion",
                              region.writes_done, region.writes_issued));
    end
    foreach (region.write_done_cycles[i]) last_b = region.write_done_cycles[i] > last_b ?
        region.write_done_cycles[i] : last_b;
    foreach (job.dec.write_done_cycles[i]) last_b = job.dec.write_done_cycles[i] > last_b ?
        job.dec.write_done_cycles[i] : last_b;
    if (!mem.cpl_aw_cycle.exists(job.record_address)) begin
      mismatch(job, $sformatf("no AW seen for the completion record at %h", job.record_address));
    end else if (mem.cpl_aw_cycle[job.record_address] <= last_b) begin
      mismatch(job, $sformatf("completion record AW in cycle %0d, last data B response in cycle %0d",
                              mem.cpl_aw_cycle[job.record_address], last_b));
    end
  endfunction

  local function void check_soft_in(bxb_tb_job job);
    foreach (job.soft_in_copy[i]) begin
      if (mem.read_byte(job.soft_in.base + 64'(i)) != job.soft_in_copy[i]) begin
        mismatch(job, $sformatf("soft input byte %0d changed", i));
        return;
      end
    end
  endfunction

  // Model comparison plus the checks made from the decisions alone
  local function void check_model(bxb_tb_job job, bit with_status, bit with_decisions);
    bxb_tb_record_t rec = job.record;
    bxb_tb_vec vec = job.vec;
    bxb_tb_code code = job.code;
    byte unsigned decisions[];
    int unsigned failed_checks;
    int unsigned wrong = 0;
    int unsigned above = 0;
    int unsigned shortened = 0;
    bit crc_checked = rec.flags[0];
    bit crc_ok = rec.flags[1];
    bit soft_full = rec.flags[2];
    bit crc_reported = rec.status inside {STATUS_OK, STATUS_DECODE_FAIL, STATUS_CRC_FAIL};
    bit expect_checked = crc_reported && vec.crc_checked;
    bit expect_ok = crc_reported && vec.crc_ok;

    if (with_status && rec.status != vec.status) begin
      mismatch(job, status_text(rec.status, $sformatf("%0d from the model", vec.status)));
    end
    if (rec.iterations != vec.iterations) begin
      mismatch(job, $sformatf("%0d iterations, model ran %0d", rec.iterations, vec.iterations));
    end
    if (crc_checked != expect_checked || crc_ok != expect_ok) begin
      mismatch(job, $sformatf(
               "CRC flags checked %b ok %b, model %b %b",
               crc_checked,
               crc_ok,
               expect_checked,
               expect_ok
               ));
    end
    if (rec.iterations < job.iter_max && rec.iterations > 0) early_stops++;
    if (rec.status == STATUS_DECODE_FAIL) limit_failures++;
    if (crc_checked) crc_checks++;
    if (early_stops > 0) plan_hit[COV_EARLY_STOP] = 1'b1;
    if (limit_failures > 0) plan_hit[COV_LIMIT_FAIL] = 1'b1;
    if (crc_checks > 0) plan_hit[COV_CRC_CHECK] = 1'b1;
    if (rec.status == STATUS_CRC_FAIL) plan_hit[COV_CRC_FAIL] = 1'b1;

    // decisions, the model's own where a write failed
    mem.dump(job.dec.base, code.n(), decisions);
    if (!with_decisions) decisions = vec.decisions;
    foreach (decisions[i]) begin
      if (decisions[i] != vec.decisions[i]) begin
        if (wrong == 0) begin
          mismatch(job, $sformatf("decision %0d is %h, model %h", i, decisions[i], vec.decisions[i]
                   ));
        end
        wrong++;
      end
      if ((decisions[i] >> code.bits()) != 0) above++;
      if (i >= vec.short_start && i < vec.short_start + vec.short_len && decisions[i] != 0) begin
        shortened++;
      end
    end
    if (wrong > 1) mismatch(job, $sformatf("%0d decisions differ from the model", wrong));
    if (above > 0) mismatch(job, $sformatf("%0d decisions with bits above the field", above));
    if (shortened > 0) mismatch(job, $sformatf("%0d shortened symbols not decided 0", shortened));

    // syndrome and CRC from the decisions, independent of the model
    failed_checks = code.unsatisfied(decisions);
    if ((failed_checks == 0) != (rec.status inside {STATUS_OK, STATUS_CRC_FAIL} ||
                                 (!with_status && vec.status inside {STATUS_OK, STATUS_CRC_FAIL}))) begin
      mismatch(job, $sformatf("status %0d with %0d unsatisfied checks", rec.status, failed_checks));
    end
    if ((job.flags & FLAG_CRC_EN) != 0 && crc_reported) begin
      if (!crc_checked) mismatch(job, "CRC enabled but not checked");
      else if (crc_ok != code.crc_matches(decisions))
        mismatch(job, "CRC_OK differs from the CRC of the decisions");
      if (with_status && failed_checks == 0 && (rec.status == STATUS_CRC_FAIL) == crc_ok) begin
        mismatch(job, "CRC_FAIL does not follow the CRC comparison");
      end
    end else if (crc_checked) begin
      mismatch(job, "CRC checked without CRC_EN");
    end
    if (rec.iterations < 1 || rec.iterations > job.iter_max) begin
      mismatch(job, $sformatf("%0d iterations with a limit of %0d", rec.iterations, job.iter_max));
    end
    if (((job.flags & FLAG_EARLY_STOP) == 0 || rec.status == STATUS_DECODE_FAIL) &&
        rec.iterations != job.iter_max) begin
      mismatch(
          job, $sformatf(
          "stopped after %0d of %0d iterations without early stop", rec.iterations, job.iter_max));
    end

    // soft output
    if (job.soft_out != null && job.expect_kind != EXPECT_SOFT_WRITE_ERROR) begin
      byte unsigned soft_bytes[];
      mem.dump(job.soft_out.base, job.soft_out.length, soft_bytes);
      foreach (soft_bytes[i]) begin
        if (soft_bytes[i] != vec.soft_out[i]) begin
          mismatch(job, $sformatf(
                   "soft output byte %0d is %h, model %h", i, soft_bytes[i], vec.soft_out[i]));
          break;
        end
      end
      if (!soft_full) mismatch(job, "SOFT_OUT_FULL 0 with the soft output written");
    end else if (job.soft_out == null && soft_full) begin
      mismatch(job, "SOFT_OUT_FULL 1 without HARQ_OUT");
    end

    // every message of the frame was seen
    if (messages_on && rec.status inside {STATUS_OK, STATUS_DECODE_FAIL, STATUS_CRC_FAIL}) begin
      if (!job.frame_seen) mismatch(job, "no frame start seen on the decoder");
      else if (job.u_next != vec.u_total || job.v_group != v_groups(vec)) begin
        mismatch(job, $sformatf(
                 "decoder sent %0d of %0d U messages and %0d of %0d V groups",
                 job.u_next,
                 vec.u_total,
                 job.v_group,
                 v_groups(
                     vec
                 )
                 ));
      end
      if (job.msg_mismatches != 0) begin
        mismatch(job, $sformatf(
                 "%0d message mismatches, first: %s", job.msg_mismatches, job.first_mismatch));
      end
    end
  endfunction

  // ==========================================================================
  // Message traces
  // ==========================================================================
  function int unsigned v_groups(bxb_tb_vec vec);
    int unsigned group_count = 0;
    int unsigned i = 0;
    while (i < vec.v.size()) begin
      i += group_size(vec, i);
      group_count++;
    end
    return group_count;
  endfunction

  // Messages of the (iteration, row, group) starting at index
  function int unsigned group_size(bxb_tb_vec vec, int unsigned index);
    int unsigned size = 0;
    while (index + size < vec.v.size() && vec.v[index+size].iteration == vec.v[index].iteration &&
           vec.v[index+size].row == vec.v[index].row &&
           vec.v[index+size].group == vec.v[index].group) begin
      size++;
    end
    return size;
  endfunction

  function int unsigned group_start(bxb_tb_vec vec, int unsigned group);
    int unsigned i = 0;
    repeat (group) i += group_size(vec, i);
    return i;
  endfunction

  function void frame_start(int unsigned seq);
    frames_started++;
    if (!by_seq.exists(seq)) begin
      fail($sformatf("decoder started a frame for seq %0d, which no descriptor read gave", seq));
      frame = null;
      return;
    end
    frame = by_seq[seq];
    if (frame.frame_seen) mismatch(frame, "frame started twice");
    frame.frame_seen = 1;
    if (messages_on && !frame.vec.load_trace(lanes)) begin
      mismatch(frame, {"message trace ", frame.vec.trace_path, " missing or short"});
      frame = null;
    end
  endfunction

  function bit msg_equal(bxb_tb_msg_t got, bxb_tb_msg_t want, int unsigned nm, bit with_decision);
    if (got.count != want.count) return 0;
    if (with_decision && got.decision != want.decision) return 0;
    for (int unsigned i = 0; i < want.count && i < nm; i++) begin
      if (got.entry[i] != want.entry[i]) return 0;
    end
    return 1;
  endfunction

  function string msg_text(bxb_tb_msg_t msg);
    string text = $sformatf("count %0d dec %h [", msg.count, msg.decision);
    for (int unsigned i = 0; i < msg.count && i < 32; i++) begin
      text = {text, $sformatf(" %0h:%0d", msg.entry[i][12:5], msg.entry[i][4:0])};
    end
    return {text, " ]"};
  endfunction

  function void msg_mismatch(bxb_tb_job job, string where, bxb_tb_msg_t got, bxb_tb_msg_t want);
    job.msg_mismatches++;
    if (job.msg_mismatches == 1) begin
      job.first_mismatch = where;
      $display("scoreboard: %s %s\n  got  %s\n  want %s", job.name(), where, msg_text(got),
               msg_text(want));
    end
  endfunction

  // Extra messages may follow an early stop or an abort, never more than one
  // iteration of them
  function void extra(bxb_tb_job job, string interface_name);
    bxb_tb_vec   vec = job.vec;
    int unsigned per_iteration = (vec.iterations > 0) ? vec.u_total / vec.iterations : 0;
    extra_messages++;
    if (interface_name == "vnu_out") job.u_extra++;
    else job.v_extra++;
    if (!(vec.iterations < job.iter_max) && job.expect_kind != EXPECT_ABORTED &&
        job.expect_kind != EXPECT_ABORTED_OR_MODEL) begin
      if (job.u_extra + job.v_extra == 1)
        mismatch(job, {interface_name, " message after the last one of the model"});
    end else if (job.u_extra > per_iteration) begin
      if (job.u_extra == per_iteration + 1)
        mismatch(job, "more than one iteration of messages after the stop");
    end
  endfunction

  // Soft-pass messages, counted per frame with the cycles of the first and
  // the last
  function void soft_message(longint unsigned cycle);
    soft_messages++;
    if (frame == null) return;
    if (frame.soft_messages == 0) frame.soft_first_cycle = cycle;
    frame.soft_last_cycle = cycle;
    frame.soft_messages++;
  endfunction

  // One port of one group: lane messages in lane order
  function void vnu_message(bxb_tb_msg_t msgs[]);
    bxb_tb_vec vec;
    u_messages++;
    if (frame == null || !messages_on) return;
    vec = frame.vec;
    if (frame.u_next + lanes > vec.u.size()) begin
      extra(frame, "vnu_out");
      return;
    end
    if (frame.min_max()) min_max_u_messages += lanes;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      bxb_tb_msg_t want = vec.u[frame.u_next+lane];
      if (!msg_equal(msgs[lane], want, vec.nm, 0)) begin
        msg_mismatch(frame, $sformatf(
                     "vnu_out iteration %0d row %0d group %0d port %0d lane %0d",
                     want.iteration,
                     want.row,
                     want.group,
                     want.port,
                     lane
                     ), msgs[lane], want);
      end
    end
    frame.u_next += lanes;
  endfunction

  // Lane of the check order that sits in position `lane` of the monitored
  // beat. Where the monitor sees wr_msg after the write shifter, lane k of a
  // port with shift s is in bank (k + s) mod lanes.
  function int unsigned wr_lane(bxb_tb_vec vec, int unsigned start, int unsigned port,
                                int unsigned lane);
    if (!wr_rotated) return lane;
    return (lane + lanes - frame.code.port_shift(vec.v[start+lanes*port].row, port) % lanes) % lanes;
  endfunction

  // The tag at the divide output names the port of each message, and every
  // port of a group must be written once
  function void wr_message(bxb_tb_msg_t msgs[], int unsigned port);
    bxb_tb_vec   vec;
    int unsigned start;
    int unsigned ports;
    int          match = -1;
    v_messages++;
    foreach (msgs[lane]) begin
      if (msgs[lane].count < ((frame != null) ? frame.vec.nm : 32)) short_messages++;
    end
    if (frame == null || !messages_on) return;
    vec = frame.vec;
    foreach (msgs[lane]) if (msgs[lane].count < vec.nm) frame.short_seen++;
    if (frame.short_seen > 0 && vec.nm == 32) plan_hit[COV_SHORT_MSG] = 1'b1;
    if (frame.v_group >= v_groups(vec)) begin
      extra(frame, "wr_msg");
      return;
    end
    start = group_start(vec, frame.v_group);
    ports = group_size(vec, start) / lanes;
    for (int unsigned index = 0; index < ports; index++) begin
      if (vec.v[start+lanes*index].port == port) match = index;
    end
    if (match < 0 || frame.v_port_used[match]) begin
      mismatch(frame, $sformatf(
               "wr_msg iteration %0d row %0d group %0d: tag port %0d %s",
               vec.v[start].iteration,
               vec.v[start].row,
               vec.v[start].group,
               port,
               (match < 0) ? "is not in the group" : "written twice"
               ));
      return;
    end
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      bxb_tb_msg_t want = vec.v[start+lanes*match+wr_lane(vec, start, match, lane)];
      if (!msg_equal(msgs[lane], want, vec.nm, 1)) begin
        msg_mismatch(frame, $sformatf(
                     "wr_msg iteration %0d row %0d group %0d port %0d, beat lane %0d against lane %0d",
                     want.iteration,
                     want.row,
                     want.group,
                     port,
                     lane,
                     want.lane
                     ), msgs[lane], want);
      end
    end
    if (frame.min_max()) min_max_v_messages += lanes;
    frame.v_port_used[match] = 1;
    frame.v_group_ports_done++;
    if (frame.v_group_ports_done == ports) begin
      frame.v_group++;
      frame.v_group_ports_done = 0;
      foreach (frame.v_port_used[p]) frame.v_port_used[p] = 0;
    end
  endfunction

  // ==========================================================================
  // Message invariants, with or without a trace
  // ==========================================================================
  function void invariants(string interface_name, bxb_tb_msg_t msgs[], bit full_count);
    int unsigned nm = (frame != null) ? frame.vec.nm : 32;
    int unsigned q = (frame != null) ? frame.code.q : 256;
    foreach (msgs[lane]) begin
      bxb_tb_msg_t msg = msgs[lane];
      string where = $sformatf(
          "%s lane %0d%s", interface_name, lane, (frame != null) ? {" in ", frame.name()} : ""
      );
      bit seen[256];
      if (msg.count < 1 || msg.count > nm || (full_count && msg.count != nm)) begin
        fail($sformatf("%s: count %0d with nm %0d", where, msg.count, nm));
        continue;
      end
      if (msg.entry[0][4:0] != 0) fail($sformatf("%s: first LDR %0d", where, msg.entry[0][4:0]));
      foreach (seen[s]) seen[s] = 0;
      for (int unsigned i = 0; i < msg.count; i++) begin
        int unsigned symbol = 32'(msg.entry[i][12:5]);
        if (i > 0 && msg.entry[i][4:0] < msg.entry[i-1][4:0]) begin
          fail($sformatf("%s: entry %0d not sorted", where, i));
        end
        if (symbol >= q) fail($sformatf("%s: symbol %0h outside GF(%0d)", where, symbol, q));
        else if (seen[symbol]) fail($sformatf("%s: symbol %0h twice", where, symbol));
        seen[symbol&255] = 1;
      end
    end
  endfunction
endclass
