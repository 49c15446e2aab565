// ============================================================================
// test_encode.svh : encode jobs among decode jobs, then decodes of each codeword
// ============================================================================

// Code definition d goes to entry d. Encode vectors that have a decode
// vector of their codeword are the main jobs; the other encodable ones are
// spares for the abort, the bus errors and the encode in place.
class test_encode extends bxb_tb_test;
  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  task wait_reads(bxb_tb_job job);
    int unsigned waited = 0;
    while (job.info.reads_issued == 0 && waited < 50000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(job.info.reads_issued != 0, {job.name(), ": information never read"});
  endtask

  virtual task run();
    bxb_tb_job   list       [$];
    bxb_tb_job   mains      [$];
    bxb_tb_job   follow     [$];
    bxb_tb_job   job;
    bxb_tb_job   held;
    int unsigned spares     [$];
    int unsigned plain      [$];
    int unsigned decode_of  [int unsigned];
    bit [15:0]   encodable;
    bit [31:0]   value;
    bit          field_ok   [3];
    bit          weight3_ok;
    bit          dense_ok;
    int unsigned ring = 0;
    int unsigned open_at_abort;

    env.setup();
    foreach (env.vectors.codes[d]) begin
      env.program_code(d, d);
      if (env.vectors.codes[d].encodable) encodable[d] = 1'b1;
    end
    env.host.read_ok(REG_CT_ENCODABLE, value);
    check(value[15:0] == encodable, $sformatf(
          "CT_ENCODABLE %h, the model's rule gives %h", value[15:0], encodable));

    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vectors.vecs[id];
      if (vec.from_encode >= 0) decode_of[vec.from_encode] = id;
      else if (!vec.encode) plain.push_back(id);
    end
    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vectors.vecs[id];
      if (vec.encode && !decode_of.exists(id) && vec.status == STATUS_OK) spares.push_back(id);
    end
    check(spares.size() >= 4 && plain.size() >= 2, "vector set lacks spares or decode jobs");
    if (spares.size() < 4 || plain.size() < 2) return;

    // encode jobs on both rings, with decode jobs among them
    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vectors.vecs[id];
      if (!vec.encode || (decode_of.exists(id) == 0 && vec.status == STATUS_OK)) continue;
      job = env.make_encode_job(id, ring, vec.code_def);
      list.push_back(job);
      if (decode_of.exists(id)) mains.push_back(job);
      ring ^= 1;
      if (list.size() == 3) list.push_back(env.make_job(plain[0], 1, env.vec(plain[0]).code_def));
      if (list.size() == 9) list.push_back(env.make_job(plain[1], 0, env.vec(plain[1]).code_def));
    end
    run_jobs(list);

    // a decode of every codeword at a high Eb/N0
    foreach (mains[i]) begin
      if (mains[i].record.status != STATUS_OK) begin
        env.fail({mains[i].name(), ": no codeword to decode"});
        continue;
      end
      follow.push_back(env.make_decode_of(mains[i], decode_of[mains[i].vec.id], i % 2,
                                          mains[i].code_entry));
    end
    run_jobs(follow);

    // abort while the information is being read, bus errors, refused jobs,
    // an encode in place and a decode job among them
    list.delete();
    held = env.make_encode_job(spares[0], 0, 0);
    held.info.hold_reads = 1;
    held.expect_kind = EXPECT_ABORTED;
    env.submit(held);
    list.push_back(held);
    wait_reads(held);
    open_at_abort = held.info.reads_open();
    env.abort(held.ring, held.slot);
    env.wait_cycles(50);
    held.info.hold_reads = 0;

    job = env.make_encode_job(spares[1], 1, 0);
    job.info.read_errors = 1;
    job.expect_kind = EXPECT_INFO_READ_ERROR;
    list.push_back(job);
    job = env.make_encode_job(spares[2], 0, 0);
    job.cw.write_errors = 1;
    job.expect_kind = EXPECT_CW_WRITE_ERROR;
    list.push_back(job);
    list.push_back(env.make_job(plain[0], 1, env.vec(plain[0]).code_def));
    list.push_back(env.make_encode_job(spares[3], 1, 0, 1));
    job = env.make_encode_job(spares[0], 0, 0);
    job.info_len += 16;
    job.expect_kind = EXPECT_INVALID_DESC;
    list.push_back(job);
    job = env.make_encode_job(spares[1], 1, 15);
    job.expect_kind = EXPECT_INVALID_CODE;
    list.push_back(job);
    job = env.make_encode_job(spares[2], 0, 0);
    job.cw_address += 8;
    job.expect_kind = EXPECT_INVALID_DESC;
    list.push_back(job);
    foreach (list[i]) if (list[i] != held) env.submit(list[i]);
    env.wait_jobs(list);
    env.check_quiet();
    if (open_at_abort > 0 && held.record.status == STATUS_ABORTED) plan_hit[COV_ENC_ABORT_READ] = 1'b1;

    // the flag follows the active slot: entry 0 takes a code that is not
    // encodable, and an encode job on it is refused
    list.delete();
    foreach (env.vectors.vecs[id]) begin
      bxb_tb_vec vec = env.vectors.vecs[id];
      if (vec.encode && list.size() == 0 &&
          env.vectors.codes[vec.code_def].name == "gf64_singular_z16_n64") begin
        env.program_code(0, vec.code_def);
        list.push_back(env.make_encode_job(id, 1, 0));
      end
    end
    check(list.size() == 1, "no encode vector of the singular code");
    env.host.read_ok(REG_CT_ENCODABLE, value);
    check(value[15:0] == (encodable & 16'hfffe), $sformatf(
          "CT_ENCODABLE %h after entry 0 took a code that is not encodable", value[15:0]));
    run_jobs(list);

    // every case of the plan was met
    foreach (mains[i]) begin
      if (mains[i].record.status == STATUS_OK) begin
        field_ok[mains[i].code.field_code()] = 1;
        if (mains[i].code.column_weight(mains[i].code.nb - mains[i].code.mb) == 3) weight3_ok = 1;
        if (mains[i].code.name == "gf256_dense_z64_n512") dense_ok = 1;
      end
    end
    check(field_ok[0] && field_ok[1] && field_ok[2], "a field has no encoded codeword");
    check(weight3_ok, "no codeword of a weight-3 first parity column");
    check(dense_ok, "no codeword of the dense inverse code");
    check(env.sb.status_count[STATUS_NOT_ENCODABLE] >= 3, "fewer than three NOT_ENCODABLE records");
    check(env.sb.information_checked == mains.size(), $sformatf(
          "%0d of %0d codewords decoded back to their information", env.sb.information_checked,
          mains.size()));
  endtask
endclass
