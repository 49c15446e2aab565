// ============================================================================
// tb_dec.sv : decoder core against the fixed-point model trace
// ============================================================================

`include "dec_probes.svh"

module tb_dec;
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
  import bxb_tb_code_pkg::*;
  import tb_dec_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned DETAIL_MAX = 12;
  localparam logic [AXI_ADDR_W-1:0] DEC_BASE = 64'h0000_0040_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] SYM_BASE = 64'h0000_0050_0000_0000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;
  logic                    job_valid;
  logic                    job_ready;
  job_t                    job;
  logic                    result_valid;
  logic                    result_ready;
  result_t                 result;
  logic                    abort_valid;
  logic       [ SEQ_W-1:0] abort_seq;
  logic                    load_valid          [LANES];
  load_beat_t              load_beat           [LANES];
  logic                    load_done;
  logic                    load_free;
  logic                    load_claim;
  logic                    load_release;
  logic       [SYMIDX_W:0] load_limit;
  logic                    load_free_idle;
  logic                    sym_dma_cmd_valid;
  logic                    sym_dma_cmd_ready;
  dma_cmd_t                sym_dma_cmd;
  logic                    sym_dma_wdata_valid;
  logic                    sym_dma_wdata_ready;
  dma_wdata_t              sym_dma_wdata;
  logic                    sym_dma_wrsp_valid;
  logic                    sym_dma_wrsp_ready;
  dma_wrsp_t               sym_dma_wrsp;
  logic                    ct_req_valid;
  ct_req_t                 ct_req;
  logic                    ct_rsp_valid;
  ct_rsp_t                 ct_rsp;
  logic                    dma_cmd_valid;
  logic                    dma_cmd_ready;
  dma_cmd_t                dma_cmd;
  logic                    dma_wdata_valid;
  logic                    dma_wdata_ready;
  dma_wdata_t              dma_wdata;
  logic                    dma_wrsp_valid;
  logic                    dma_wrsp_ready;
  dma_wrsp_t               dma_wrsp;

  bxb_dec #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job                (job),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .abort_valid        (abort_valid),
      .abort_seq          (abort_seq),
      .load_valid         (load_valid),
      .load_beat          (load_beat),
      .load_done          (load_done),
      .load_free          (load_free),
      .load_claim         (load_claim),
      .load_release       (load_release),
      .load_limit         (load_limit),
      .load_free_idle     (load_free_idle),
      .ct_req_valid       (ct_req_valid),
      .ct_req             (ct_req),
      .ct_rsp_valid       (ct_rsp_valid),
      .ct_rsp             (ct_rsp),
      .dma_cmd_valid      (dma_cmd_valid),
      .dma_cmd_ready      (dma_cmd_ready),
      .dma_cmd            (dma_cmd),
      .dma_wdata_valid    (dma_wdata_valid),
      .dma_wdata_ready    (dma_wdata_ready),
      .dma_wdata          (dma_wdata),
      .dma_wrsp_valid     (dma_wrsp_valid),
      .dma_wrsp_ready     (dma_wrsp_ready),
      .dma_wrsp           (dma_wrsp),
      .sym_dma_cmd_valid  (sym_dma_cmd_valid),
      .sym_dma_cmd_ready  (sym_dma_cmd_ready),
      .sym_dma_cmd        (sym_dma_cmd),
      .sym_dma_wdata_valid(sym_dma_wdata_valid),
      .sym_dma_wdata_ready(sym_dma_wdata_ready),
      .sym_dma_wdata      (sym_dma_wdata),
      .sym_dma_wrsp_valid (sym_dma_wrsp_valid),
      .sym_dma_wrsp_ready (sym_dma_wrsp_ready),
      .sym_dma_wrsp       (sym_dma_wrsp)
  );

  // ==========================================================================
  // Vectors, clock, reset and watchdog
  // ==========================================================================
  vector_code  codes        [$];
  dec_frame    frames       [$];
  int          soft_frames  [$];  // frames with SYM_OUT, in order
  string       vector_path;
  int unsigned cycles_max;
  int unsigned errors;
  longint      cycles;
  int unsigned results_seen;
  bit          vectors_ok;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "build/dec/vectors/ci.vec";
    if (!$value$plusargs("max_cycles=%d", cycles_max)) cycles_max = 3_000_000;
    vectors_ok = read_vectors(vector_path, codes, frames);
    if (!vectors_ok || frames.size() == 0) begin
      $display("FAIL tb_dec: cannot read vectors from %s", vector_path);
      $fatal(1, "vectors");
    end
    foreach (frames[f]) if (frames[f].sym_out()) soft_frames.push_back(f);
    $display("tb_dec: %0d frames of %0d codes from %s", frames.size(), codes.size(), vector_path);
  end

  initial begin
    cycles       = 0;
    results_seen = 0;
    clk          = 1'b0;
    forever #5 clk = ~clk;
  end

  // A falling edge at 1 ns, so the asynchronous reset acts before the first clock
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(cycles_max)) begin
      $display("FAIL tb_dec: watchdog after %0d cycles, %0d of %0d results", cycles, results_seen,
               frames.size());
      $fatal(1, "watchdog");
    end
  end

  // Detail lines of the first mismatches, and the frame's error count
  function automatic void mismatch(input int frame_index, input string what);
    errors++;
    if (frame_index >= 0 && frame_index < frames.size()) begin
      frames[frame_index].errors++;
      if (frames[frame_index].errors <= DETAIL_MAX) begin
        $display("ERROR tb_dec: frame %0d (test %0d): %s", frames[frame_index].id,
                 frames[frame_index].test, what);
      end
    end else if (errors <= 40) begin
      $display("ERROR tb_dec: %s", what);
    end
  endfunction

  // ==========================================================================
  // Load half and jobs
  // ==========================================================================
  int started;  // frames whose job handshake has happened

  function automatic logic [AXI_ADDR_W-1:0] sym_address(input dec_frame frame);
    return SYM_BASE + AXI_ADDR_W'(frame.id) * 64'h10_0000;
  endfunction

  function automatic job_t make_job(input dec_frame frame);
    job_t    value;
    vector_code code;
    code                   = codes[frame.code_index];
    value                  = '0;
    value.seq              = SEQ_W'(frame.id + 'h30);
    value.code             = CODE_W'(frame.code_index);
    value.slot             = frame.id[0];
    value.info             = code.info();
    value.nm               = NM_W'(frame.nm);
    value.offset           = offset_t'(frame.offset);
    value.minmax           = frame.flags[4];
    value.iters            = ITER_W'(frame.iter_max);
    value.flags.early_stop = frame.flags[0];
    value.flags.crc_check  = frame.flags[1];
    value.flags.harq_in    = 1'b0;
    value.flags.harq_out   = 1'b0;
    value.flags.sym_out    = frame.sym_out();
    value.dec_addr         = DEC_BASE + AXI_ADDR_W'(frame.id) * 64'h1_0000;
    value.punct_start      = SYMIDX_W'(frame.punct_start);
    value.punct_len        = SYMIDX_W'(frame.punct_len);
    value.short_start      = SYMIDX_W'(frame.short_start);
    value.short_len        = SYMIDX_W'(frame.short_len);
    value.sym_k            = NM_W'(frame.sym_k);
    value.sym_addr         = frame.sym_out() ? sym_address(frame) : '0;
    return value;
  endfunction

  // Lane b writes node a*16 + b, beat by beat, each lane at its own pace
  task automatic load_frame(input dec_frame frame);
    vector_code  code;
    int unsigned beats;
    int unsigned nodes;
    int unsigned step      [LANES];
    int unsigned remaining;
    code      = codes[frame.code_index];
    beats     = (frame.nm + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
    nodes     = code.n() / LANES;
    remaining = LANES;
    foreach (step[b]) step[b] = 0;
    load_claim <= 1'b1;
    @(posedge clk);
    load_claim <= 1'b0;
    while (remaining != 0) begin
      @(posedge clk);
      remaining = 0;
      for (int b = 0; b < LANES; b++) begin
        load_valid[b] <= 1'b0;
        if (step[b] < nodes * beats) begin
          remaining++;
          // A symbol enters the load half only below the load limit
          if ($urandom_range(3) != 0 && (step[b] / beats) * LANES + b < 32'(load_limit)) begin
            int unsigned a;
            int unsigned bt;
            int unsigned n;
            load_beat_t  value;
            a          = step[b] / beats;
            bt         = step[b] % beats;
            n          = a * LANES + b;
            value      = '0;
            value.node = SYMIDX_W'(a);
            value.beat = 1'(bt);
            value.last = (bt == beats - 1);
            value.chan = frame.chan[n];
            for (int i = 0; i < BEAT_ENTRIES; i++) begin
              int unsigned k;
              k = bt * BEAT_ENTRIES + i;
              if (k < frame.nm) begin
                value.entries[i].sym = frame.list_sym[n*frame.nm+k];
                value.entries[i].ldr = frame.list_ldr[n*frame.nm+k];
              end
            end
            load_valid[b] <= 1'b1;
            load_beat[b]  <= value;
            step[b]++;
          end
        end
      end
    end
    @(posedge clk);
    for (int b = 0; b < LANES; b++) load_valid[b] <= 1'b0;
    repeat ($urandom_range(3)) @(posedge clk);
    load_done <= 1'b1;
    @(posedge clk);
    load_done <= 1'b0;
  endtask

  initial begin
    started      = 0;
    job_valid    = 1'b0;
    job          = '0;
    load_done    = 1'b0;
    load_claim   = 1'b0;
    load_release = 1'b0;
    abort_valid  = 1'b0;
    abort_seq    = '0;
    for (int b = 0; b < LANES; b++) begin
      load_valid[b] = 1'b0;
      load_beat[b]  = '0;
    end
    // Reset is high for the first nanosecond, so wait for its release
    #2;
    wait (rst_n === 1'b1);
    // The vector file is read at time zero, before reset ends
    for (int f = 0; f < frames.size(); f++) begin
      @(posedge clk);
      while (load_free !== 1'b1) @(posedge clk);
      load_frame(frames[f]);
      repeat ($urandom_range(4)) @(posedge clk);
      job_valid <= 1'b1;
      job       <= make_job(frames[f]);
      @(posedge clk);
      while (job_ready !== 1'b1) @(posedge clk);
      job_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Code table
  // ==========================================================================
  // The code table answers two cycles after the request
  logic    ct_early_valid;
  ct_rsp_t ct_early;

  always @(posedge clk) begin
    if (!rst_n) begin
      ct_early_valid <= 1'b0;
      ct_early       <= '0;
    end else begin
      ct_early_valid <= 1'b0;
      if (ct_req_valid === 1'b1) begin
        if (started == 0) begin
          mismatch(-1, "code table read before the first frame");
        end else begin
          dec_frame   frame;
          vector_code code;
          frame = frames[started-1];
          code  = codes[frame.code_index];
          if (int'(ct_req.code) != int'(frame.code_index) || ct_req.slot !== frame.id[0] ||
              int'(ct_req.row) >= int'(code.mb)) begin
            mismatch(started - 1, $sformatf(
                     "code table read code %0d slot %0d row %0d, job has code %0d slot %0d mb %0d",
                     ct_req.code,
                     ct_req.slot,
                     ct_req.row,
                     frame.code_index,
                     frame.id[0],
                     code.mb
                     ));
          end
          ct_early_valid <= 1'b1;
          ct_early.code  <= code.info();
          ct_early.row   <= code.row_info(int'(ct_req.row) % code.mb);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ct_rsp_valid <= 1'b0;
      ct_rsp       <= '0;
    end else begin
      ct_rsp_valid <= ct_early_valid;
      ct_rsp       <= ct_early;
    end
  end

  // ==========================================================================
  // Message monitors
  // ==========================================================================
  msg_beat_t vnu_beat[LANES];
  dec_tag_t vnu_tag;
  cnp_beat_t wr_beat[LANES];
  dec_tag_t wr_tag;

  int unsigned vnu_beats;
  int unsigned vnu_count[LANES];
  logic [SYM_W-1:0] vnu_sym[LANES][ENTRY_COUNT];
  logic [LDR_W-1:0] vnu_ldr[LANES][ENTRY_COUNT];
  int unsigned wr_beats;
  int unsigned wr_count[LANES];
  logic [SYM_W-1:0] wr_sym[LANES][ENTRY_COUNT];
  logic [LDR_W-1:0] wr_ldr[LANES][ENTRY_COUNT];
  logic [SYM_W-1:0] wr_decision[LANES];

  int unsigned vnu_group;  // next expected group of the running frame
  int unsigned vnu_port;
  int unsigned wr_group;
  longint unsigned messages_checked;
  int unsigned after_stop;  // lane messages of the iteration after an early stop

  assign vnu_beat = `DEC_VNU_OUT_MSG;
  assign vnu_tag  = `DEC_VNU_OUT_TAG;
  assign wr_beat  = `DEC_WR_MSG_MSG;
  assign wr_tag   = `DEC_WR_MSG_TAG;

  // Sorted by LDR, first LDR 0, symbols distinct and inside the field
  function automatic string message_fault(
      input int unsigned count, input logic [SYM_W-1:0] sym[ENTRY_COUNT],
      input logic [LDR_W-1:0] ldr[ENTRY_COUNT], input int unsigned q);
    if (count == 0) return "";
    if (ldr[0] !== '0) return $sformatf("entry 0 has LDR %0d", ldr[0]);
    for (int unsigned i = 0; i < count; i++) begin
      if ($isunknown(sym[i]) || $isunknown(ldr[i])) return $sformatf("entry %0d unknown", i);
      if (int'(sym[i]) >= int'(q)) return $sformatf("entry %0d symbol %0d >= q", i, sym[i]);
      if (i > 0 && ldr[i] < ldr[i-1])
        return $sformatf("entry %0d LDR %0d after %0d", i, ldr[i], ldr[i-1]);
      for (int unsigned k = 0; k < i; k++) begin
        if (sym[k] == sym[i])
          return $sformatf("entries %0d and %0d share symbol %0d", k, i, sym[i]);
      end
    end
    return "";
  endfunction

  function automatic string entries_text(input int unsigned count,
                                         input logic [SYM_W-1:0] sym[ENTRY_COUNT],
                                         input logic [LDR_W-1:0] ldr[ENTRY_COUNT]);
    string text;
    text = $sformatf("count %0d:", count);
    for (int unsigned i = 0; i < count && i < ENTRY_COUNT; i++) begin
      text = {text, $sformatf(" %0d/%0d", sym[i], ldr[i])};
    end
    return text;
  endfunction

  function automatic string where_text(input dec_group g, input int unsigned lane,
                                       input int unsigned port);
    return $sformatf(
        "iteration %0d layer %0d group %0d lane %0d port %0d%s",
        g.iter,
        g.layer,
        g.group,
        lane,
        port,
        g.optional ? " (after the stop)" : ""
    );
  endfunction

  // Frame boundary: every group that the model decoded must have been seen
  function automatic void close_frame(input int frame_index);
    dec_frame frame;
    if (frame_index < 0) return;
    frame = frames[frame_index];
    if (vnu_group < frame.mandatory) begin
      mismatch(frame_index, $sformatf(
               "vnu_out ended after %0d of %0d groups", vnu_group, frame.mandatory));
    end
    if (wr_group < frame.mandatory) begin
      mismatch(frame_index, $sformatf(
               "wr_msg ended after %0d of %0d groups", wr_group, frame.mandatory));
    end

    // A squashed group still passes its write slot, so a group that left the
    // VNU after the stop is written in full as well. A beat lost at the
    // stop would otherwise end the optional groups unnoticed.
    if (wr_group != vnu_group || vnu_port != 0 ||
        (wr_group < frame.groups.size() && frame.groups[wr_group].wr_done != 0)) begin
      mismatch(frame_index, $sformatf(
               "%0d groups and %0d ports left the VNU, %0d groups and %0d ports written",
               vnu_group,
               vnu_port,
               wr_group,
               (wr_group < frame.groups.size()) ? frame.groups[wr_group].wr_done : 0
               ));
    end
  endfunction

  // Tag of a port: its place, the row weight, the coefficient and the last group mark
  function automatic bit tag_matches(input dec_tag_t tag, input dec_group g,
                                     input int unsigned port);
    vector_code code;
    bit         last;
    code = codes[frames[started-1].code_index];
    if (port >= g.dc) return 1'b0;
    last = g.layer == code.mb - 1 && g.group == code.z / LANES - 1;
    return int'(tag.layer) == int'(g.layer) && int'(tag.group) == int'(g.group) &&
        int'(tag.port) == int'(port) && int'(tag.dc) == int'(g.dc) &&
        int'(tag.h) == int'(code.h[code.block_of(
        g.layer, port
    )]) && tag.iter_last == last;
  endfunction

  function automatic void vnu_message(input dec_tag_t tag);
    dec_frame frame;
    dec_group g;
    string    fault;
    frame = frames[started-1];
    if (vnu_group >= frame.groups.size()) begin
      mismatch(started - 1, $sformatf(
               "vnu_out message past the model's groups (layer %0d group %0d port %0d)",
               tag.layer,
               tag.group,
               tag.port
               ));
      return;
    end
    g = frame.groups[vnu_group];
    if (!tag_matches(tag, g, vnu_port)) begin
      mismatch(started - 1, $sformatf(
               "vnu_out tag layer %0d group %0d port %0d dc %0d h %0d last %b, expected %s dc %0d",
               tag.layer,
               tag.group,
               tag.port,
               tag.dc,
               tag.h,
               tag.iter_last,
               where_text(
                   g, 0, vnu_port
               ),
               g.dc
               ));
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      bit same;
      fault =
          message_fault(vnu_count[lane], vnu_sym[lane], vnu_ldr[lane], codes[frame.code_index].q);
      if (fault != "") begin
        mismatch(started - 1, $sformatf("vnu_out %s: %s", where_text(g, lane, vnu_port), fault));
      end
      same = vnu_count[lane] == g.vnu_count[vnu_port][lane] && vnu_count[lane] == frame.nm;
      for (int unsigned i = 0; i < g.vnu_count[vnu_port][lane] && same; i++) begin
        same = vnu_sym[lane][i] === g.vnu_sym[vnu_port][lane][i] &&
            vnu_ldr[lane][i] === g.vnu_ldr[vnu_port][lane][i];
      end
      if (!same) begin
        mismatch(started - 1, $sformatf(
                 "vnu_out %s expected %s got %s",
                 where_text(
                     g, lane, vnu_port
                 ),
                 entries_text(
                     g.vnu_count[vnu_port][lane],
                     g.vnu_sym[vnu_port][lane],
                     g.vnu_ldr[vnu_port][lane]
                 ),
                 entries_text(
                     vnu_count[lane], vnu_sym[lane], vnu_ldr[lane]
                 )
                 ));
      end
      messages_checked++;
      if (g.optional) after_stop++;
    end
    vnu_port++;
    if (vnu_port >= g.dc) begin
      vnu_port = 0;
      vnu_group++;
    end
  endfunction

  function automatic int unsigned wr_rotation(input vector_code code, input dec_group g,
                                              input int unsigned port);
    if (`DEC_WR_MSG_BANK_ORDER) return code.shift[code.block_of(g.layer, port)] % LANES;
    return 0;
  endfunction

  // The ports of a check leave the CNP in any order. The tag at the divide
  // output names the port, and each port of a group must be written once.
  function automatic void wr_message(input dec_tag_t tag);
    dec_frame    frame;
    vector_code  code;
    dec_group    g;
    string       fault;
    int unsigned port;
    int unsigned rotate;
    bit          last;
    frame = frames[started-1];
    code  = codes[frame.code_index];
    if (wr_group >= frame.groups.size()) begin
      mismatch(started - 1, $sformatf(
               "wr_msg message past the model's groups (layer %0d group %0d)", tag.layer, tag.group
               ));
      return;
    end
    g    = frame.groups[wr_group];
    last = g.layer == code.mb - 1 && g.group == code.z / LANES - 1;
    if (int'(tag.layer) != int'(g.layer) || int'(tag.group) != int'(g.group) ||
        int'(tag.dc) != int'(g.dc) || tag.iter_last != last) begin
      mismatch(started - 1, $sformatf(
               "wr_msg tag layer %0d group %0d dc %0d last %b, expected iteration %0d layer %0d group %0d dc %0d",
               tag.layer,
               tag.group,
               tag.dc,
               tag.iter_last,
               g.iter,
               g.layer,
               g.group,
               g.dc
               ));
    end

    port = int'(tag.port);
    if (port >= g.dc || g.wr_seen[port]) begin
      mismatch(started - 1, $sformatf(
               "wr_msg tag port %0d %s in iteration %0d layer %0d group %0d of %0d ports",
               port,
               (port >= g.dc) ? "out of range" : "written twice",
               g.iter,
               g.layer,
               g.group,
               g.dc
               ));
      return;
    end
    if (int'(tag.h) != int'(code.h[code.block_of(g.layer, port)])) begin
      mismatch(started - 1, $sformatf(
               "wr_msg tag h %0d for port %0d of iteration %0d layer %0d group %0d, expected %0d",
               tag.h,
               port,
               g.iter,
               g.layer,
               g.group,
               code.h[code.block_of(
                   g.layer, port
               )]
               ));
    end

    rotate = wr_rotation(code, g, port);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [$clog2(LANES)-1:0] bank;
      bit                       same;
      bank  = $clog2(LANES)'(lane + rotate);
      fault = message_fault(wr_count[bank], wr_sym[bank], wr_ldr[bank], code.q);
      if (fault == "" && (wr_count[bank] == 0 || wr_count[bank] > frame.nm)) begin
        fault = $sformatf("count %0d", wr_count[bank]);
      end
      if (fault != "") begin
        mismatch(started - 1, $sformatf("wr_msg %s: %s", where_text(g, lane, port), fault));
      end
      same = wr_count[bank] == g.wr_count[port][lane];
      for (int unsigned i = 0; i < g.wr_count[port][lane] && same; i++) begin
        same = wr_sym[bank][i] === g.wr_sym[port][lane][i] &&
            wr_ldr[bank][i] === g.wr_ldr[port][lane][i];
      end
      if (!same) begin
        mismatch(started - 1, $sformatf(
                 "wr_msg %s expected %s got %s",
                 where_text(
                     g, lane, port
                 ),
                 entries_text(
                     g.wr_count[port][lane], g.wr_sym[port][lane], g.wr_ldr[port][lane]
                 ),
                 entries_text(
                     wr_count[bank], wr_sym[bank], wr_ldr[bank]
                 )
                 ));
      end
      if (wr_decision[bank] !== g.decision[port][lane]) begin
        mismatch(started - 1, $sformatf(
                 "decision %s expected %0d got %0d",
                 where_text(
                     g, lane, port
                 ),
                 g.decision[port][lane],
                 wr_decision[bank]
                 ));
      end
      messages_checked++;
      if (g.optional) after_stop++;
    end
    g.wr_seen[port] = 1'b1;
    g.wr_done++;
    if (g.wr_done == g.dc) wr_group++;
  endfunction

  // ==========================================================================
  // CNP issue rate
  // ==========================================================================
  // With +rate the interval between checks at the CNP input is measured in
  // every frame and must not exceed nm + 4 wherever no layer hazard held the
  // scheduler. Hazards are found from the code and the observed write slots,
  // because the scheduler's own pending bits are not probed.
  localparam int unsigned RATE_WARMUP = 12;  // checks skipped at each frame start
  localparam int unsigned RATE_COUNTED_MIN = 50;
  localparam int unsigned RATE_HAZARD_MARGIN = 4;  // cycles from a write slot to a free issue
  localparam int unsigned RATE_TABLE_ENTRIES = CNP_CHECKS;
  localparam int unsigned RATE_RING_ENTRIES = CNP_ENTRIES;

  bit          rate_check;
  longint      rate_issue       [    $];
  longint      rate_start       [    $];
  longint      rate_credit      [    $];
  longint      rate_write       [    $];
  int unsigned rate_layer       [    $];
  int unsigned rate_group       [    $];
  int unsigned rate_dc          [    $];
  int unsigned rate_written;
  int unsigned rate_ports;
  int unsigned rate_frames;
  int unsigned rate_full_frames;
  int unsigned rate_full_issues;
  vnu_req_t    vnu_in_req       [LANES];
  dec_tag_t    vnu_in_tag;
  msg_beat_t   cnp_in_beat      [LANES];
  check_ctl_t  cnp_in_ctl;
  dec_tag_t    cnp_in_tag;

  assign vnu_in_req  = `DEC_VNU_IN_REQ;
  assign vnu_in_tag  = `DEC_VNU_IN_TAG;
  assign cnp_in_beat = `DEC_CNP_IN_MSG;
  assign cnp_in_ctl  = `DEC_CNP_IN_CTL;
  assign cnp_in_tag  = `DEC_CNP_IN_TAG;

  initial begin
    rate_check       = $test$plusargs("rate");
    rate_frames      = 0;
    rate_full_frames = 0;
    rate_full_issues = 0;
  end

  function automatic void rate_open();
    rate_issue.delete();
    rate_start.delete();
    rate_credit.delete();
    rate_write.delete();
    rate_layer.delete();
    rate_group.delete();
    rate_dc.delete();
    rate_written = 0;
    rate_ports   = 0;
  endfunction

  // Issue is taken from the scheduler's issue pulse, and the layer and group
  // of each issue from the first beat of its port 0 at the VNU, in order
  function automatic void rate_sample();
    int unsigned check;
    if (`DEC_SCHED_ISSUE === 1'b1) rate_issue.push_back(cycles);
    if (`DEC_VNU_IN_VALID === 1'b1 && vnu_in_req[0].first && vnu_in_tag.port == '0) begin
      rate_layer.push_back(int'(vnu_in_tag.layer));
      rate_group.push_back(int'(vnu_in_tag.group));
      rate_dc.push_back(int'(vnu_in_tag.dc));
      for (int p = 0; p < PORT_COUNT; p++) rate_write.push_back(-1);
    end

    if (`DEC_CNP_IN_VALID === 1'b1 && cnp_in_beat[0].first && cnp_in_ctl.port == '0) begin
      check = rate_start.size();
      if (check >= rate_issue.size() || int'(cnp_in_tag.layer) != rate_layer[check] ||
          int'(cnp_in_tag.group) != rate_group[check]) begin
        mismatch(
            started - 1, $sformatf(
            "CNP input layer %0d group %0d out of issue order", cnp_in_tag.layer, cnp_in_tag.group
            ));
      end
      rate_start.push_back(cycles);
    end

    if (`DEC_CNP_CREDIT === 1'b1) rate_credit.push_back(cycles);

    // Checks leave the CNP in order, the ports of one check in any order
    if (`DEC_WR_MSG_VALID === 1'b1 && wr_beat[0].last) begin
      check = rate_written;
      if (check >= rate_issue.size() || int'(wr_tag.layer) != rate_layer[check] ||
          int'(wr_tag.group) != rate_group[check] || int'(wr_tag.port) >= rate_dc[check]) begin
        mismatch(started - 1, $sformatf(
                 "write slot of layer %0d group %0d port %0d out of check order",
                 wr_tag.layer,
                 wr_tag.group,
                 wr_tag.port
                 ));
      end else begin
        rate_write[check*PORT_COUNT+int'(wr_tag.port)] = cycles;
        rate_ports++;
        if (rate_ports == rate_dc[check]) begin
          rate_written++;
          rate_ports = 0;
        end
      end
    end
  endfunction

  // Credits: table entries, or input-ring entries over the block of nm entries
  function automatic int unsigned rate_credits(input int unsigned nm);
    int unsigned block;
    block = (nm <= 4) ? 4 : (nm <= 8) ? 8 : (nm <= 16) ? 16 : 32;
    return (RATE_RING_ENTRIES / block < RATE_TABLE_ENTRIES) ? RATE_RING_ENTRIES / block :
        RATE_TABLE_ENTRIES;
  endfunction

  // Node of one lane and port of check k, as placed by the code
  function automatic int unsigned rate_node(input vector_code code, input int unsigned k,
                                            input int unsigned port, input int unsigned lane);
    int b;
    b = code.block_of(rate_layer[k], port);
    return code.col[b] * code.z + (LANES * rate_group[k] + lane + code.shift[b]) % code.z;
  endfunction

  function automatic void rate_close(input int frame_index);
    dec_frame    frame;
    vector_code  code;
    int unsigned checks;
    int unsigned limit;
    int unsigned credits;
    longint      last_write    [];
    longint      ready         [];
    int          last_reader   [];
    int unsigned run_start;
    int unsigned distinct_run;
    int unsigned full_issues;
    int unsigned full_counted;
    longint      full_gap_min;
    longint      full_gap_max;
    longint      full_loop_max;
    int unsigned in_flight     [];
    int unsigned run_first     [];
    bit          could_fill;
    int unsigned counted;
    int unsigned held;
    int unsigned over;
    int unsigned early;
    longint      interval;
    longint      interval_min;
    longint      interval_max;
    longint      interval_sum;
    longint      release_min;
    longint      release_max;
    longint      loop_max;
    longint      offset_min;
    longint      offset_max;
    int unsigned in_flight_max;
    longint      issue_gap;
    longint      issue_min;
    longint      issue_max;
    int unsigned issue_over;
    int unsigned issue_early;
    int unsigned run;
    int unsigned run_max;
    if (!rate_check || frame_index < 0) return;
    frame   = frames[frame_index];
    code    = codes[frame.code_index];
    checks  = rate_issue.size();
    limit   = frame.nm + 4;
    credits = rate_credits(frame.nm);
    rate_frames++;

    if (rate_layer.size() != checks || rate_start.size() != checks ||
        rate_credit.size() != checks || rate_written != checks || rate_ports != 0) begin
      mismatch(frame_index, $sformatf(
               "rate: %0d issues, %0d groups at the VNU, %0d CNP inputs, %0d credits, %0d checks written",
               checks,
               rate_layer.size(),
               rate_start.size(),
               rate_credit.size(),
               rate_written
               ));
      return;
    end

    // Last write slot of every node before each check
    last_write = new[code.n()];
    ready      = new[checks];
    foreach (last_write[n]) last_write[n] = -1;
    for (int unsigned k = 0; k < checks; k++) begin
      ready[k] = -1;
      for (int unsigned p = 0; p < rate_dc[k]; p++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          int unsigned node;
          node = rate_node(code, k, p, lane);
          if (last_write[node] > ready[k]) ready[k] = last_write[node];
        end
      end
      for (int unsigned p = 0; p < rate_dc[k]; p++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          last_write[rate_node(code, k, p, lane)] = rate_write[k*PORT_COUNT+p];
        end
      end
    end

    // Longest run of consecutive checks that read distinct nodes. Credits
    // are the only limit on such a run, so the credits must fill when it is
    // as long as they are.
    last_reader = new[code.n()];
    foreach (last_reader[n]) last_reader[n] = -1;
    run_first    = new[checks];
    run_start    = 0;
    distinct_run = 0;
    for (int unsigned k = 0; k < checks; k++) begin
      for (int unsigned p = 0; p < rate_dc[k]; p++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          int unsigned node;
          node = rate_node(code, k, p, lane);
          if (last_reader[node] >= int'(run_start)) run_start = last_reader[node] + 1;
          last_reader[node] = k;
        end
      end
      run_first[k] = run_start;
      if (k - run_start + 1 > distinct_run) distinct_run = k - run_start + 1;
    end

    // Checks in flight at each issue, this one included
    in_flight = new[checks];
    for (int unsigned k = 0; k < checks; k++) begin
      in_flight[k] = 1;
      for (int unsigned j = 0; j < k; j++) if (rate_credit[j] > rate_issue[k]) in_flight[k]++;
    end

    // Intervals after the warm-up whose check was free of hazards in time
    counted      = 0;
    held         = 0;
    over         = 0;
    early        = 0;
    interval_min = longint'(limit) * 1000;
    interval_max = 0;
    interval_sum = 0;
    release_min  = longint'(limit) * 1000;
    release_max  = 0;
    issue_min    = longint'(limit) * 1000;
    issue_max    = 0;
    issue_over   = 0;
    issue_early  = 0;
    run          = 1;
    run_max      = 1;
    full_counted = 0;
    full_gap_min = longint'(limit) * 1000;
    full_gap_max = 0;
    for (int unsigned k = 1; k < checks; k++) begin
      interval  = rate_start[k] - rate_start[k-1];
      issue_gap = rate_issue[k] - rate_issue[k-1];
      if (interval < longint'(limit)) early++;
      if (issue_gap < longint'(limit)) issue_early++;
      run = (issue_gap == longint'(limit)) ? run + 1 : 1;
      if (run > run_max) run_max = run;
      if (k < RATE_WARMUP) continue;
      if (ready[k] + longint'(RATE_HAZARD_MARGIN) > rate_issue[k-1] + longint'(limit)) begin
        held++;
        if (rate_issue[k] - ready[k] < release_min) release_min = rate_issue[k] - ready[k];
        if (rate_issue[k] - ready[k] > release_max) release_max = rate_issue[k] - ready[k];
        continue;
      end
      counted++;
      interval_sum += interval;
      if (interval < interval_min) interval_min = interval;
      if (interval > interval_max) interval_max = interval;
      if (interval > longint'(limit)) over++;
      if (issue_gap < issue_min) issue_min = issue_gap;
      if (issue_gap > issue_max) issue_max = issue_gap;
      if (issue_gap > longint'(limit)) issue_over++;

      // Issues that follow one at full credits
      if (in_flight[k-1] == credits) begin
        full_counted++;
        if (issue_gap < full_gap_min) full_gap_min = issue_gap;
        if (issue_gap > full_gap_max) full_gap_max = issue_gap;
      end
    end

    // Credit loop and checks in flight at each issue
    loop_max      = 0;
    offset_min    = rate_start[0] - rate_issue[0];
    offset_max    = offset_min;
    in_flight_max = 0;
    full_issues   = 0;
    full_loop_max = 0;
    for (int unsigned k = 0; k < checks; k++) begin
      if (rate_credit[k] - rate_issue[k] > loop_max) loop_max = rate_credit[k] - rate_issue[k];
      if (rate_start[k] - rate_issue[k] < offset_min) offset_min = rate_start[k] - rate_issue[k];
      if (rate_start[k] - rate_issue[k] > offset_max) offset_max = rate_start[k] - rate_issue[k];
      if (in_flight[k] > in_flight_max) in_flight_max = in_flight[k];
      if (in_flight[k] == credits) begin
        full_issues++;
        if (rate_credit[k] - rate_issue[k] > full_loop_max) begin
          full_loop_max = rate_credit[k] - rate_issue[k];
        end
      end
    end

    $display(
        "tb_dec: rate frame %0d GF(%0d) nm %0d %s: interval %0d/%0.2f/%0d (min/mean/max) over %0d of %0d intervals, limit %0d",
        frame.id, code.q, frame.nm, frame.flags[4] ? "min-max" : "EMS",
        (counted != 0) ? interval_min : 0,
        (counted != 0) ? real'(interval_sum) / real'(counted) : 0.0, interval_max, counted,
        checks - 1, limit);
    $display(
        "tb_dec: rate frame %0d: issue interval at the scheduler %0d to %0d over the same intervals, longest run of %0d checks at nm + 4",
        frame.id, (counted != 0) ? issue_min : 0, issue_max, run_max);
    $display(
        "tb_dec: rate frame %0d: %0d held by a layer hazard (issued %0d to %0d cycles after the write), issue to CNP input %0d to %0d cycles",
        frame.id, held, (held != 0) ? release_min : 0, release_max, offset_min, offset_max);
    $display(
        "tb_dec: rate frame %0d: issue to credit at most %0d cycles against %0d (%0d credits), at most %0d checks in flight",
        frame.id, loop_max, credits * limit, credits, in_flight_max);
    $display(
        "tb_dec: rate frame %0d: %0d consecutive checks on distinct nodes at most, %0d issues at full credits, interval after them %0d to %0d over %0d hazard-free intervals, their issue to credit at most %0d",
        frame.id, distinct_run, full_issues, (full_counted != 0) ? full_gap_min : 0, full_gap_max,
        full_counted, full_loop_max);

    if (counted < RATE_COUNTED_MIN) begin
      mismatch(frame_index, $sformatf(
               "rate: only %0d intervals free of hazards after the warm-up, %0d needed",
               counted,
               RATE_COUNTED_MIN
               ));
    end
    if (over != 0) begin
      mismatch(frame_index, $sformatf(
               "rate: %0d intervals above nm + 4 = %0d, the longest %0d cycles",
               over,
               limit,
               interval_max
               ));
    end
    if (early != 0) begin
      mismatch(frame_index, $sformatf(
               "rate: %0d checks entered the CNP less than nm + 4 = %0d cycles apart", early, limit
               ));
    end
    if (issue_over != 0 || issue_early != 0) begin
      mismatch(frame_index, $sformatf(
               "rate: issue interval at the scheduler %0d to %0d, %0d above and %0d below nm + 4 = %0d",
               issue_min,
               issue_max,
               issue_over,
               issue_early,
               limit
               ));
    end
    if (in_flight_max > credits) begin
      mismatch(frame_index, $sformatf(
               "rate: %0d checks in flight with %0d credits", in_flight_max, credits));
    end
    // The credits can fill when a check leads as many checks on distinct
    // nodes as credits and its loop is longer than the intervals of the
    // others. Which checks lead such a run depends on the data, so full
    // credits are required once over the run.
    could_fill = 1'b0;
    for (int unsigned k = 0; k + credits <= checks; k++) begin
      if (run_first[k+credits-1] <= k &&
          rate_credit[k] - rate_issue[k] > longint'((credits - 1) * limit)) begin
        could_fill = 1'b1;
      end
    end
    if (could_fill) rate_full_frames++;
    rate_full_issues += full_issues;
    if (distinct_run >= credits && !could_fill) begin
      $display(
          "tb_dec: rate frame %0d: credits cannot fill, no check that leads %0d checks on distinct nodes takes more than %0d cycles to its credit",
          frame.id, credits, (credits - 1) * limit);
    end
    if (distinct_run > credits && full_issues != 0 && full_counted == 0) begin
      mismatch(frame_index, $sformatf(
               "rate: no hazard-free interval after an issue at %0d checks in flight", credits));
    end
    if (loop_max > longint'(credits * limit)) begin
      mismatch(frame_index, $sformatf(
               "rate: issue to credit %0d cycles exceeds %0d credits of nm + 4", loop_max, credits
               ));
    end
  endfunction

  // Beats are gathered per lane, entry i of beat k being entry 16k + i
  always @(posedge clk) begin
    if (!rst_n) begin
      vnu_beats = 0;
      wr_beats  = 0;
      rate_open();
    end else begin
      if (job_valid === 1'b1 && job_ready === 1'b1) begin
        close_frame(started - 1);
        rate_close(started - 1);
        rate_open();
        started   = started + 1;
        vnu_group = 0;
        vnu_port  = 0;
        wr_group  = 0;
        vnu_beats = 0;
        wr_beats  = 0;
      end
      if (rate_check && started > 0) rate_sample();

      if (`DEC_VNU_OUT_VALID === 1'b1 && `DEC_SOFT_BUSY !== 1'b1) begin
        if (started == 0) begin
          mismatch(-1, "vnu_out before the first frame");
        end else begin
          if (vnu_beat[0].first) vnu_beats = 0;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            vnu_count[lane] = int'(vnu_beat[lane].count);
            for (int unsigned i = 0; i < BEAT_ENTRIES; i++) begin
              if (vnu_beats * BEAT_ENTRIES + i < ENTRY_COUNT) begin
                vnu_sym[lane][vnu_beats*BEAT_ENTRIES+i] = vnu_beat[lane].entries[i].sym;
                vnu_ldr[lane][vnu_beats*BEAT_ENTRIES+i] = vnu_beat[lane].entries[i].ldr;
              end
            end
          end
          vnu_beats = vnu_beats + 1;
          if (vnu_beat[0].last) vnu_message(vnu_tag);
        end
      end

      if (`DEC_WR_MSG_VALID === 1'b1) begin
        if (started == 0) begin
          mismatch(-1, "wr_msg before the first frame");
        end else begin
          if (wr_beat[0].first) wr_beats = 0;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            wr_count[lane] = int'(wr_beat[lane].count);
            if (wr_beat[0].first) wr_decision[lane] = wr_beat[lane].decision;
            for (int unsigned i = 0; i < BEAT_ENTRIES; i++) begin
              if (wr_beats * BEAT_ENTRIES + i < ENTRY_COUNT) begin
                wr_sym[lane][wr_beats*BEAT_ENTRIES+i] = wr_beat[lane].entries[i].sym;
                wr_ldr[lane][wr_beats*BEAT_ENTRIES+i] = wr_beat[lane].entries[i].ldr;
              end
            end
          end
          wr_beats = wr_beats + 1;
          if (wr_beat[0].last) wr_message(wr_tag);
        end
      end
    end
  end

  // ==========================================================================
  // CNP output held at an early stop
  // ==========================================================================
  // With early stop the decoder holds the CNP output from the last beat of an
  // iteration until the zero test answers (zero_wait). A stall counts as
  // holding a beat when out_valid is high and out_ready low at the bxb_cnp
  // output in one of its cycles, the answer cycle included.
  int unsigned     stall_count;  // zero-test stalls of early-stop frames
  int unsigned     stall_held;
  longint unsigned stall_held_cycles;
  int unsigned     stop_count;  // early stops, before the iteration limit
  int unsigned     stop_held;
  int unsigned     stop_fell;  // beat already valid as out_ready fell
  longint unsigned stop_held_cycles;
  int unsigned     stall_cycles;  // of the running stall
  int unsigned     stall_beat_cycles;
  bit              stall_fell;
  bit              cnp_ready_before;
  int unsigned     answers;  // zero tests of the running frame
  int              answer_frame;

  initial begin
    stall_count       = 0;
    stall_held        = 0;
    stall_held_cycles = 0;
    stop_count        = 0;
    stop_held         = 0;
    stop_fell         = 0;
    stop_held_cycles  = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles      = 0;
      stall_beat_cycles = 0;
      stall_fell        = 1'b0;
      cnp_ready_before  = 1'b0;
      answers           = 0;
      answer_frame      = -1;
    end else if (started > 0) begin
      bit held;
      held = `DEC_CNP_OUT_VALID === 1'b1 && `DEC_CNP_OUT_READY !== 1'b1;
      if (answer_frame != started - 1) begin
        answer_frame = started - 1;
        answers      = 0;
      end

      if (`DEC_ZERO_WAIT === 1'b1 || `DEC_ZERO_VALID === 1'b1) begin
        if (stall_cycles == 0) stall_fell = held && cnp_ready_before;
        stall_cycles++;
        if (held) stall_beat_cycles++;
      end

      if (`DEC_ZERO_VALID === 1'b1) begin
        dec_frame frame;
        frame = frames[started-1];
        answers++;
        if (frame.flags[0]) begin
          stall_count++;
          if (stall_beat_cycles != 0) stall_held++;
          stall_held_cycles += stall_beat_cycles;
          if (`DEC_ZERO_ALL === 1'b1 && answers < frame.iter_max) begin
            stop_count++;
            if (stall_beat_cycles != 0) stop_held++;
            if (stall_fell) stop_fell++;
            stop_held_cycles += stall_beat_cycles;
          end
        end
        stall_cycles      = 0;
        stall_beat_cycles = 0;
        stall_fell        = 1'b0;
      end
      cnp_ready_before = `DEC_CNP_OUT_READY === 1'b1;
    end
  end

  // Early stops the model predicts for the vectors
  function automatic int unsigned early_stops_expected();
    int unsigned count;
    count = 0;
    foreach (frames[f]) begin
      if (frames[f].flags[0] && frames[f].exp_success && frames[f].exp_iters < frames[f].iter_max) begin
        count++;
      end
    end
    return count;
  endfunction

  // ==========================================================================
  // Decision writes
  // ==========================================================================
  int unsigned       cmd_frames;  // commands accepted
  int unsigned       data_frames;  // frames whose data has fully arrived
  int unsigned       data_beat;
  int unsigned       rsp_frames;  // write responses given
  int unsigned       rsp_wait;
  logic        [7:0] written                                             [$][];

  initial begin
    cmd_frames  = 0;
    data_frames = 0;
    data_beat   = 0;
    rsp_frames  = 0;
    rsp_wait    = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_cmd_ready   <= 1'b0;
      dma_wdata_ready <= 1'b0;
      dma_wrsp_valid  <= 1'b0;
      dma_wrsp        <= '0;
    end else begin
      dma_cmd_ready   <= $urandom_range(2) != 0;
      dma_wdata_ready <= $urandom_range(3) != 0;

      if (dma_cmd_valid === 1'b1 && dma_cmd_ready) begin
        if (cmd_frames >= frames.size()) begin
          mismatch(-1, "decision write command past the last frame");
        end else begin
          dec_frame frame;
          frame = frames[cmd_frames];
          if (dma_cmd.addr !== DEC_BASE + AXI_ADDR_W'(frame.id) * 64'h1_0000 ||
              int'(dma_cmd.beats) != int'(codes[frame.code_index].n() / 16)) begin
            mismatch(cmd_frames, $sformatf(
                     "decision command addr %h beats %0d", dma_cmd.addr, dma_cmd.beats));
          end
        end
        cmd_frames++;
      end

      if (dma_wdata_valid === 1'b1 && dma_wdata_ready) begin
        if (data_frames >= frames.size()) begin
          mismatch(-1, "decision data past the last frame");
        end else begin
          dec_frame    frame;
          int unsigned beats;
          frame = frames[data_frames];
          beats = codes[frame.code_index].n() / 16;
          if (data_beat == 0) begin
            logic [7:0] fresh[];
            fresh = new[codes[frame.code_index].n()];
            written.push_back(fresh);
          end
          for (int i = 0; i < 16; i++) begin
            written[data_frames][data_beat*16+i] = dma_wdata.data[8*i+:8];
          end
          if (dma_wdata.last !== (data_beat == beats - 1)) begin
            mismatch(data_frames, $sformatf(
                     "decision beat %0d of %0d has last %b", data_beat, beats, dma_wdata.last));
          end
          data_beat++;
          if (data_beat == beats) begin
            data_beat = 0;
            data_frames++;
          end
        end
      end

      // One response per command, after its data, with SLVERR where the frame asks
      if (dma_wrsp_valid && dma_wrsp_ready === 1'b1) begin
        dma_wrsp_valid <= 1'b0;
        rsp_frames++;
        rsp_wait = $urandom_range(12);
      end else if (!dma_wrsp_valid && rsp_frames < data_frames && rsp_frames < cmd_frames) begin
        if (rsp_wait == 0) begin
          dma_wrsp_valid <= 1'b1;
          dma_wrsp.err   <= frames[rsp_frames].dma_err;
        end else begin
          rsp_wait--;
        end
      end
    end
  end

  // ==========================================================================
  // Symbol output writes
  // ==========================================================================
  int unsigned       sym_cmd_frames;
  int unsigned       sym_data_frames;
  int unsigned       sym_data_beat;
  int unsigned       sym_rsp_frames;
  int unsigned       sym_rsp_wait;
  int unsigned       soft_checked;  // symbol records compared
  logic        [7:0] sym_written                              [$][];

  initial begin
    sym_cmd_frames  = 0;
    sym_data_frames = 0;
    sym_data_beat   = 0;
    sym_rsp_frames  = 0;
    sym_rsp_wait    = 0;
    soft_checked    = 0;
  end

  function automatic int unsigned sym_beats(input dec_frame frame);
    return codes[frame.code_index].n() * frame.sym_stride() / 16;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_dma_cmd_ready   <= 1'b0;
      sym_dma_wdata_ready <= 1'b0;
      sym_dma_wrsp_valid  <= 1'b0;
      sym_dma_wrsp        <= '0;
    end else begin
      sym_dma_cmd_ready   <= $urandom_range(2) != 0;
      sym_dma_wdata_ready <= $urandom_range(3) != 0;

      // The decisions of a flagged frame are written ahead of its symbol output
      if (sym_dma_cmd_valid === 1'b1 && sym_dma_cmd_ready) begin
        if (sym_cmd_frames >= soft_frames.size()) begin
          mismatch(-1, "symbol output command of an unflagged frame");
        end else begin
          int                           frame_index;
          logic        [AXI_ADDR_W-1:0] address;
          int unsigned                  beats;
          frame_index = soft_frames[sym_cmd_frames];
          address     = sym_address(frames[frame_index]);
          beats       = sym_beats(frames[frame_index]);
          if (sym_dma_cmd.addr !== address || int'(sym_dma_cmd.beats) != int'(beats)) begin
            mismatch(frame_index, $sformatf(
                     "symbol output command addr %h beats %0d, expected %h and %0d",
                     sym_dma_cmd.addr,
                     sym_dma_cmd.beats,
                     address,
                     beats
                     ));
          end
          if (cmd_frames <= frame_index) begin
            mismatch(frame_index, "symbol output command ahead of the decision command");
          end
        end
        sym_cmd_frames++;
      end

      if (sym_dma_wdata_valid === 1'b1 && sym_dma_wdata_ready) begin
        if (sym_data_frames >= soft_frames.size()) begin
          mismatch(-1, "symbol output data of an unflagged frame");
        end else begin
          int          frame_index;
          int unsigned beats;
          frame_index = soft_frames[sym_data_frames];
          beats       = sym_beats(frames[frame_index]);
          if (sym_data_beat == 0) begin
            logic [7:0] fresh[];
            fresh = new[beats * 16];
            sym_written.push_back(fresh);
          end
          for (int i = 0; i < 16; i++) begin
            sym_written[sym_data_frames][sym_data_beat*16+i] = sym_dma_wdata.data[8*i+:8];
          end
          if (sym_dma_wdata.last !== (sym_data_beat == beats - 1)) begin
            mismatch(frame_index, $sformatf(
                     "symbol output beat %0d of %0d has last %b",
                     sym_data_beat,
                     beats,
                     sym_dma_wdata.last
                     ));
          end
          sym_data_beat++;
          if (sym_data_beat == beats) begin
            sym_data_beat = 0;
            sym_data_frames++;
          end
        end
      end

      // One response per command, after its data
      if (sym_dma_wrsp_valid && sym_dma_wrsp_ready === 1'b1) begin
        sym_dma_wrsp_valid <= 1'b0;
        sym_rsp_frames++;
        sym_rsp_wait = $urandom_range(12);
      end else if (!sym_dma_wrsp_valid && sym_rsp_frames < sym_data_frames &&
                   sym_rsp_frames < sym_cmd_frames) begin
        if (sym_rsp_wait == 0) begin
          sym_dma_wrsp_valid <= 1'b1;
          sym_dma_wrsp.err   <= 1'b0;
        end else begin
          sym_rsp_wait--;
        end
      end
    end
  end

  // Every record against E(n) of the model: count, gamma, sym_k entries with
  // those past the count 0, and 0 padding
  function automatic void check_soft(input int frame_index, input int unsigned position);
    dec_frame    frame;
    vector_code  code;
    int unsigned stride;
    frame  = frames[frame_index];
    code   = codes[frame.code_index];
    stride = frame.sym_stride();
    for (int unsigned s = 0; s < code.n(); s++) begin
      logic        [      7:0] record  [];
      logic        [      7:0] expected[];
      logic        [SYM_W-1:0] got_sym [ENTRY_COUNT];
      logic        [LDR_W-1:0] got_ldr [ENTRY_COUNT];
      int unsigned             count;
      int unsigned             kept;
      bit                      wrong;
      string                   fault;
      record   = new[stride];
      expected = new[stride];
      foreach (record[b]) begin
        record[b]   = sym_written[position][s*stride+b];
        expected[b] = 8'd0;
      end
      count       = frame.soft_count[s];
      expected[0] = 8'(count);
      expected[1] = 8'(frame.soft_gamma[s]);
      for (int unsigned i = 0; i < frame.sym_k && i < count; i++) begin
        expected[2+2*i] = frame.soft_sym[s*frame.nm+i];
        expected[3+2*i] = 8'(frame.soft_ldr[s*frame.nm+i]);
      end
      soft_checked++;
      wrong = 1'b0;
      foreach (record[b]) if (record[b] !== expected[b]) wrong = 1'b1;
      if (wrong) begin
        string got_text;
        string exp_text;
        got_text = "";
        exp_text = "";
        for (int unsigned b = 0; b < 2 + 2 * frame.sym_k; b++) begin
          got_text = {got_text, $sformatf(" %0h", record[b])};
          exp_text = {exp_text, $sformatf(" %0h", expected[b])};
        end
        for (int unsigned b = 2 + 2 * frame.sym_k; b < stride; b++) begin
          if (record[b] !== 8'd0) got_text = {got_text, $sformatf(" pad %0d:%0h", b, record[b])};
        end
        mismatch(frame_index, $sformatf("symbol record %0d:%s, expected%s", s, got_text, exp_text));
        continue;
      end

      // Independent of the model: a list of 1 to nm entries, sorted and distinct
      kept = count < frame.sym_k ? count : frame.sym_k;
      foreach (got_sym[i]) begin
        got_sym[i] = '0;
        got_ldr[i] = '0;
      end
      for (int unsigned i = 0; i < kept; i++) begin
        got_sym[i] = SYM_W'(record[2+2*i]);
        got_ldr[i] = LDR_W'(record[3+2*i]);
      end
      fault = message_fault(kept, got_sym, got_ldr, code.q);
      if (count == 0 || count > frame.nm || count > code.q || record[1] > 8'd31) begin
        fault = $sformatf("count %0d gamma %0d", count, record[1]);
      end
      if (fault != "") mismatch(frame_index, $sformatf("symbol record %0d: %s", s, fault));
    end
  endfunction

  // ==========================================================================
  // Results
  // ==========================================================================
  // soft_written belongs to the load stage and is not judged here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void check_result(input int frame_index, input result_t value);
    dec_frame    frame;
    vector_code  code;
    status_e     status;
    bit          success;
    int unsigned weight;
    frame  = frames[frame_index];
    code   = codes[frame.code_index];

    status = frame.dma_err ? ST_BUS_ERR : status_e'(frame.exp_status);
    if (value.seq !== SEQ_W'(frame.id + 'h30) || value.status !== status ||
        int'(value.iters) != int'(frame.exp_iters)) begin
      mismatch(frame_index, $sformatf(
               "result seq %0d status %0d iterations %0d, expected seq %0d status %0d iterations %0d",
               value.seq,
               value.status,
               value.iters,
               frame.id + 'h30,
               status,
               frame.exp_iters
               ));
    end
    if (!frame.dma_err && value.crc_ok !== (frame.flags[1] && frame.exp_cpl[1])) begin
      mismatch(frame_index, $sformatf("result crc_ok %b", value.crc_ok));
    end

    if (frame.sym_out()) begin
      int position[$];
      position = soft_frames.find_first_index(x) with (x == frame_index);
      if (position.size() == 0 || position[0] >= sym_rsp_frames) begin
        mismatch(frame_index, "result before the response to its symbol output");
      end else begin
        check_soft(frame_index, position[0]);
      end
    end

    if (frame_index >= written.size()) begin
      mismatch(frame_index, "result before its decisions were written");
      return;
    end
    for (int unsigned s = 0; s < code.n(); s++) begin
      if (written[frame_index][s] !== frame.decisions[s]) begin
        mismatch(frame_index, $sformatf(
                 "decision of symbol %0d expected %0d got %0d",
                 s,
                 frame.decisions[s],
                 written[frame_index][s]
                 ));
      end
      if (frame.shortened(s) && written[frame_index][s] !== 8'd0) begin
        mismatch(frame_index, $sformatf(
                 "shortened symbol %0d decided %0d", s, written[frame_index][s]));
      end
      if ((written[frame_index][s] >> code.m) != 0) begin
        mismatch(frame_index, $sformatf(
                 "symbol %0d byte %h has bits above the field", s, written[frame_index][s]));
      end
    end

    // Independent of the model: the syndrome is zero exactly on success
    weight = code.syndrome_weight(written[frame_index]);
    if (!frame.dma_err) begin
      success = value.status == ST_OK || value.status == ST_CRC_FAIL;
      if (success != (weight == 0)) begin
        mismatch(frame_index, $sformatf(
                 "status %0d with %0d nonzero syndromes", value.status, weight));
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      result_ready <= $urandom_range(3) != 0;
      if (result_valid === 1'b1 && result_ready) begin
        if (results_seen >= frames.size()) begin
          mismatch(-1, "result past the last frame");
        end else begin
          check_result(results_seen, result);
        end
        results_seen++;
      end
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  initial begin
    string failing;
    errors           = 0;
    messages_checked = 0;
    after_stop       = 0;
    wait (rst_n === 1'b1);
    wait (results_seen == frames.size() && frames.size() != 0);
    repeat (200) @(posedge clk);
    close_frame(started - 1);
    rate_close(started - 1);
    if (rate_check && rate_full_frames != 0 && rate_full_issues == 0) begin
      mismatch(-1, $sformatf(
               "rate: credits never full, though %0d frames could fill them", rate_full_frames));
    end
    if (rate_check) begin
      $display("tb_dec: rate: %0d issues at full credits in %0d frames that could fill them",
               rate_full_issues, rate_full_frames);
    end
    if (rate_check && rate_frames != frames.size()) begin
      mismatch(-1, $sformatf("rate measured in %0d of %0d frames", rate_frames, frames.size()));
    end
    if (cmd_frames != frames.size() || data_frames != frames.size() ||
        rsp_frames != frames.size()) begin
      mismatch(-1, $sformatf(
               "decision writes: %0d commands, %0d data, %0d responses",
               cmd_frames,
               data_frames,
               rsp_frames
               ));
    end
    if (messages_checked == 0) mismatch(-1, "no message was compared");
    if (sym_cmd_frames != soft_frames.size() || sym_data_frames != soft_frames.size() ||
        sym_rsp_frames != soft_frames.size()) begin
      mismatch(-1, $sformatf(
               "symbol output of %0d flagged frames: %0d commands, %0d data, %0d responses",
               soft_frames.size(),
               sym_cmd_frames,
               sym_data_frames,
               sym_rsp_frames
               ));
    end
    if (soft_frames.size() != 0 && soft_checked == 0) mismatch(-1, "no symbol record was compared");

    // Early stops with a held CNP beat, required whenever the vectors stop early
    $display(
        "tb_dec: CNP output held at %0d of %0d early stops for %0d cycles, out_ready fell under the beat at %0d, held at %0d of %0d zero-test stalls for %0d cycles",
        stop_held, stop_count, stop_held_cycles, stop_fell, stall_held, stall_count,
        stall_held_cycles);
    if (stop_count != early_stops_expected()) begin
      mismatch(
          -1, $sformatf(
          "%0d early stops at the zero test, the model has %0d", stop_count, early_stops_expected()
          ));
    end
    if (early_stops_expected() != 0 && stop_held == 0) begin
      mismatch(-1, "no early stop fell while the CNP output held a beat");
    end

    failing = "";
    foreach (frames[f]) begin
      $display("tb_dec: frame %0d test %0d nm %0d iterations %0d status %0d: %0d mismatches",
               frames[f].id, frames[f].test, frames[f].nm, frames[f].exp_iters,
               frames[f].exp_status, frames[f].errors);
      if (frames[f].errors != 0) failing = {failing, $sformatf(" %0d", frames[f].id)};
    end
    $display("tb_dec: %0d lane messages compared in %0d cycles, %0d of them after a stop",
             messages_checked, cycles, after_stop);
    $display("tb_dec: %0d symbol records compared in %0d flagged frames", soft_checked,
             soft_frames.size());
    if (errors == 0) begin
      $display("PASS tb_dec");
    end else begin
      $display("tb_dec: mismatching frames:%s", failing);
      $display("FAIL tb_dec: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
    $finish;
  end

endmodule
