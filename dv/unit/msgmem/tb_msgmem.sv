// ============================================================================
// tb_msgmem.sv : message memory against a reference of every store
// ============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// Reference indices are plain integers sized for any build
module tb_msgmem;

  import bxb_pkg::*;
  import bxb_sched_pkg::*;

`ifdef BXB_TB_REDUCED
  localparam cfg_t CFG = CFG_REDUCED;
`else
  localparam cfg_t CFG = CFG_DEFAULT;
`endif
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned NODES = CFG.n_max / LANES;
  localparam int unsigned EDGES = CFG.edge_max / LANES;
  localparam int unsigned EDGE_ROWS = (EDGES + 2) / 3;
  localparam int unsigned BEATS = (CFG.nm_max + 15) / 16;
  localparam int unsigned OUT_WORDS = CFG.n_max / 16;
  localparam int unsigned OUT_WORD_W = $clog2(OUT_WORDS);
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned CYCLES_MAX = 20000;

  logic                          clk;
  logic                          rst_n;
  logic                          half;
  logic                          out_half;
  logic                          dec_clear;
  logic                          rd_valid;
  mem_rd_req_t                   rd_req         [LANES];
  beat_t                         rd_v1          [LANES];
  beat_t                         rd_v2          [LANES];
  count_t                        rd_count1      [LANES];
  count_t                        rd_count2      [LANES];
  beat_t                         rd_intr        [LANES];
  chan_t                         rd_chan        [LANES];
  logic                          wr_valid;
  mem_wr_req_t                   wr_req         [LANES];
  cnp_beat_t                     wr_msg         [LANES];
  logic                          delta_valid;
  sym_t                          delta          [LANES];
  logic                          load_valid     [LANES];
  load_beat_t                    load_beat      [LANES];
  logic                          out_rd_valid;
  logic         [OUT_WORD_W-1:0] out_rd_word;
  sym_t                          out_rd_sym     [   16];
  logic                          soft_busy;
  logic                          vnu_valid;
  msg_beat_t                     vnu_msg        [LANES];
  ldr_t                          vnu_gamma      [LANES];
  logic                          soft_wr_valid;
  soft_wr_req_t                  soft_wr_req;
  logic                          sym_rd_valid;
  sym_rd_req_t                   sym_rd_req;
  beat_t                         sym_rd_entries;
  soft_rec_t                     sym_rd_rec;

  bxb_msgmem #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .half          (half),
      .out_half      (out_half),
      .dec_clear     (dec_clear),
      .rd_valid      (rd_valid),
      .rd_req        (rd_req),
      .rd_v1         (rd_v1),
      .rd_v2         (rd_v2),
      .rd_count1     (rd_count1),
      .rd_count2     (rd_count2),
      .rd_intr       (rd_intr),
      .rd_chan       (rd_chan),
      .wr_valid      (wr_valid),
      .wr_req        (wr_req),
      .wr_msg        (wr_msg),
      .delta_valid   (delta_valid),
      .delta         (delta),
      .load_valid    (load_valid),
      .load_beat     (load_beat),
      .out_rd_valid  (out_rd_valid),
      .out_rd_word   (out_rd_word),
      .out_rd_sym    (out_rd_sym),
      .soft_busy     (soft_busy),
      .vnu_valid     (vnu_valid),
      .vnu_msg       (vnu_msg),
      .vnu_gamma     (vnu_gamma),
      .soft_wr_valid (soft_wr_valid),
      .soft_wr_req   (soft_wr_req),
      .sym_rd_valid  (sym_rd_valid),
      .sym_rd_req    (sym_rd_req),
      .sym_rd_entries(sym_rd_entries),
      .sym_rd_rec    (sym_rd_rec)
  );

  // ==========================================================================
  // Reference stores, with a written flag per entry
  // ==========================================================================
  beat_t       ref_edge        [LANES] [    3][EDGE_ROWS] [BEATS];
  bit          ref_edge_ok     [LANES] [    3][EDGE_ROWS] [BEATS];
  count_t      ref_count       [LANES] [    3][EDGE_ROWS];
  bit          ref_count_ok    [LANES] [    3][EDGE_ROWS];
  beat_t       ref_intr        [    2] [LANES][    NODES] [BEATS];
  bit          ref_intr_ok     [    2] [LANES][    NODES] [BEATS];
  chan_t       ref_chan        [    2] [LANES][    NODES] [BEATS];
  bit          ref_chan_ok     [    2] [LANES][    NODES] [BEATS];
  sym_t        ref_dec         [    2] [LANES][    NODES];
  bit          ref_dec_ok      [    2] [LANES][    NODES];
  // Words of the soft pass, counted when read back
  bit          ref_soft        [    2] [LANES][    NODES] [BEATS];
  // Record of the last first-beat load of a node, which its second beat repeats
  chan_t       ref_load        [    2] [LANES][    NODES];
  // Soft write of this cycle as the memory must store it
  beat_t       soft_wr_entries [LANES];
  soft_rec_t   soft_wr_rec     [LANES];

  // ==========================================================================
  // Clock, watchdog, errors
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;
  int unsigned soft_writes;
  int unsigned soft_reads;
  int unsigned sym_checks;
  int unsigned sym_soft_checks;
  int unsigned sym_both        [    2];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL msgmem: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $error("msgmem: %s", what);
  endtask

  function automatic beat_t random_beat();
    logic [BEAT_W-1:0] bits;
    for (int w = 0; w < BEAT_W; w += 32) bits[w+:32] = $urandom();
    return beat_t'(bits);
  endfunction

  function automatic slot_loc_t random_loc(input int bank);
    slot_loc_t loc;
    loc.bank = 2'(bank);
    loc.row  = EDGE_ROW_W'($urandom_range(0, EDGE_ROWS - 1));
    return loc;
  endfunction

  // ==========================================================================
  // Expected read data, one cycle after the request
  // ==========================================================================
  typedef struct {
    bit     v1_ok[LANES];
    beat_t  v1[LANES];
    bit     v2_ok[LANES];
    beat_t  v2[LANES];
    bit     c1_ok[LANES];
    count_t c1[LANES];
    bit     c2_ok[LANES];
    count_t c2[LANES];
    bit     intr_ok[LANES];
    beat_t  intr[LANES];
    bit     chan_ok[LANES];
    chan_t  chan[LANES];
  } rd_exp_t;

  typedef struct {
    bit   ok[16];
    sym_t sym[16];
  } out_exp_t;

  typedef struct {
    bit   dec_en;
    sym_t delta[LANES];
  } delta_exp_t;

  // Readout data, SYM_RD_LATENCY cycles after the request
  typedef struct {
    bit        from_soft;
    beat_t     entries;
    soft_rec_t rec;
  } sym_exp_t;

  sym_exp_t   sym_exp       [             $];
  bit         sym_line      [SYM_RD_LATENCY];
  bit         rd_pending;
  bit         rd_soft       [         LANES];
  rd_exp_t    rd_exp;
  bit         out_pending;
  out_exp_t   out_exp;
  delta_exp_t delta_exp;
  bit         delta_pending;

  // Called one step after the clock edge that registered the outputs
  task automatic check_outputs();
    if (rd_pending) begin
      for (int b = 0; b < LANES; b++) begin
        if (rd_exp.v1_ok[b] && rd_v1[b] !== rd_exp.v1[b]) fail($sformatf("bank %0d V1 word", b));
        if (rd_exp.v2_ok[b] && rd_v2[b] !== rd_exp.v2[b]) fail($sformatf("bank %0d V2 word", b));
        if (rd_exp.c1_ok[b] && rd_count1[b] !== rd_exp.c1[b])
          fail($sformatf("bank %0d count 1", b));
        if (rd_exp.c2_ok[b] && rd_count2[b] !== rd_exp.c2[b])
          fail($sformatf("bank %0d count 2", b));
        if (rd_exp.intr_ok[b] && rd_intr[b] !== rd_exp.intr[b])
          fail($sformatf("bank %0d intrinsic", b));
        if (rd_exp.chan_ok[b] && rd_chan[b] !== rd_exp.chan[b])
          fail($sformatf("bank %0d channel", b));
        checks += int'(rd_exp.v1_ok[b]) + int'(rd_exp.v2_ok[b]) + int'(rd_exp.intr_ok[b]) +
            int'(rd_exp.chan_ok[b]);
        soft_reads += int'(rd_soft[b]);
      end
    end
    if (sym_line[SYM_RD_LATENCY-1]) begin
      sym_exp_t expected;
      expected = sym_exp.pop_front();
      if (sym_rd_entries !== expected.entries) fail("readout entries");
      if (sym_rd_rec !== expected.rec) fail("readout count and gamma");
      sym_checks++;
      sym_soft_checks += int'(expected.from_soft);
    end
    if (out_pending) begin
      for (int i = 0; i < 16; i++) begin
        if (out_exp.ok[i] && out_rd_sym[i] !== out_exp.sym[i])
          fail($sformatf("output symbol %0d", i));
        checks += int'(out_exp.ok[i]);
      end
    end
    if (delta_pending) begin
      if (delta_valid !== delta_exp.dec_en) fail("delta valid");
      if (delta_exp.dec_en) begin
        for (int b = 0; b < LANES; b++) begin
          if (delta[b] !== delta_exp.delta[b]) fail($sformatf("bank %0d decision change", b));
        end
      end
    end
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  task automatic idle_inputs();
    rd_valid      = 1'b0;
    wr_valid      = 1'b0;
    dec_clear     = 1'b0;
    out_rd_valid  = 1'b0;
    out_rd_word   = '0;
    soft_wr_valid = 1'b0;
    soft_wr_req   = '0;
    soft_busy     = 1'b0;
    vnu_valid     = 1'b0;
    sym_rd_valid  = 1'b0;
    sym_rd_req    = '0;
    for (int b = 0; b < LANES; b++) begin
      soft_wr_entries[b] = '0;
      soft_wr_rec[b]     = '0;
      vnu_msg[b]         = '0;
      vnu_gamma[b]       = '0;
      rd_req[b]          = '0;
      wr_req[b]          = '0;
      wr_msg[b]          = '0;
      load_valid[b]      = 1'b0;
      load_beat[b]       = '0;
    end
  endtask

  // Sweeps of every word: soft writes into the decode half, readouts of
  // half sym_sweep_half. A negative index leaves the choice random.
  int           soft_sweep;
  int           sym_sweep;
  bit           sym_sweep_half;

  // The VNU gives a soft beat one cycle before its write and the gamma in
  // the write cycle. soft_plan low gives no VNU beat, so that the next cycle
  // may leave the inputs idle.
  bit           soft_plan;
  bit           next_soft;
  soft_wr_req_t next_req;
  beat_t        next_entries   [LANES];
  count_t       next_count     [LANES];
  int unsigned  mul_beats;

  // Previous decode read, to keep the two beats of a node on one record
  bit           prev_rd;
  bit           prev_half;
  int           prev_node      [LANES];
  int           prev_beat      [LANES];
  chan_t        prev_chan      [LANES];

  function automatic int word_node(input int index);
    return index / BEATS;
  endfunction

  function automatic int word_beat(input int index);
    return index % BEATS;
  endfunction

  task automatic one_cycle(input int mode);
    bit clear;
    int wr_bank[LANES];
    int wr_row [LANES];
    int wr_beat[LANES];
    bit dec_en;
    bit write;

    check_outputs();
    for (int k = SYM_RD_LATENCY - 1; k > 0; k--) sym_line[k] = sym_line[k-1];
    sym_line[0] = 1'b0;
    idle_inputs();
    clear = ($urandom_range(0, 199) == 0);
    write = !clear && ($urandom_range(0, 2) != 0);

    // Swap halves now and then, as at a frame start
    if (soft_sweep < 0 && sym_sweep < 0 && $urandom_range(0, 299) == 0) half = !half;
    out_half = write ? !half : 1'($urandom());

    // Writes first pick their slots, reads then avoid those words
    dec_en   = 1'($urandom());
    for (int b = 0; b < LANES; b++) begin
      wr_bank[b] = $urandom_range(0, 2);
      wr_row[b]  = $urandom_range(0, EDGE_ROWS - 1);
      wr_beat[b] = (mode == 1) ? 0 : $urandom_range(0, BEATS - 1);
      if (write) begin
        wr_req[b].node      = SYMIDX_W'($urandom_range(0, NODES - 1));
        wr_req[b].beat      = 1'(wr_beat[b]);
        wr_req[b].slot.bank = 2'(wr_bank[b]);
        wr_req[b].slot.row  = EDGE_ROW_W'(wr_row[b]);
        wr_req[b].dec_en    = dec_en;
        wr_msg[b].entries   = random_beat();
        wr_msg[b].count     = count_t'($urandom_range(1, 32));
        wr_msg[b].decision  = sym_t'($urandom());
      end
    end
    wr_valid = write;

    // Soft pass writes, the same word in every bank, of last cycle's beat
    soft_wr_valid = next_soft;
    soft_wr_req = next_req;
    for (int b = 0; b < LANES; b++) begin
      soft_wr_entries[b]   = next_entries[b];
      soft_wr_rec[b].count = next_count[b];
      soft_wr_rec[b].gamma = ldr_t'($urandom());
      vnu_gamma[b]         = soft_wr_rec[b].gamma;
    end

    // VNU beat for the next cycle. A multiply beat must leave the memory alone.
    next_soft = soft_plan && ((soft_sweep >= 0 && soft_sweep < NODES * BEATS) ||
                              (soft_sweep < 0 && $urandom_range(0, 3) == 0));
    if (soft_sweep >= 0) begin
      next_req.node = SYMIDX_W'(word_node(soft_sweep));
      next_req.beat = 1'(word_beat(soft_sweep));
    end else begin
      next_req.node = SYMIDX_W'($urandom_range(0, NODES - 1));
      next_req.beat = 1'($urandom_range(0, BEATS - 1));
    end
    vnu_valid = next_soft || (soft_plan && $urandom_range(0, 3) == 0);
    soft_busy = next_soft || (!vnu_valid && 1'($urandom()));
    mul_beats += int'(vnu_valid && !soft_busy);
    for (int b = 0; b < LANES; b++) begin
      next_entries[b]    = random_beat();
      next_count[b]      = count_t'($urandom_range(1, 32));
      vnu_msg[b].first   = (next_req.beat == 0);
      vnu_msg[b].last    = (next_req.beat == 1'(BEATS - 1));
      vnu_msg[b].count   = next_count[b];
      vnu_msg[b].entries = next_entries[b];
    end

    rd_valid = !clear && ($urandom_range(0, 2) != 0);
    for (int b = 0; b < LANES; b++) begin
      int m1;
      int m2;
      m1 = $urandom_range(0, 2);
      m2 = (m1 + $urandom_range(1, 2)) % 3;
      rd_req[b].node  = SYMIDX_W'($urandom_range(0, NODES - 1));
      rd_req[b].beat  = 1'($urandom_range(0, BEATS - 1));
      rd_req[b].v1    = random_loc(m1);
      rd_req[b].v2_en = 1'($urandom());
      rd_req[b].v2    = random_loc(m2);
      // A read and a write of one word never meet, as the tracker ensures
      if (write && rd_valid) begin
        if (rd_req[b].v1.bank == wr_req[b].slot.bank && rd_req[b].v1.row == wr_req[b].slot.row) begin
          rd_req[b].v1.row = EDGE_ROW_W'((int'(rd_req[b].v1.row) + 1) % EDGE_ROWS);
        end
        if (rd_req[b].v2.bank == wr_req[b].slot.bank && rd_req[b].v2.row == wr_req[b].slot.row) begin
          rd_req[b].v2.row = EDGE_ROW_W'((int'(rd_req[b].v2.row) + 1) % EDGE_ROWS);
        end
      end
      // A word is never read in the cycle of its soft write. The second beat
      // of a node right after its first carries the same record in use,
      // which a soft write of one beat can break here.
      for (int tries = 0; tries < NODES; tries++) begin
        bit clash;
        bit split;
        clash = soft_wr_valid && rd_req[b].node == soft_wr_req.node &&
            rd_req[b].beat == soft_wr_req.beat;
        split = BEATS > 1 && prev_rd && prev_half == half && prev_beat[b] == 0 &&
            rd_req[b].beat && int'(rd_req[b].node) == prev_node[b] &&
            ref_chan[half][b][prev_node[b]][1] != prev_chan[b];
        if (!clash && !split) break;
        rd_req[b].node = SYMIDX_W'((int'(rd_req[b].node) + 1) % NODES);
      end
    end

    // Load beats into the other half
    for (int b = 0; b < LANES; b++) begin
      if ($urandom_range(0, 1) == 0) begin
        load_valid[b]        = 1'b1;
        load_beat[b].node    = SYMIDX_W'($urandom_range(0, NODES - 1));
        load_beat[b].beat    = 1'($urandom_range(0, BEATS - 1));
        load_beat[b].last    = 1'($urandom());
        load_beat[b].entries = random_beat();
        load_beat[b].chan    = chan_t'({$urandom(), $urandom()});
        // Both beats of a node carry one record, as a load of a frame does,
        // so a node keeps the record that either beat brought first
        if (load_beat[b].beat) load_beat[b].chan = ref_load[!half][b][load_beat[b].node];
      end
    end

    // Readouts of either half, never of the half a decode read uses
    sym_rd_valid = (sym_sweep >= 0) || ($urandom_range(0, 2) == 0);
    if (sym_sweep >= 0) begin
      sym_rd_req.half = sym_sweep_half;
      sym_rd_req.bank = LANE_W_MAX'(sym_sweep % LANES);
      sym_rd_req.node = SYMIDX_W'(word_node(sym_sweep / LANES));
      sym_rd_req.beat = 1'(word_beat(sym_sweep / LANES));
      if (sym_rd_req.half == half) rd_valid = 1'b0;
    end else begin
      sym_rd_req.half = rd_valid ? !half : 1'($urandom());
      sym_rd_req.bank = LANE_W_MAX'($urandom_range(0, LANES - 1));
      sym_rd_req.node = SYMIDX_W'($urandom_range(0, NODES - 1));
      sym_rd_req.beat = 1'($urandom_range(0, BEATS - 1));
    end
    // A load trailing the readout of its half writes only words read already
    if (sym_sweep >= 0) begin
      for (int b = 0; b < LANES; b++) begin
        if (sym_sweep_half != half &&
            int'(load_beat[b].node) * BEATS + int'(load_beat[b].beat) >= sym_sweep / LANES) begin
          load_valid[b] = 1'b0;
        end
      end
    end
    begin
      int b;
      b = sym_rd_req.bank;
      // A load beat and a readout never meet on one word
      if (sym_rd_valid && load_valid[b] && sym_rd_req.half != half &&
          load_beat[b].node == sym_rd_req.node && load_beat[b].beat == sym_rd_req.beat) begin
        load_valid[b] = 1'b0;
      end
    end

    out_rd_valid = ($urandom_range(0, 3) == 0);
    out_rd_word  = OUT_WORD_W'($urandom_range(0, OUT_WORDS - 1));
    dec_clear    = clear;

    if (sym_rd_valid) begin
      sym_exp_t expected;
      int h;
      int b;
      int a;
      int bt;
      h                  = sym_rd_req.half;
      b                  = sym_rd_req.bank;
      a                  = sym_rd_req.node;
      bt                 = sym_rd_req.beat;
      expected.from_soft = ref_soft[h][b][a][bt];
      expected.entries   = ref_intr[h][b][a][bt];
      expected.rec       = soft_rec_t'(ref_chan[h][b][a][bt][$bits(soft_rec_t)-1:0]);
      sym_exp.push_back(expected);
      sym_line[0] = 1'b1;
      sym_both[h] += int'(expected.from_soft);
    end

    // Expected read data from the stores before this cycle
    rd_pending = rd_valid;
    for (int b = 0; b < LANES; b++) begin
      int m1;
      int d1;
      int m2;
      int d2;
      int bt;
      int a;
      m1                = rd_req[b].v1.bank;
      d1                = rd_req[b].v1.row;
      m2                = rd_req[b].v2.bank;
      d2                = rd_req[b].v2.row;
      bt                = rd_req[b].beat;
      a                 = rd_req[b].node;
      rd_exp.v1_ok[b]   = ref_edge_ok[b][m1][d1][bt];
      rd_exp.v1[b]      = ref_edge[b][m1][d1][bt];
      rd_exp.v2_ok[b]   = rd_req[b].v2_en && ref_edge_ok[b][m2][d2][bt];
      rd_exp.v2[b]      = ref_edge[b][m2][d2][bt];
      rd_exp.c1_ok[b]   = ref_count_ok[b][m1][d1];
      rd_exp.c1[b]      = ref_count[b][m1][d1];
      rd_exp.c2_ok[b]   = rd_req[b].v2_en && ref_count_ok[b][m2][d2];
      rd_exp.c2[b]      = ref_count[b][m2][d2];
      rd_exp.intr_ok[b] = ref_intr_ok[half][b][a][bt];
      rd_exp.intr[b]    = ref_intr[half][b][a][bt];
      rd_exp.chan_ok[b] = ref_chan_ok[half][b][a][bt];
      rd_exp.chan[b]    = ref_chan[half][b][a][bt];
      rd_soft[b]        = rd_valid && ref_soft[half][b][a][bt];
      prev_node[b]      = a;
      prev_beat[b]      = bt;
      prev_chan[b]      = rd_exp.chan[b];
    end
    prev_rd = rd_valid;
    prev_half = half;
    out_pending = out_rd_valid;
    for (int i = 0; i < 16; i++) begin
      int b;
      int a;
      b = i % LANES;
      a = int'(out_rd_word) * (16 / LANES) + i / LANES;
      out_exp.ok[i] = ref_dec_ok[out_half][b][a];
      out_exp.sym[i] = ref_dec[out_half][b][a];
    end
    delta_pending    = 1'b1;
    delta_exp.dec_en = write && dec_en;
    for (int b = 0; b < LANES; b++) begin
      int a;
      a = wr_req[b].node;
      delta_exp.delta[b] = wr_msg[b].decision ^ (ref_dec_ok[half][b][a] ? ref_dec[half][b][a] : 8'h00);
      if (write && dec_en && !ref_dec_ok[half][b][a]) delta_exp.dec_en = 1'b0;
    end
    if (write && dec_en && !delta_exp.dec_en) begin
      // An unwritten decision gives an unknown change; check the flag only
      delta_pending = 1'b0;
    end

    // Stores after this cycle
    if (clear) begin
      for (int b = 0; b < LANES; b++) begin
        for (int a = 0; a < NODES; a++) begin
          ref_dec[half][b][a]    = '0;
          ref_dec_ok[half][b][a] = 1'b1;
        end
      end
    end
    if (write) begin
      for (int b = 0; b < LANES; b++) begin
        int a;
        a = wr_req[b].node;
        ref_edge[b][wr_bank[b]][wr_row[b]][wr_beat[b]]    = wr_msg[b].entries;
        ref_edge_ok[b][wr_bank[b]][wr_row[b]][wr_beat[b]] = 1'b1;
        if (dec_en) begin
          ref_count[b][wr_bank[b]][wr_row[b]]    = wr_msg[b].count;
          ref_count_ok[b][wr_bank[b]][wr_row[b]] = 1'b1;
          ref_dec[half][b][a]                    = wr_msg[b].decision;
          ref_dec_ok[half][b][a]                 = 1'b1;
        end
      end
    end
    for (int b = 0; b < LANES; b++) begin
      if (load_valid[b]) begin
        int a;
        int bt;
        a  = load_beat[b].node;
        bt = load_beat[b].beat;
        ref_intr[!half][b][a][bt]    = load_beat[b].entries;
        ref_intr_ok[!half][b][a][bt] = 1'b1;
        ref_chan[!half][b][a][bt]    = load_beat[b].chan;
        ref_chan_ok[!half][b][a][bt] = 1'b1;
        ref_soft[!half][b][a][bt]    = 1'b0;
        if (bt == 0) ref_load[!half][b][a] = load_beat[b].chan;
      end
    end
    if (soft_wr_valid) begin
      for (int b = 0; b < LANES; b++) begin
        int a;
        int bt;
        a  = soft_wr_req.node;
        bt = soft_wr_req.beat;
        ref_intr[half][b][a][bt]    = soft_wr_entries[b];
        ref_intr_ok[half][b][a][bt] = 1'b1;
        ref_chan[half][b][a][bt]    = chan_t'(soft_wr_rec[b]);
        ref_chan_ok[half][b][a][bt] = 1'b1;
        ref_soft[half][b][a][bt]    = 1'b1;
      end
      soft_writes++;
    end
  endtask

  initial begin
    errors          = 0;
    checks          = 0;
    soft_writes     = 0;
    soft_reads      = 0;
    sym_checks      = 0;
    sym_soft_checks = 0;
    sym_both        = '{0, 0};
    soft_sweep      = -1;
    soft_plan       = 1'b1;
    next_soft       = 1'b0;
    next_req        = '0;
    next_entries    = '{default: '0};
    next_count      = '{default: '0};
    mul_beats       = 0;
    sym_sweep       = -1;
    sym_sweep_half  = 1'b0;
    prev_rd         = 1'b0;
    prev_half       = 1'b0;
    sym_line        = '{default: 1'b0};
    cycles          = 0;
    rd_pending      = 1'b0;
    out_pending     = 1'b0;
    delta_pending   = 1'b0;
    half            = 1'b0;
    out_half        = 1'b1;
    rst_n           = 1'b1;
    #1 rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    // Clear both decision halves, then random traffic
    for (int h = 0; h < 2; h++) begin
      #1;
      idle_inputs();
      half      = 1'(h);
      dec_clear = 1'b1;
      for (int b = 0; b < LANES; b++) begin
        for (int a = 0; a < NODES; a++) begin
          ref_dec[h][b][a]    = '0;
          ref_dec_ok[h][b][a] = 1'b1;
        end
      end
      @(posedge clk);
    end
    // Load both beats of every node in both halves, as frames do
    for (int h = 0; h < 2; h++) begin
      for (int a = 0; a < NODES; a++) begin
        for (int bt = 0; bt < BEATS; bt++) begin
          #1;
          idle_inputs();
          half = 1'(!h);
          for (int b = 0; b < LANES; b++) begin
            load_valid[b] = 1'b1;
            load_beat[b].node = SYMIDX_W'(a);
            load_beat[b].beat = 1'(bt);
            load_beat[b].entries = random_beat();
            load_beat[b].chan    = (bt == 0) ? chan_t'({$urandom(), $urandom()}) : ref_chan[h][b][a][0];
            ref_intr[h][b][a][bt] = load_beat[b].entries;
            ref_intr_ok[h][b][a][bt] = 1'b1;
            ref_chan[h][b][a][bt] = load_beat[b].chan;
            ref_chan_ok[h][b][a][bt] = 1'b1;
            ref_soft[h][b][a][bt] = 1'b0;
            if (bt == 0) ref_load[h][b][a] = load_beat[b].chan;
          end
          @(posedge clk);
        end
      end
    end
    half = 1'b0;

    // Soft pass of each half over every word, with loads into the other
    // half and random decode reads, then a readout of every word of that
    // half while the decode reads go on in the other half
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i <= NODES * BEATS; i++) begin
        #1;
        half       = 1'(h);
        soft_sweep = i;
        one_cycle(0);
        @(posedge clk);
      end
      soft_sweep = -1;
      for (int i = 0; i < NODES * BEATS * LANES; i++) begin
        #1;
        half           = 1'(!h);
        sym_sweep      = i;
        sym_sweep_half = 1'(h);
        one_cycle(0);
        @(posedge clk);
      end
      sym_sweep = -1;
    end

    for (int i = 0; i < CYCLES; i++) begin
      #1;
      soft_plan = (i < CYCLES - 1);
      one_cycle((i < CYCLES / 2) ? 0 : 1);
      @(posedge clk);
    end
    for (int i = 0; i < SYM_RD_LATENCY; i++) begin
      #1;
      check_outputs();
      for (int k = SYM_RD_LATENCY - 1; k > 0; k--) sym_line[k] = sym_line[k-1];
      sym_line[0] = 1'b0;
      idle_inputs();
      rd_pending    = 1'b0;
      out_pending   = 1'b0;
      delta_pending = 1'b0;
      @(posedge clk);
    end
    #1;
    check_outputs();
    idle_inputs();
    rd_pending    = 1'b0;
    out_pending   = 1'b0;
    delta_pending = 1'b0;
    repeat (2) @(posedge clk);

    if (checks < CYCLES * 4) fail($sformatf("only %0d words checked", checks));
    if (sym_exp.size() != 0) fail($sformatf("%0d readouts never checked", sym_exp.size()));
    if (soft_reads < NODES * BEATS || sym_soft_checks < 2 * NODES * BEATS * LANES ||
        sym_both[0] == 0 || sym_both[1] == 0 || sym_checks < CYCLES / 4 || mul_beats == 0) begin
      fail($sformatf(
           "soft words: %0d decode reads, %0d of %0d readouts, %0d and %0d by half, %0d VNU beats to the multiply",
           soft_reads,
           sym_soft_checks,
           sym_checks,
           sym_both[0],
           sym_both[1],
           mul_beats
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS msgmem (%0d words checked, %0d soft writes, %0d soft decode reads, %0d readouts)",
          checks, soft_writes, soft_reads, sym_checks);
      $finish;
    end else begin
      $display("FAIL msgmem: %0d errors", errors);
      $fatal(1, "msgmem failed");
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
