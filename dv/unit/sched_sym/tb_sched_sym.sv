// ============================================================================
// tb_sched_sym.sv : symbol record readout against the record format
// ============================================================================

module tb_sched_sym;

  import bxb_pkg::*;
  import bxb_sched_pkg::*;

  localparam int unsigned LANES = CFG_DEFAULT.lanes;
  localparam int unsigned NODES = CFG_DEFAULT.n_max / LANES;
  localparam int unsigned CYCLES_MAX = 400000;

  logic clk;
  logic rst_n;
  logic start;
  frame_rec_t rec;
  logic done;
  logic err;
  logic rd_valid;
  sym_rd_req_t rd_req;
  beat_t rd_entries;
  soft_rec_t rd_rec;
  logic active;
  logic active_half;
  logic [SYMIDX_W:0] pos;
  logic readout_end;
  logic dma_cmd_valid;
  logic dma_cmd_ready;
  dma_cmd_t dma_cmd;
  logic dma_wdata_valid;
  logic dma_wdata_ready;
  dma_wdata_t dma_wdata;
  logic dma_wrsp_valid;
  logic dma_wrsp_ready;
  dma_wrsp_t dma_wrsp;

  // Intrinsic words of both halves, entries and the record of word beat 0
  beat_t words[2][LANES][NODES][2];
  soft_rec_t infos[2][LANES][NODES];
  field_e half_field[2];

  int unsigned errors;
  int unsigned checks;
  int unsigned cycles;
  int unsigned ready_pct;
  int unsigned cmd_ready_pct;
  logic [7:0] expected_bytes[$];
  int unsigned beats_seen;
  int unsigned first_beat_cycle;
  int unsigned last_beat_cycle;
  bit cmd_seen;
  bit last_seen;
  int unsigned ends_seen;
  bit rsp_err;
  int unsigned syms;
  int unsigned k_list[] = '{1, 7, 8, 15, 16, 17, 23, 24, 31, 32, 5, 20};

  bxb_sched_sym dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .rec            (rec),
      .done           (done),
      .err            (err),
      .rd_valid       (rd_valid),
      .rd_req         (rd_req),
      .rd_entries     (rd_entries),
      .rd_rec         (rd_rec),
      .active         (active),
      .active_half    (active_half),
      .pos            (pos),
      .readout_end    (readout_end),
      .dma_cmd_valid  (dma_cmd_valid),
      .dma_cmd_ready  (dma_cmd_ready),
      .dma_cmd        (dma_cmd),
      .dma_wdata_valid(dma_wdata_valid),
      .dma_wdata_ready(dma_wdata_ready),
      .dma_wdata      (dma_wdata),
      .dma_wrsp_valid (dma_wrsp_valid),
      .dma_wrsp_ready (dma_wrsp_ready),
      .dma_wrsp       (dma_wrsp)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL sched_sym: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("sched_sym: %s (cycle %0d)", what, cycles);
  endtask

  // ==========================================================================
  // Readout port, data SYM_RD_LATENCY cycles after the request
  // ==========================================================================
  logic        req_valid_q[SYM_RD_LATENCY];
  sym_rd_req_t req_q      [SYM_RD_LATENCY];

  always @(posedge clk) begin
    req_valid_q[0] <= rst_n && rd_valid;
    req_q[0]       <= rd_req;
    for (int unsigned stage = 1; stage < SYM_RD_LATENCY; stage++) begin
      req_valid_q[stage] <= req_valid_q[stage-1];
      req_q[stage]       <= req_q[stage-1];
    end
  end

  // Between reads the port shows other words, as the shared register would
  always_comb begin
    sym_rd_req_t req;
    req = req_q[SYM_RD_LATENCY-1];
    if (req_valid_q[SYM_RD_LATENCY-1] === 1'b1) begin
      rd_entries = words[req.half][req.bank][req.node][req.beat];
      rd_rec     = infos[req.half][req.bank][req.node];
    end else begin
      rd_entries = words[!req.half][0][0][0];
      rd_rec     = infos[!req.half][0][0];
    end
  end

  // A word read must belong to a record not yet counted as read
  always @(posedge clk) begin
    if (rst_n && rd_valid) begin
      checks++;
      if (rd_req.half !== rec.half) begin
        fail("read of the wrong half");
      end
      if (32'(rd_req.node) * LANES + 32'(rd_req.bank) < 32'(pos)) begin
        fail($sformatf(
             "read of symbol %0d below the position %0d",
             32'(rd_req.node) * LANES + 32'(rd_req.bank),
             pos
             ));
      end
      if (rd_req.beat && rec.sym_k <= 6'd16) begin
        fail("second word read at K <= 16");
      end
    end
  end

  // ==========================================================================
  // DMA client
  // ==========================================================================
  always @(posedge clk) begin
    #1;
    dma_cmd_ready   = ($urandom_range(99) < cmd_ready_pct);
    dma_wdata_ready = ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_cmd_valid && dma_cmd_ready) begin
        checks++;
        if (cmd_seen) begin
          fail("second command");
        end
        if (dma_cmd.addr !== rec.sym_addr || 32'(dma_cmd.beats) * 16 != expected_bytes.size()) begin
          fail($sformatf(
               "command %h of %0d beats, expected %h of %0d",
               dma_cmd.addr,
               dma_cmd.beats,
               rec.sym_addr,
               expected_bytes.size() / 16
               ));
        end
        cmd_seen <= 1'b1;
      end
      if (dma_wdata_valid && dma_wdata_ready) begin
        if (beats_seen == 0) begin
          first_beat_cycle <= cycles;
        end
        last_beat_cycle <= cycles;
        for (int unsigned byte_index = 0; byte_index < 16; byte_index++) begin
          logic [7:0] expected;
          checks++;
          expected = expected_bytes[beats_seen*16+byte_index];
          if (dma_wdata.data[byte_index*8+:8] !== expected) begin
            fail($sformatf(
                 "beat %0d byte %0d is %h, expected %h",
                 beats_seen,
                 byte_index,
                 dma_wdata.data[byte_index*8+:8],
                 expected
                 ));
          end
        end
        checks++;
        if (dma_wdata.last !== ((beats_seen + 1) * 16 == expected_bytes.size())) begin
          fail($sformatf("last flag %b on beat %0d", dma_wdata.last, beats_seen));
        end
        if (dma_wdata.last) begin
          last_seen <= 1'b1;
        end
        beats_seen <= beats_seen + 1;
      end
      if (readout_end) begin
        checks++;
        ends_seen <= ends_seen + 1;
        if (32'(pos) != syms || active) begin
          fail($sformatf("readout end at position %0d of %0d", pos, syms));
        end
      end
    end
  end

  // ==========================================================================
  // Expected records, from the record format
  // ==========================================================================
  task automatic fill_half(input logic which, input int unsigned count_mode, input field_e field);
    half_field[which] = field;
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      for (int unsigned node = 0; node < NODES; node++) begin
        for (int unsigned beat = 0; beat < 2; beat++) begin
          for (int unsigned entry = 0; entry < BEAT_ENTRIES; entry++) begin
            words[which][bank][node][beat][entry].sym =
                8'($urandom_range(0, (1 << field_bits(field)) - 1));
            words[which][bank][node][beat][entry].ldr = 5'($urandom);
          end
        end
        case (count_mode)
          0:       infos[which][bank][node].count = 6'($urandom_range(1, 32));
          1:       infos[which][bank][node].count = 6'd32;
          default: infos[which][bank][node].count = 6'($urandom_range(1, 4));
        endcase
        infos[which][bank][node].gamma = 5'($urandom);
      end
    end
  endtask

  task automatic build_expected(input logic which, input int unsigned k, input int unsigned n);
    int unsigned stride;
    stride = 16 * ((2 + 2 * k + 15) / 16);
    expected_bytes.delete();
    for (int unsigned symbol = 0; symbol < n; symbol++) begin
      int unsigned bank;
      int unsigned node;
      logic [7:0] record[];
      soft_rec_t info;
      bank   = symbol % LANES;
      node   = symbol / LANES;
      info   = infos[which][bank][node];
      record = new[stride];
      foreach (record[i]) record[i] = 8'h00;
      record[0] = 8'(info.count);
      record[1] = 8'(info.gamma);
      for (int unsigned i = 0; i < k; i++) begin
        if (i < info.count) begin
          entry_t entry;
          entry         = words[which][bank][node][i/16][i%16];
          record[2+2*i] = entry.sym;
          record[3+2*i] = 8'(entry.ldr);
        end
      end
      foreach (record[i]) expected_bytes.push_back(record[i]);
    end
  endtask

  // ==========================================================================
  // Frames
  // ==========================================================================
  task automatic run_frame(input logic which, input int unsigned k, input int unsigned nb,
                           input zsel_e zsel, input int unsigned pct, input bit bus_err,
                           input bit rate_check);
    int unsigned beats;
    syms = nb * 16 * (int'(zsel) + 1);
    build_expected(which, k, syms);
    beats         = expected_bytes.size() / 16;

    ready_pct     = pct;
    cmd_ready_pct = pct;
    cmd_seen      = 1'b0;
    last_seen     = 1'b0;
    beats_seen    = 0;
    ends_seen     = 0;
    rsp_err       = bus_err;

    @(posedge clk);
    #2;
    rec          = '0;
    rec.half     = which;
    rec.field    = half_field[which];
    rec.nb       = 7'(nb);
    rec.zsel     = zsel;
    rec.sym_out  = 1'b1;
    rec.sym_k    = 6'(k);
    rec.sym_addr = 64'h0000_0080_0000_0000 + 64'($urandom_range(0, 4095)) * 16;
    start        = 1'b1;
    @(posedge clk);
    #2;
    start = 1'b0;

    // Response some cycles after the last beat
    while (!(last_seen && beats_seen == beats)) begin
      @(posedge clk);
    end
    repeat ($urandom_range(0, 20)) @(posedge clk);
    #2;
    dma_wrsp_valid = 1'b1;
    dma_wrsp.err   = bus_err;
    // The response is taken at the edge that finds ready high, and done
    // follows in the cycle after that edge
    do @(posedge clk); while (!dma_wrsp_ready);
    #2;
    dma_wrsp_valid = 1'b0;
    checks++;
    if (!done || err !== bus_err) begin
      fail($sformatf("done %b err %b after the response, expected 1 %b", done, err, bus_err));
    end
    checks++;
    if (ends_seen != 1 || !cmd_seen || beats_seen != beats) begin
      fail($sformatf(
           "%0d readout ends, command %b, %0d of %0d beats", ends_seen, cmd_seen, beats_seen, beats
           ));
    end
    if (rate_check) begin
      checks++;
      if (last_beat_cycle - first_beat_cycle + 1 != beats) begin
        fail($sformatf(
             "K %0d: %0d beats took %0d cycles", k, beats, last_beat_cycle - first_beat_cycle + 1));
      end else begin
        $display("sched_sym: K %0d N %0d, %0d beats in %0d cycles", k, syms, beats,
                 last_beat_cycle - first_beat_cycle + 1);
      end
    end
  endtask

  initial begin
    rst_n          = 1'b0;
    start          = 1'b0;
    rec            = '0;
    dma_wrsp_valid = 1'b0;
    dma_wrsp       = '0;
    errors         = 0;
    checks         = 0;
    cycles         = 0;
    ready_pct      = 100;
    cmd_ready_pct  = 100;
    fill_half(1'b0, 0, GF256);
    fill_half(1'b1, 1, GF64);
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Full rate with a DMA that takes every beat, N = 576
    run_frame(1'b0, 1, 36, Z16, 100, 1'b0, 1'b1);
    run_frame(1'b1, 16, 36, Z16, 100, 1'b0, 1'b1);
    run_frame(1'b0, 32, 36, Z16, 100, 1'b0, 1'b1);

    // Every stride, short counts, both halves, stalls and errors
    fill_half(1'b1, 2, GF16);
    foreach (k_list[i]) begin
      run_frame(1'(i), k_list[i], 2 + i % 3, zsel_e'(i % 4), 30 + 10 * (i % 7), (i % 4) == 3, 1'b0);
    end

    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("PASS sched_sym (%0d checks, %0d cycles)", checks, cycles);
    end else begin
      $display("FAIL sched_sym: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
