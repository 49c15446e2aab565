// ============================================================================
// test_minmax.svh : min-max decode jobs in every field
// ============================================================================

// Code definition d goes to entry d. Offsets that differ from the reset
// values are written before any job is submitted, and the encode jobs carry
// flag bit 4 in their descriptors.
class test_minmax extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  function int unsigned field_of(bxb_tb_vec vec);
    return env.vectors.codes[vec.code_def].field_code();
  endfunction

  // Table values that the vectors were made with
  task write_offsets(ref bxb_tb_vec written[$]);
    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vectors.vecs[id];
      bit mode = vec.min_max();
      if (vec.encode || env.offset_now[mode][field_of(vec)][vec.nm] == vec.offset) continue;
      env.write_offset(mode, field_of(vec), vec.nm, vec.offset);
      written.push_back(vec);
    end
  endtask

  // Each table keeps its own nibble
  task read_offset(bit min_max, int unsigned field, int unsigned nm, int unsigned value);
    bit [31:0] address = (min_max ? REG_OFFSET_MM : REG_OFFSET) + 32'(32 * field + 4 * (nm / 8));
    bit [31:0] mask = 32'(4'hf) << (4 * (nm % 8));
    env.host.expect_read(address, 32'(value) << (4 * (nm % 8)), mask);
  endtask

  virtual task run();
    bxb_tb_job   list       [$];
    bxb_tb_vec   written    [$];
    bit          saturated;
    bit          full_list;
    bit          rewritten;
    int unsigned encode_flags[2] = '{FLAG_MIN_MAX, 255};
    int unsigned encodes = 0;

    env.setup();
    foreach (env.vectors.codes[d]) env.program_code(d, d);
    write_offsets(written);
    check(written.size() > 0, "no vector runs with a written offset_mm");

    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vectors.vecs[id];
      bxb_tb_job job;
      if (vec.encode) begin
        job = env.make_encode_job(id, encodes % 2, vec.code_def);
        job.encode_flags = encode_flags[encodes%2];
        encodes++;
      end else begin
        job = env.make_job(id, id % 2, vec.code_def);
      end
      list.push_back(job);
    end
    check(encodes == 2, $sformatf("%0d encode vectors, two expected", encodes));
    run_jobs(list);
    env.check_quiet();

    foreach (written[i]) begin
      bit mode = written[i].min_max();
      int unsigned field = field_of(written[i]);
      int unsigned nm = written[i].nm;
      read_offset(mode, field, nm, written[i].offset);
      if (env.offset_known[!mode][field][nm]) begin
        read_offset(!mode, field, nm, env.offset_now[!mode][field][nm]);
      end
    end

    // every corner of the plan met the model
    foreach (list[i]) begin
      bxb_tb_job job = list[i];
      bit clean = job.done && job.mismatches == 0;
      if (job.encode) begin
        check(clean && job.record.status == STATUS_OK, {job.name(), ": flag bit 4 changed it"});
        continue;
      end
      if (!job.min_max() || !clean) continue;
      if (job.nm == job.code.q) full_list = 1;
      if (job.vec.offset == 15) saturated = 1;
      if (job.vec.offset != env.vectors.offsets[1][job.code.field_code()][job.nm]) rewritten = 1;
    end
    foreach (env.sb.min_max_matched[f]) begin
      check(env.sb.min_max_matched[f] > 0, $sformatf("no min-max job of field %0d matched", f));
    end
    check(full_list, "no min-max job at nm = q matched the model");
    check(saturated, "no min-max job at offset_mm 15 matched the model");
    check(rewritten, "no min-max job with a written offset_mm matched the model");

    // The netlist keeps no message nets, so only the RTL compares traces
    if (env.sb.messages_on) begin
      check(env.sb.min_max_u_messages > 0 && env.sb.min_max_v_messages > 0,
            "no message of a min-max job was compared");
    end
  endtask
endclass
