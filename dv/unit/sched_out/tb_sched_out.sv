// ============================================================================
// tb_sched_out.sv : output stage order, responses and status
// ============================================================================

module tb_sched_out;

  import bxb_pkg::*;
  import bxb_sched_pkg::*;

  localparam int unsigned OUT_SYMS = BEAT_ENTRIES;
  localparam int unsigned OUT_WORD_W = $clog2(CFG_DEFAULT.n_max / OUT_SYMS);
  localparam int unsigned CYCLES_MAX = 200000;
  localparam int unsigned FIELD_Q = 64;  // every frame is in GF(64)

  logic                         clk;
  logic                         rst_n;
  logic                         rec_valid;
  logic                         rec_ready;
  frame_rec_t                   rec;
  logic        [           1:0] half_busy;
  logic                         out_half;
  logic                         out_rd_valid;
  logic        [OUT_WORD_W-1:0] out_rd_word;
  sym_t                         out_rd_sym          [OUT_SYMS];
  logic                         dma_cmd_valid;
  logic                         dma_cmd_ready;
  dma_cmd_t                     dma_cmd;
  logic                         dma_wdata_valid;
  logic                         dma_wdata_ready;
  dma_wdata_t                   dma_wdata;
  logic                         dma_wrsp_valid;
  logic                         dma_wrsp_ready;
  dma_wrsp_t                    dma_wrsp;
  logic                         sym_rd_valid;
  sym_rd_req_t                  sym_rd_req;
  beat_t                        sym_rd_entries;
  soft_rec_t                    sym_rd_rec;
  logic                         sym_active;
  logic                         sym_half;
  logic        [    SYMIDX_W:0] sym_pos;
  logic                         readout_end;
  logic                         sym_dma_cmd_valid;
  logic                         sym_dma_cmd_ready;
  dma_cmd_t                     sym_dma_cmd;
  logic                         sym_dma_wdata_valid;
  logic                         sym_dma_wdata_ready;
  dma_wdata_t                   sym_dma_wdata;
  logic                         sym_dma_wrsp_valid;
  logic                         sym_dma_wrsp_ready;
  dma_wrsp_t                    sym_dma_wrsp;
  logic                         result_valid;
  logic                         result_ready;
  result_t                      result;

  int unsigned                  errors;
  int unsigned                  checks;
  int unsigned                  cycles;

  // Per frame
  bit                           dec_err;
  bit                           sym_err;
  int unsigned                  dec_beats;
  int unsigned                  sym_beats;
  int unsigned                  dec_taken;
  int unsigned                  sym_taken;
  int unsigned                  dec_cmds;
  int unsigned                  sym_cmds;
  int unsigned                  ends;
  bit                           dec_rsp_given;
  bit                           sym_rsp_given;
  int unsigned                  dec_rsp_delay;
  int unsigned                  sym_rsp_delay;

  bxb_sched_out dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rec_valid          (rec_valid),
      .rec_ready          (rec_ready),
      .rec                (rec),
      .half_busy          (half_busy),
      .out_half           (out_half),
      .out_rd_valid       (out_rd_valid),
      .out_rd_word        (out_rd_word),
      .out_rd_sym         (out_rd_sym),
      .dma_cmd_valid      (dma_cmd_valid),
      .dma_cmd_ready      (dma_cmd_ready),
      .dma_cmd            (dma_cmd),
      .dma_wdata_valid    (dma_wdata_valid),
      .dma_wdata_ready    (dma_wdata_ready),
      .dma_wdata          (dma_wdata),
      .dma_wrsp_valid     (dma_wrsp_valid),
      .dma_wrsp_ready     (dma_wrsp_ready),
      .dma_wrsp           (dma_wrsp),
      .sym_rd_valid       (sym_rd_valid),
      .sym_rd_req         (sym_rd_req),
      .sym_rd_entries     (sym_rd_entries),
      .sym_rd_rec         (sym_rd_rec),
      .sym_active         (sym_active),
      .sym_half           (sym_half),
      .sym_pos            (sym_pos),
      .readout_end        (readout_end),
      .sym_dma_cmd_valid  (sym_dma_cmd_valid),
      .sym_dma_cmd_ready  (sym_dma_cmd_ready),
      .sym_dma_cmd        (sym_dma_cmd),
      .sym_dma_wdata_valid(sym_dma_wdata_valid),
      .sym_dma_wdata_ready(sym_dma_wdata_ready),
      .sym_dma_wdata      (sym_dma_wdata),
      .sym_dma_wrsp_valid (sym_dma_wrsp_valid),
      .sym_dma_wrsp_ready (sym_dma_wrsp_ready),
      .sym_dma_wrsp       (sym_dma_wrsp),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result)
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
      $display("FAIL sched_out: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("sched_out: %s (cycle %0d)", what, cycles);
  endtask

  // ==========================================================================
  // Memory ports with random contents
  // ==========================================================================
  always @(posedge clk) begin
    for (int unsigned i = 0; i < OUT_SYMS; i++) begin
      out_rd_sym[i] <= sym_t'($urandom);
    end
    for (int unsigned i = 0; i < BEAT_ENTRIES; i++) begin
      sym_rd_entries[i].sym <= sym_t'($urandom_range(0, FIELD_Q - 1));
      sym_rd_entries[i].ldr <= ldr_t'($urandom);
    end
    sym_rd_rec.count <= count_t'($urandom_range(1, 32));
    sym_rd_rec.gamma <= ldr_t'($urandom);
  end

  // ==========================================================================
  // DMA clients, each answers once its beats are in
  // ==========================================================================
  always @(posedge clk) begin
    #1;
    dma_cmd_ready       = ($urandom_range(99) < 60);
    dma_wdata_ready     = ($urandom_range(99) < 70);
    sym_dma_cmd_ready   = ($urandom_range(99) < 60);
    sym_dma_wdata_ready = ($urandom_range(99) < 70);
    result_ready        = ($urandom_range(99) < 50);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_cmd_valid && dma_cmd_ready) begin
        dec_cmds <= dec_cmds + 1;
        checks++;
        if (32'(dma_cmd.beats) != dec_beats) begin
          fail($sformatf("decision command of %0d beats, expected %0d", dma_cmd.beats, dec_beats));
        end
      end
      if (sym_dma_cmd_valid && sym_dma_cmd_ready) begin
        sym_cmds <= sym_cmds + 1;
        checks++;
        if (dec_cmds == 0 && !(dma_cmd_valid && dma_cmd_ready)) begin
          fail("symbol command ahead of the decision command");
        end
        if (32'(sym_dma_cmd.beats) != sym_beats || sym_dma_cmd.addr !== rec.sym_addr) begin
          fail($sformatf(
               "symbol command of %0d beats at %h, expected %0d at %h",
               sym_dma_cmd.beats,
               sym_dma_cmd.addr,
               sym_beats,
               rec.sym_addr
               ));
        end
      end
      if (dma_wdata_valid && dma_wdata_ready) begin
        dec_taken <= dec_taken + 1;
      end
      if (sym_dma_wdata_valid && sym_dma_wdata_ready) begin
        sym_taken <= sym_taken + 1;
      end
      if (readout_end) begin
        ends <= ends + 1;
      end
      if (result_valid) begin
        checks++;
        if ((!dec_rsp_given && dec_cmds != 0) || (!sym_rsp_given && sym_cmds != 0)) begin
          fail("result ahead of a write response");
        end
      end
    end
  end

  // Decision response
  initial begin
    dma_wrsp_valid = 1'b0;
    dma_wrsp       = '0;
    forever begin
      @(posedge clk);
      if (rst_n && !dec_rsp_given && dec_cmds != 0 && dec_taken == dec_beats) begin
        repeat (dec_rsp_delay) @(posedge clk);
        #2;
        dma_wrsp_valid = 1'b1;
        dma_wrsp.err   = dec_err;
        do @(posedge clk); while (!dma_wrsp_ready);
        #2;
        dma_wrsp_valid = 1'b0;
        dec_rsp_given  = 1'b1;
      end
    end
  end

  // Symbol response
  initial begin
    sym_dma_wrsp_valid = 1'b0;
    sym_dma_wrsp       = '0;
    forever begin
      @(posedge clk);
      if (rst_n && !sym_rsp_given && sym_cmds != 0 && sym_taken == sym_beats) begin
        repeat (sym_rsp_delay) @(posedge clk);
        #2;
        sym_dma_wrsp_valid = 1'b1;
        sym_dma_wrsp.err   = sym_err;
        do @(posedge clk); while (!sym_dma_wrsp_ready);
        #2;
        sym_dma_wrsp_valid = 1'b0;
        sym_rsp_given      = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================
  task automatic run_frame(input logic flagged, input logic aborted, input logic success,
                           input bit dec_error, input bit sym_error, input int unsigned k,
                           input status_e expected);
    int unsigned nb;
    zsel_e       zsel;
    nb            = $urandom_range(3, 8);
    zsel          = zsel_e'($urandom_range(0, 3));
    dec_err       = dec_error;
    sym_err       = sym_error;
    dec_beats     = nb * (int'(zsel) + 1);
    sym_beats     = flagged ? dec_beats * 16 * ((k + 8) / 8) : 0;
    dec_taken     = 0;
    sym_taken     = 0;
    dec_cmds      = 0;
    sym_cmds      = 0;
    ends          = 0;
    dec_rsp_given = 1'b0;
    sym_rsp_given = 1'b0;
    dec_rsp_delay = $urandom_range(0, 60);
    sym_rsp_delay = $urandom_range(0, 60);

    @(posedge clk);
    #2;
    rec          = '0;
    rec.seq      = 8'($urandom);
    rec.dec_addr = 64'h0000_0010_0000_0000;
    rec.field    = GF64;
    rec.zsel     = zsel;
    rec.mb       = 5'(nb - 2);
    rec.nb       = 7'(nb);
    rec.half     = 1'($urandom);
    rec.iters    = 6'd5;
    rec.success  = success;
    rec.aborted  = aborted;
    rec.sym_out  = flagged;
    rec.sym_k    = 6'(k);
    rec.sym_addr = 64'h0000_0020_0000_0000 + 64'($urandom_range(0, 255)) * 16;
    rec_valid    = 1'b1;
    do @(posedge clk); while (!rec_ready);
    #2;
    rec_valid = 1'b0;

    do @(posedge clk); while (!(result_valid && result_ready));
    checks++;
    if (result.status !== expected || result.seq !== rec.seq) begin
      fail($sformatf(
           "status %s seq %0d, expected %s seq %0d",
           result.status.name(),
           result.seq,
           expected.name(),
           rec.seq
           ));
    end
    checks++;
    if (dec_cmds != (aborted ? 0 : 1) || sym_cmds != ((flagged && !aborted) ? 1 : 0)) begin
      fail($sformatf("%0d decision and %0d symbol commands", dec_cmds, sym_cmds));
    end
    checks++;
    if (sym_taken != ((flagged && !aborted) ? sym_beats : 0) ||
        ends != ((flagged && !aborted) ? 1 : 0)) begin
      fail($sformatf("%0d of %0d symbol beats and %0d readout ends", sym_taken, sym_beats, ends));
    end
  endtask

  initial begin
    rst_n     = 1'b0;
    rec_valid = 1'b0;
    rec       = '0;
    errors    = 0;
    checks    = 0;
    cycles    = 0;
    dec_cmds  = 0;
    sym_cmds  = 0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Status precedence: aborted, bus error of either write, decode failure
    for (int unsigned round = 0; round < 4; round++) begin
      run_frame(1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 16, ST_OK);
      run_frame(1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 32, ST_BUS_ERR);
      run_frame(1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1, ST_BUS_ERR);
      run_frame(1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 17, ST_BUS_ERR);
      run_frame(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 8, ST_DECODE_FAIL);
      run_frame(1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 16, ST_ABORTED);
      run_frame(1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 16, ST_OK);
      run_frame(1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 16, ST_BUS_ERR);
    end

    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("PASS sched_out (%0d checks, %0d cycles)", checks, cycles);
    end else begin
      $display("FAIL sched_out: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
