// ============================================================================
// bxb_tb_env.svh : testbench environment shared by every test
// ============================================================================

class bxb_tb_env;
  virtual bxb_tb_axil_if        vif;
  bxb_tb_memory                 mem;
  bxb_tb_host                   host;
  bxb_tb_scoreboard             sb;
  bxb_tb_enc_watch              enc;
  bxb_tb_vectors                vectors;
  bxb_tb_rng                    rng;
  string                        test_name;
  int unsigned                  seed;
  longint unsigned              cycle;

  // rings as the host set them up
  longint unsigned              ring_base       [2];
  int unsigned                  ring_log2       [2];
  int unsigned                  ring_prod       [2];
  longint unsigned              cq_base;
  int unsigned                  cq_log2;
  int unsigned                  cq_cons;
  bit                           cq_phase;
  bit                    [31:0] ctrl;
  bxb_tb_region                 ring_region     [2];
  bxb_tb_region                 cq_region;
  bit                    [31:0] irq_status_seen;

  // offset tables as reset or last written, by mode, field and nm
  int unsigned                  offset_now      [2][3][33];
  bit                           offset_known    [2][3][33];

  // completion service
  bit                           in_reset;
  int unsigned                  epoch;
  bit                           service_poll;
  bit                           collecting;
  int unsigned                  irq_events;
  int unsigned                  next_job_id;
  int unsigned                  errors;
  longint unsigned              cpl_done_cycles [$];

  function new(virtual bxb_tb_axil_if vif, int unsigned seed, string test_name, string vector_dir,
               int unsigned lanes);
    string problem;
    this.vif       = vif;
    this.seed      = seed;
    this.test_name = test_name;
    rng            = new(seed);
    mem            = new(seed);
    host           = new(vif, seed);
    sb             = new(mem, lanes);
    enc            = new();
    vectors        = new();
    problem        = vectors.load(vector_dir);
    if (problem != "") fail(problem);
  endfunction

  function void fail(string what);
    errors++;
    // Reported without $error so that one run lists every mismatch; the
    // test ends with $fatal when the count is not zero.
    $display("ERROR %0t %s: %s", $time, test_name, what);
  endfunction

  function int unsigned error_count();
    return errors + host.errors + mem.errors + sb.errors;
  endfunction

  // ==========================================================================
  // Reset and setup
  // ==========================================================================
  // Reset is asserted and released one time unit after a rising edge, like
  // every other input of the design
  task reset_device(int unsigned length);
    @(posedge vif.clk);
    #1;
    in_reset = 1;
    epoch++;
    vif.rst_n = 1'b0;
    repeat (length) @(posedge vif.clk);
    #1;
    host.idle_outputs();
    host.busy = 0;
    sb.device_reset();
    mem.desc_reads.delete();
    vif.rst_n = 1'b1;
    in_reset  = 0;
    ring_prod = '{0, 0};
    cq_cons   = 0;
    cq_phase  = 1;
    ctrl      = 0;
    offset_now   = vectors.offsets;
    offset_known = vectors.offset_given;
  endtask

  // Rings, completion ring, interrupt coalescing, offsets and codes
  task setup(int unsigned ring0_log2 = 4, int unsigned ring1_log2 = 4,
             int unsigned cq_size_log2 = 3, int unsigned irq_count = 2,
             int unsigned irq_timer = 300);
    bxb_tb_region region;
    for (int r = 0; r < 2; r++) begin
      int unsigned log2 = (r == 0) ? ring0_log2 : ring1_log2;
      region         = mem.alloc(KIND_DESC, 64 << log2, $sformatf("ring %0d", r), 64);
      region.ring    = r;
      ring_region[r] = region;
      ring_base[r]   = region.base;
      ring_log2[r]   = log2;
      ring_prod[r]   = 0;
      host.setup_ring(r, region.base, log2);
    end
    region = mem.alloc(KIND_CPL, 16 << cq_size_log2, "completion ring", 16);
    cq_region = region;
    cq_base = region.base;
    cq_log2 = cq_size_log2;
    cq_cons = 0;
    cq_phase = 1;
    mem.fill(cq_base, 16 << cq_size_log2, 8'h00);
    host.setup_cq(cq_base, cq_size_log2);
    host.write_ok(REG_IRQ_COUNT, irq_count);
    host.write_ok(REG_IRQ_TIMER, irq_timer);
    host.write_ok(REG_IRQ_ENABLE, 32'h3);
    program_offsets();
    enable_rings(2'b11);
  endtask

  task enable_rings(bit [1:0] enables);
    ctrl[1:0] = enables;
    host.write_ok(REG_CTRL, ctrl);
  endtask

  // Rewrites the size of a stopped ring, which drops its unfetched jobs
  task clear_ring(int unsigned ring);
    host.setup_ring(ring, ring_base[ring], ring_log2[ring]);
    sb.ring_cleared(ring);
    ring_prod[ring] = 0;
  endtask

  // The min-max table is written only where a vector needs it
  task program_offsets();
    for (int mode = 0; mode < 2; mode++) begin
      for (int f = 0; f < 3; f++) begin
        for (int nm = 4; nm <= 32; nm++) begin
          if (!vectors.offset_given[mode][f][nm]) continue;
          write_offset(mode, f, nm, vectors.offsets[mode][f][nm]);
        end
      end
    end
  endtask

  task write_offset(bit min_max, int unsigned field, int unsigned nm, int unsigned value);
    host.set_offset(field, nm, value, min_max);
    offset_now[min_max][field][nm]   = value;
    offset_known[min_max][field][nm] = 1;
  endtask

  // A decode job takes its offset when it is validated, so the table must
  // already hold the value that the model used for its vector
  function void check_offset(bxb_tb_job job);
    bit mode = job.min_max();
    int unsigned field = job.code.field_code();
    if (job.encode || job.type_field != TYPE_DECODE || job.nm != job.vec.nm || job.nm > 32) return;
    if (!offset_known[mode][field][job.nm]) begin
      fail($sformatf("%s: %s offset of field %0d nm %0d never set", job.name(),
                     mode ? "min-max" : "EMS", field, job.nm));
    end else if (offset_now[mode][field][job.nm] != job.vec.offset) begin
      fail($sformatf("%s: the table holds offset %0d, the model used %0d", job.name(),
                     offset_now[mode][field][job.nm], job.vec.offset));
    end
  endfunction

  task program_code(int unsigned entry, int unsigned code_def);
    host.program_code(entry, vectors.codes[code_def]);
  endtask

  // ==========================================================================
  // Jobs
  // ==========================================================================
  function bxb_tb_vec vec(int unsigned id);
    if (!vectors.vecs.exists(id)) begin
      fail($sformatf("vector %0d is not in the vector set", id));
      return null;
    end
    return vectors.vecs[id];
  endfunction

  // A job for vector id in the ring, reading code table entry `entry`
  function bxb_tb_job make_job(int unsigned id, int unsigned ring, int unsigned entry);
    bxb_tb_job  job = new();
    bxb_tb_code code;
    job.vec         = vec(id);
    code            = vectors.codes[job.vec.code_def];
    job.id          = next_job_id++;
    job.code        = code;
    job.code_entry  = entry;
    job.ring        = ring;
    job.tag         = 32'h7a00_0000 | job.id;
    job.expect_kind = EXPECT_MODEL;
    job.type_field  = TYPE_DECODE;
    job.nm          = job.vec.nm;
    job.iter_max    = job.vec.iter_max;
    job.flags       = job.vec.flags;
    job.llr_len     = job.vec.llr.size();
    job.llr         = mem.alloc(KIND_LLR, job.llr_len, $sformatf("job %0d LLR", job.id));
    mem.load(job.llr.base, job.vec.llr);
    job.dec = mem.alloc(KIND_DEC, code.n(), $sformatf("job %0d decisions", job.id));
    mem.fill(job.dec.base, code.n(), DEC_CANARY);
    if ((job.flags & FLAG_HARQ_IN) != 0) begin
      job.soft_in =
          mem.alloc(KIND_SOFT_IN, code.n() * code.bits(), $sformatf("job %0d soft input", job.id));
      mem.load(job.soft_in.base, job.vec.soft_in);
      job.soft_in_copy = job.vec.soft_in;
    end
    if ((job.flags & FLAG_HARQ_OUT) != 0) begin
      job.soft_out = mem.alloc(KIND_SOFT_OUT, code.n() * code.bits(),
                               $sformatf("job %0d soft output", job.id));
      mem.fill(job.soft_out.base, code.n() * code.bits(), SOFT_CANARY);
    end
    if ((job.flags & FLAG_SYM_OUT) != 0) set_sym(job, job.vec.sym_k);
    return job;
  endfunction

  // SYM_OUT with K entries per record, into a new buffer of canary bytes
  // between guards
  function void set_sym(bxb_tb_job job, int unsigned k);
    job.flags |= FLAG_SYM_OUT;
    job.sym_k = k;
    job.sym = mem.alloc_guarded(KIND_SYM, job.code.n() * sym_stride(k),
                                $sformatf("job %0d symbol output", job.id), SYM_GUARD);
    mem.fill(job.sym.base, job.sym.length, SYM_CANARY);
    job.sym_address = job.sym.base;
  endfunction

  // The flag cleared, with K and the buffer address left in the
  // descriptor, which must then leave the buffer untouched
  function void drop_sym(bxb_tb_job job);
    job.flags &= ~FLAG_SYM_OUT;
  endfunction

  // An encode job for encode vector id. The bits above m of every
  // information byte are random, and the codeword buffer starts as canary.
  function bxb_tb_job make_encode_job(int unsigned id, int unsigned ring, int unsigned entry,
                                      bit in_place = 0);
    bxb_tb_job    job = new();
    bxb_tb_code   code;
    byte unsigned bytes[];
    job.vec = vec(id);
    if (job.vec == null) return null;
    if (!job.vec.encode) fail($sformatf("vector %0d is not an encode vector", id));
    code            = vectors.codes[job.vec.code_def];
    job.id          = next_job_id++;
    job.encode      = 1;
    job.code        = code;
    job.code_entry  = entry;
    job.ring        = ring;
    job.tag         = 32'h6e00_0000 | job.id;
    job.expect_kind = EXPECT_MODEL;
    job.type_field  = TYPE_ENCODE;
    job.info_len    = code.k();
    bytes           = job.vec.info;
    foreach (bytes[i]) bytes[i] |= 8'(rng.range(0, 255)) & ~8'(code.q - 1);
    if (in_place) begin
      job.info = mem.alloc(KIND_INPLACE, code.n(), $sformatf("job %0d codeword in place", job.id));
      mem.fill(job.info.base, code.n(), DEC_CANARY);
      job.cw = job.info;
    end else begin
      job.info = mem.alloc(KIND_INFO, code.k(), $sformatf("job %0d information", job.id));
      job.cw   = mem.alloc(KIND_CW, code.n(), $sformatf("job %0d codeword", job.id));
      mem.fill(job.cw.base, code.n(), DEC_CANARY);
    end
    mem.load(job.info.base, bytes);
    job.cw_address = job.cw.base;
    // the decode-side buffers of the descriptor stay empty
    job.llr = mem.alloc(KIND_LLR, 16, $sformatf("job %0d unused", job.id));
    job.dec = mem.alloc(KIND_DEC, 16, $sformatf("job %0d unused", job.id));
    return job;
  endfunction

  // A decode job of the codeword that an encode job wrote. Its LLRs are the
  // model's LLRs with the sign of each bit of that codeword put back, so the
  // model's decode applies when the codeword equals the model's.
  function bxb_tb_job make_decode_of(bxb_tb_job source, int unsigned id, int unsigned ring,
                                     int unsigned entry);
    bxb_tb_job    job;
    byte unsigned word [];
    byte unsigned llr  [];
    int unsigned  m;
    job = make_job(id, ring, entry);
    if (job == null) return null;
    job.source = source;
    m = job.code.bits();
    if (job.vec.from_encode != int'(source.vec.id) ||
        job.vec.llr_relative.size() != job.code.n() * m) begin
      fail($sformatf("vector %0d does not decode encode vector %0d", id, source.vec.id));
      return job;
    end
    mem.dump(source.cw.base, job.code.n(), word);
    llr = new[job.vec.llr_relative.size()];
    foreach (llr[b]) begin
      byte value = byte'(job.vec.llr_relative[b]);
      if (word[b/m][b%m]) value = -value;
      llr[b] = 8'(value) & 8'h3f;
    end
    mem.load(job.llr.base, llr);
    return job;
  endfunction

  function int unsigned ring_free(int unsigned ring);
    return (1 << ring_log2[ring]) - 1 - sb.in_ring[ring].size();
  endfunction

  // Without the doorbell the descriptor only goes into memory, and a later
  // doorbell() announces it together with the ones after it
  task submit(bxb_tb_job job, bit ring_it = 1);
    byte unsigned bytes[64];
    while (ring_free(job.ring) == 0) @(posedge vif.clk);
    check_offset(job);
    job.slot         = ring_prod[job.ring];
    job.desc_address = ring_base[job.ring] + 64'(64 * job.slot);
    job.descriptor(bytes);
    foreach (bytes[i]) mem.write_byte(job.desc_address + 64'(i), bytes[i]);
    job.submit_cycle = cycle;
    sb.submitted(job);
    ring_prod[job.ring] = (ring_prod[job.ring] + 1) % (1 << ring_log2[job.ring]);
    if (ring_it) doorbell(job.ring);
  endtask

  task doorbell(int unsigned ring);
    host.write_ok(REG_RING_BASE + 32 * ring + RING_PROD, ring_prod[ring]);
  endtask

  task abort(int unsigned ring, int unsigned slot);
    host.write_ok(REG_ABORT, 32'(slot) | (32'(ring) << 8));
  endtask

  // ==========================================================================
  // Completion service
  // ==========================================================================
  function bxb_tb_record_t read_record(int unsigned index);
    bxb_tb_record_t  rec;
    longint unsigned address = cq_base + 64'(16 * index);
    rec.tag        = mem.read32(address);
    rec.status     = 32'(mem.read_byte(address + 64'(4)));
    rec.iterations = 32'(mem.read_byte(address + 64'(5)));
    rec.flags      = mem.read_byte(address + 64'(6));
    rec.ring       = 32'(mem.read_byte(address + 64'(7)));
    rec.slot_word  = {mem.read_byte(address + 64'(9)), mem.read_byte(address + 64'(8))};
    rec.seq_word   = {mem.read_byte(address + 64'(11)), mem.read_byte(address + 64'(10))};
    rec.phase_word = mem.read32(address + 64'(12));
    rec.slot       = 32'(rec.slot_word[7:0]);
    rec.seq        = 32'(rec.seq_word[7:0]);
    rec.phase      = rec.phase_word[31];
    return rec;
  endfunction

  task collect();
    bit [31:0] irq_status;
    bit [31:0] producer;
    int unsigned started = epoch;
    host.read_ok(REG_IRQ_STATUS, irq_status);
    irq_status_seen |= irq_status;
    if (irq_status != 0) host.write_ok(REG_IRQ_STATUS, irq_status);
    host.read_ok(REG_CQ_PROD, producer);
    while (!in_reset && epoch == started && cq_cons != 32'(producer[7:0])) begin
      bxb_tb_record_t rec = read_record(cq_cons);
      if (rec.phase != cq_phase) begin
        fail($sformatf(
             "completion record %0d has phase %b, expected %b", cq_cons, rec.phase, cq_phase));
      end
      sb.take_descriptor_reads(ring_base, ring_log2);
      sb.complete(rec, cycle, cq_base + 64'(16 * cq_cons));
      cq_cons = (cq_cons + 1) % (1 << cq_log2);
      if (cq_cons == 0) cq_phase = !cq_phase;
    end
    if (!in_reset && epoch == started) host.write_ok(REG_CQ_CONS, cq_cons);
  endtask

  // Records are collected on the interrupt, or by polling where a test
  // expects the interrupt to stay low
  task service();
    forever begin
      int unsigned waited = 0;
      while (in_reset || !(vif.irq === 1'b1 || (service_poll && waited >= 200))) begin
        @(posedge vif.clk);
        waited++;
      end
      if (vif.irq === 1'b1) irq_events++;
      collecting = 1;
      collect();
      collecting = 0;
    end
  endtask

  task tick();
    forever begin
      @(posedge vif.clk);
      cycle++;
      sb.take_descriptor_reads(ring_base, ring_log2);
    end
  endtask

  function void frame_start(int unsigned seq);
    sb.take_descriptor_reads(ring_base, ring_log2);
    sb.frame_start(seq);
    if (sb.by_seq.exists(seq)) sb.by_seq[seq].start_cycle = cycle;
  endfunction

  // ==========================================================================
  // Waiting and the end of a test
  // ==========================================================================
  function bit all_done(bxb_tb_job list[$]);
    foreach (list[i]) if (!list[i].done) return 0;
    return 1;
  endfunction

  task wait_jobs(bxb_tb_job list[$], int unsigned cycles_max = 400000);
    int unsigned waited = 0;
    while (!all_done(
        list
    ) && waited < cycles_max) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!all_done(list)) begin
      foreach (list[i]) begin
        if (!list[i].done) fail({list[i].name(), " never completed"});
      end
    end
  endtask

  task wait_all(int unsigned cycles_max = 400000);
    wait_jobs(sb.jobs, cycles_max);
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Counters, rings and idle state after the last completion
  task check_quiet();
    bit [31:0] value;
    bit [31:0] expected[6];
    expected[0] = sb.records;
    expected[1] = sb.status_count[STATUS_DECODE_FAIL];
    expected[2] = sb.status_count[STATUS_CRC_FAIL];
    expected[3] = sb.status_count[STATUS_DESC_BUS_ERR] + sb.status_count[STATUS_DATA_BUS_ERR];
    expected[4] = sb.status_count[STATUS_ABORTED];
    expected[5] = sb.status_count[STATUS_INVALID_DESC] + sb.status_count[STATUS_INVALID_CODE] +
        sb.status_count[STATUS_NOT_ENCODABLE];
    for (int i = 0; i < 6; i++) host.expect_read(REG_CNT_DONE + 32'(4 * i), expected[i]);
    host.expect_read(REG_STATUS, 32'h2, 32'h77);
    for (int r = 0; r < 2; r++) begin
      host.expect_read(REG_RING_BASE + 32'(32 * r) + RING_CONS, ring_prod[r]);
    end
    host.expect_read(REG_CQ_PROD, cq_cons);
  endtask

  // Counters compare against records seen since the last clear
  task clear_counters();
    host.write_ok(REG_CTRL, ctrl | 32'h100);
    sb.records = 0;
    foreach (sb.status_count[i]) sb.status_count[i] = 0;
  endtask

  function void report();
    if (sb.mismatch_list.size() > 0) begin
      $display("%s: mismatching frames", test_name);
      foreach (sb.mismatch_list[i]) $display("  %s", sb.mismatch_list[i]);
    end
    $display(
        "%s: %0d records, status counts %p, %0d early stops, %0d limit failures, %0d CRC checks",
        test_name, sb.records, sb.status_count, sb.early_stops, sb.limit_failures, sb.crc_checks);
    $display(
        "%s: %0d vnu_out and %0d wr_msg port messages, %0d short lane messages, %0d extra, %0d frames",
        test_name, sb.u_messages, sb.v_messages, sb.short_messages, sb.extra_messages,
        sb.frames_started);
    $display("%s: min-max jobs matching the model by field %p", test_name, sb.min_max_matched);
    $display("%s: min-max lane messages, %0d vnu_out and %0d wr_msg", test_name,
             sb.min_max_u_messages, sb.min_max_v_messages);
    $display("%s: symbol outputs matching the model by field and mode %p, %0d left untouched, %0d partial, %0d bursts, at most %0d in flight",
             test_name, sb.sym_matched, sb.sym_untouched, sb.sym_partial, sb.sym_bursts,
             mem.sym_open_max);
  endfunction
endclass

// ============================================================================
// Test base
// ============================================================================
virtual class bxb_tb_test;
  bxb_tb_env env;

  function new(bxb_tb_env env);
    this.env = env;
  endfunction

  pure virtual task run();

  // Submits every job, then waits for them all
  task run_jobs(bxb_tb_job list[$], int unsigned cycles_max = 400000);
    foreach (list[i]) env.submit(list[i]);
    env.wait_jobs(list, cycles_max);
  endtask

  function void check(bit condition, string what);
    if (!condition) env.fail(what);
  endfunction
endclass
