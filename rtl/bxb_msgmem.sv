// ============================================================================
// bxb_msgmem.sv : edge, intrinsic, channel and decision memories
// ============================================================================

module bxb_msgmem
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG           = CFG_DEFAULT,
    parameter  type         rd_req_t      = bxb_sched_pkg::mem_rd_req_t,
    parameter  type         wr_req_t      = bxb_sched_pkg::mem_wr_req_t,
    parameter  type         soft_wr_req_t = bxb_sched_pkg::soft_wr_req_t,
    parameter  type         sym_rd_req_t  = bxb_sched_pkg::sym_rd_req_t,
    parameter  type         cnp_beat_t    = bxb_pkg::cnp_beat_t,
    parameter  type         msg_beat_t    = bxb_pkg::msg_beat_t,
    parameter  type         load_beat_t   = bxb_pkg::load_beat_t,
    localparam int unsigned LANES         = CFG.lanes,
    localparam int unsigned OUT_SYMS      = BEAT_ENTRIES,
    localparam int unsigned OUT_WORDS     = CFG.n_max / OUT_SYMS,
    localparam int unsigned OUT_WORD_W    = $clog2(OUT_WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic half,  // decode half
    input logic out_half,  // decision half of the output stage
    input logic dec_clear,  // zero the decisions of the decode half
    // Decode reads, bank order
    input logic rd_valid,
    input rd_req_t rd_req[LANES],
    output beat_t rd_v1[LANES],
    output beat_t rd_v2[LANES],
    output count_t rd_count1[LANES],
    output count_t rd_count2[LANES],
    output beat_t rd_intr[LANES],
    output chan_t rd_chan[LANES],
    // Decode writes, bank order
    input logic wr_valid,
    input wr_req_t wr_req[LANES],
    input cnp_beat_t wr_msg[LANES],
    output logic delta_valid,
    output sym_t delta[LANES],
    // Load half
    input logic load_valid[LANES],
    input load_beat_t load_beat[LANES],
    // Soft pass writes into the decode half
    input logic soft_busy,
    input logic vnu_valid,
    input msg_beat_t vnu_msg[LANES],
    input ldr_t vnu_gamma[LANES],
    input logic soft_wr_valid,
    input soft_wr_req_t soft_wr_req,
    // Readout of soft lists, SYM_RD_LATENCY cycles
    input logic sym_rd_valid,
    input sym_rd_req_t sym_rd_req,
    output beat_t sym_rd_entries,
    output soft_rec_t sym_rd_rec,
    // Output stage, 16 symbols a word
    input logic out_rd_valid,
    input logic [OUT_WORD_W-1:0] out_rd_word,
    output sym_t out_rd_sym[OUT_SYMS]
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NODES = CFG.n_max / LANES;
  localparam int unsigned NODE_W = $clog2(NODES);
  localparam int unsigned EDGES = CFG.edge_max / LANES;
  localparam int unsigned EDGE_ROWS = (EDGES + EDGE_BANKS - 1) / EDGE_BANKS;
  localparam int unsigned EDGE_ROW_AW = $clog2(EDGE_ROWS);
  localparam int unsigned BEATS = (CFG.nm_max + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
  localparam int unsigned EDGE_DEPTH = EDGE_ROWS * BEATS;
  localparam int unsigned EDGE_AW = $clog2(EDGE_DEPTH);
  localparam int unsigned INTR_DEPTH = NODES * BEATS;
  localparam int unsigned INTR_AW = $clog2(INTR_DEPTH);
  localparam int unsigned REC_W = $bits(soft_rec_t);
  localparam int unsigned SYM_RD_W = BEAT_W + REC_W;
  localparam int unsigned OUT_PER_LANE = OUT_SYMS / LANES;
  localparam int unsigned INTR_W = BEAT_W + CHAN_W;
  localparam int unsigned DEC_DEPTH = NODES / OUT_PER_LANE;
  localparam int unsigned DEC_AW = $clog2(DEC_DEPTH);
  localparam int unsigned DEC_SHIFT = $clog2(OUT_PER_LANE);

  /* verilator lint_off UNUSEDSIGNAL */
  // The RAM bank is chosen by the caller
  function automatic logic [EDGE_AW-1:0] edge_addr(input slot_loc_t loc, input logic beat);
    if (BEATS > 1) begin
      return EDGE_AW'({loc.row, beat});
    end
    return EDGE_AW'(loc.row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // A one-beat build has no beat bit in the address
  function automatic logic [INTR_AW-1:0] intr_addr(input logic [SYMIDX_W-1:0] node,
                                                   input logic beat);
    return (BEATS > 1) ? INTR_AW'({node, beat}) : INTR_AW'(node);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Soft write register
  // ==========================================================================
  // Each soft beat is held one cycle to meet its gamma, which the VNU gives
  // a cycle after the list. Rotation 0 leaves lane k on bank k.
  logic      vnu_soft;
  logic      soft_valid;
  logic      soft_clk;
  msg_beat_t soft_msg       [LANES];
  beat_t     soft_wr_entries[LANES];
  soft_rec_t soft_wr_rec    [LANES];

  assign vnu_soft = vnu_valid && soft_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_valid <= 1'b0;
    end else begin
      soft_valid <= vnu_soft;
    end
  end

  bxb_clk_gate u_soft_gate (
      .clk        (clk),
      .enable     (vnu_soft),
      .test_enable(1'b0),
      .clk_gated  (soft_clk)
  );

  always_ff @(posedge soft_clk) begin
    soft_msg <= vnu_msg;
  end

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      soft_wr_entries[b]   = soft_msg[b].entries;
      soft_wr_rec[b].count = soft_msg[b].count;
      soft_wr_rec[b].gamma = vnu_gamma[b];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Every value of the RAM select, of which the last is a spare
  localparam int unsigned EDGE_SEL_W = $clog2(EDGE_BANKS);
  localparam int unsigned EDGE_SELS = 2 ** EDGE_SEL_W;

  // Every value of the count row and node indexes
  localparam int unsigned EDGE_ROW_SPAN = 2 ** EDGE_ROW_AW;
  localparam int unsigned NODE_SPAN = 2 ** NODE_W;

  logic [EDGE_SEL_W-1:0] rd_v1_bank_q[LANES];
  logic [EDGE_SEL_W-1:0] rd_v2_bank_q[LANES];
  sym_t                  out_sym     [LANES] [OUT_PER_LANE];
  logic [  SYM_RD_W-1:0] sym_word    [LANES] [           2];
  logic                  rd_half_q;
  logic [     LANES-1:0] sym_bank_q  [    2];

  // Read half of the decode data and bank select of the readout data
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_half_q <= half;
    end
    if (sym_rd_valid) begin
      for (int h = 0; h < 2; h++) begin
        for (int b = 0; b < LANES; b++) begin
          sym_bank_q[h][b] <= (sym_rd_req.half == 1'(h)) && (32'(sym_rd_req.bank) == b);
        end
      end
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    beat_t  rd_edge   [ EDGE_SELS];
    count_t count_mem [EDGE_BANKS] [    EDGE_ROWS];
    count_t count_read[ EDGE_SELS] [EDGE_ROW_SPAN];

    // Edge messages
    for (genvar m = 0; m < EDGE_BANKS; m++) begin : g_edge
      logic               rd_en;
      logic [EDGE_AW-1:0] rd_addr;
      logic               wr_en;

      always_comb begin
        rd_en   = 1'b0;
        rd_addr = edge_addr(rd_req[b].v1, rd_req[b].beat);
        if (rd_valid && rd_req[b].v1.bank == 2'(m)) begin
          rd_en = 1'b1;
        end else if (rd_valid && rd_req[b].v2_en && rd_req[b].v2.bank == 2'(m)) begin
          rd_en   = 1'b1;
          rd_addr = edge_addr(rd_req[b].v2, rd_req[b].beat);
        end
      end

      assign wr_en = wr_valid && (wr_req[b].slot.bank == 2'(m));

      bxb_ram_1r1w #(
          .WIDTH(BEAT_W),
          .DEPTH(EDGE_DEPTH)
      ) u_edge (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (wr_en),
          .wr_addr(edge_addr(wr_req[b].slot, wr_req[b].beat)),
          .wr_data(wr_msg[b].entries),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_edge[m])
      );
    end

    always_ff @(posedge clk) begin
      if (rd_valid) begin
        rd_v1_bank_q[b] <= rd_req[b].v1.bank;
        rd_v2_bank_q[b] <= rd_req[b].v2.bank;
      end
    end

    // The bank of the second slot is registered even without a second read
    // and can name a RAM past the last one. That select reads the last RAM,
    // which clamps it without logic on the select.
    for (genvar m = EDGE_BANKS; m < EDGE_SELS; m++) begin : g_edge_clamp
      assign rd_edge[m] = rd_edge[EDGE_BANKS-1];
    end

    assign rd_v1[b] = rd_edge[rd_v1_bank_q[b]];
    assign rd_v2[b] = rd_edge[rd_v2_bank_q[b]];

    // Intrinsic lists and channel records, one RAM per half. The decode half
    // takes soft writes and the other half load beats. A readout may read
    // either half, but never in the cycle of a decode read of that half.
    logic [INTR_W-1:0] intr_word[2];

    for (genvar h = 0; h < 2; h++) begin : g_intr
      logic               decode;
      logic               decode_rd;
      logic               sym_rd;
      logic               soft_take;
      logic               load_take;
      logic               wr_en;
      logic [INTR_AW-1:0] wr_addr;
      logic [ INTR_W-1:0] wr_data;

      assign decode    = (half == 1'(h));
      assign decode_rd = rd_valid && decode;
      assign sym_rd    = sym_rd_valid && (sym_rd_req.half == 1'(h)) && (32'(sym_rd_req.bank) == b);

      assign soft_take = soft_wr_valid && decode;
      assign load_take = load_valid[b] && !decode;
      assign wr_en     = soft_take || load_take;

      always_comb begin
        if (decode) begin
          wr_addr = intr_addr(soft_wr_req.node, soft_wr_req.beat);
          wr_data = {CHAN_W'(soft_wr_rec[b]), soft_wr_entries[b]};
        end else begin
          wr_addr = intr_addr(load_beat[b].node, load_beat[b].beat);
          wr_data = {load_beat[b].chan, load_beat[b].entries};
        end
      end

      bxb_ram_1r1w #(
          .WIDTH(INTR_W),
          .DEPTH(INTR_DEPTH)
      ) u_intr (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en(decode_rd || sym_rd),
          .rd_addr(decode_rd ? intr_addr(
              rd_req[b].node, rd_req[b].beat
          ) : intr_addr(
              sym_rd_req.node, sym_rd_req.beat
          )),
          .rd_data(intr_word[h])
      );

      assign sym_word[b][h] = intr_word[h][SYM_RD_W-1:0];
    end

    assign rd_intr[b] = beat_t'(intr_word[rd_half_q][BEAT_W-1:0]);
    assign rd_chan[b] = chan_t'(intr_word[rd_half_q][INTR_W-1:BEAT_W]);

    // Counts
    // The second slot is read even without a second read, so its bank and
    // row can pass the memory. Such an index reads the entry half the span
    // below it, so the top index bit selects only among the last entries.
    for (genvar m = 0; m < EDGE_SELS; m++) begin : g_count_read_bank
      for (genvar row = 0; row < EDGE_ROW_SPAN; row++) begin : g_count_read_row
        localparam int unsigned KEPT_BANK = (m < EDGE_BANKS) ? m : m - EDGE_SELS / 2;
        localparam int unsigned KEPT_ROW = (row < EDGE_ROWS) ? row : row - EDGE_ROW_SPAN / 2;
        assign count_read[m][row] = count_mem[KEPT_BANK][KEPT_ROW];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_valid) begin
        rd_count1[b] <= count_read[rd_req[b].v1.bank][EDGE_ROW_AW'(rd_req[b].v1.row)];
        rd_count2[b] <= count_read[rd_req[b].v2.bank][EDGE_ROW_AW'(rd_req[b].v2.row)];
      end
    end

    // One clock gate per count word, open only for its write
    for (genvar m = 0; m < EDGE_BANKS; m++) begin : g_count_bank
      for (genvar row = 0; row < EDGE_ROWS; row++) begin : g_count_row
        logic   count_clk;
        count_t count_word;

        bxb_clk_gate u_gate (
            .clk(clk),
            .enable     (wr_valid && wr_req[b].dec_en && (wr_req[b].slot.bank == 2'(m)) &&
                         (EDGE_ROW_AW'(wr_req[b].slot.row) == EDGE_ROW_AW'(row))),
            .test_enable(1'b0),
            .clk_gated(count_clk)
        );

        always_ff @(posedge count_clk) begin
          count_word <= wr_msg[b].count;
        end

        assign count_mem[m][row] = count_word;
      end
    end

    // ========================================================================
    // Decisions
    // ========================================================================
    logic                    dec_write;
    logic [      NODE_W-1:0] dec_node;
    logic [      DEC_AW-1:0] dec_word_addr;
    logic [       NODES-1:0] written       [2];
    logic [   NODE_SPAN-1:0] written_read  [2];
    sym_t                    dec_word      [2] [OUT_PER_LANE];
    sym_t                    dec_new_q;
    logic [OUT_PER_LANE-1:0] dec_sel_q     [2];
    logic [OUT_PER_LANE-1:0] out_sel_q     [2];

    assign dec_write     = wr_valid && wr_req[b].dec_en;
    assign dec_node      = NODE_W'(wr_req[b].node);
    assign dec_word_addr = DEC_AW'(dec_node >> DEC_SHIFT);

    // A written flag per node stands in for clearing a whole half at once.
    // A decision read with its flag low counts as 0.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written <= '{default: '0};
      end else if (dec_clear) begin
        written[half] <= '0;
      end else if (dec_write) begin
        written[half][dec_node] <= 1'b1;
      end
    end

    // Flags over every node index
    // The decision node and the output word are read in every cycle, also
    // past the last node, where the flag reads low. Only cycles without a
    // decision write or output read take such an index.
    for (genvar h = 0; h < 2; h++) begin : g_written_read
      assign written_read[h] = NODE_SPAN'(written[h]);
    end

    // One RAM per half and output offset, so the output stage reads one word
    // of every RAM of its half while the decode half is written
    for (genvar h = 0; h < 2; h++) begin : g_half
      for (genvar k = 0; k < OUT_PER_LANE; k++) begin : g_part
        logic              decode;
        logic              hit;
        logic              rd_en;
        logic [DEC_AW-1:0] rd_addr;

        assign decode  = dec_write && (half == 1'(h));
        assign hit     = decode && (32'(dec_node & NODE_W'(OUT_PER_LANE - 1)) == k);
        assign rd_en   = hit || (out_rd_valid && (out_half == 1'(h)));
        assign rd_addr = decode ? dec_word_addr : DEC_AW'(out_rd_word);

        // The old decision is read in the cycle of its write, which the flop
        // array answers with the old word
        bxb_ram_1r1w #(
            .WIDTH     (SYM_W),
            .DEPTH     (DEC_DEPTH),
            .CLOCK_GATE(1'b1)
        ) u_dec (
            .clk    (clk),
            .rst_n  (rst_n),
            .wr_en  (hit),
            .wr_addr(dec_word_addr),
            .wr_data(wr_msg[b].decision),
            .rd_en  (rd_en),
            .rd_addr(rd_addr),
            .rd_data(dec_word[h][k])
        );
      end
    end

    // The selects of the old decision and of the output words are registered
    // one-hot, so only an AND-OR follows the RAM outputs. Each select reads
    // the flags of its own half, which its half compare already demands, to
    // keep the half inputs off the flag muxes.
    always_ff @(posedge clk) begin
      dec_new_q <= dec_write ? wr_msg[b].decision : '0;
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < OUT_PER_LANE; k++) begin
          dec_sel_q[h][k] <= dec_write && (half == 1'(h)) && written_read[h][dec_node] &&
              (32'(dec_node & NODE_W'(OUT_PER_LANE - 1)) == k);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (out_rd_valid) begin
        for (int h = 0; h < 2; h++) begin
          for (int k = 0; k < OUT_PER_LANE; k++) begin
            out_sel_q[h][k] <= (out_half == 1'(h)) &&
                written_read[h][NODE_W'(32'(out_rd_word)*OUT_PER_LANE+k)];
          end
        end
      end
    end

    // Change of the decision, zero without a decision write
    always_comb begin
      delta[b] = dec_new_q;
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < OUT_PER_LANE; k++) begin
          delta[b] = delta[b] ^ (dec_word[h][k] & {SYM_W{dec_sel_q[h][k]}});
        end
      end
    end

    for (genvar k = 0; k < OUT_PER_LANE; k++) begin : g_out_part
      assign out_sym[b][k] = (dec_word[0][k] & {SYM_W{out_sel_q[0][k]}}) |
          (dec_word[1][k] & {SYM_W{out_sel_q[1][k]}});
    end

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_valid <= 1'b0;
    end else begin
      delta_valid <= wr_valid && wr_req[0].dec_en;
    end
  end

  // ==========================================================================
  // Readout of soft lists
  // ==========================================================================
  // The bank mux spans all banks, so it gets a register of its own
  logic                sym_rd_q;
  logic [SYM_RD_W-1:0] sym_mux;
  logic [SYM_RD_W-1:0] sym_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_rd_q <= 1'b0;
    end else begin
      sym_rd_q <= sym_rd_valid;
    end
  end

  always_comb begin
    sym_mux = '0;
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < LANES; b++) begin
        sym_mux = sym_mux | (sym_word[b][h] & {SYM_RD_W{sym_bank_q[h][b]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sym_rd_q) begin
      sym_data_q <= sym_mux;
    end
  end

  assign sym_rd_entries = beat_t'(sym_data_q[BEAT_W-1:0]);
  assign sym_rd_rec     = soft_rec_t'(sym_data_q[SYM_RD_W-1:BEAT_W]);

  // ==========================================================================
  // Output stage reads
  // ==========================================================================
  for (genvar i = 0; i < OUT_SYMS; i++) begin : g_out
    assign out_rd_sym[i] = out_sym[i%LANES][i/LANES];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Requests of every bank against the memory sizes
  logic [LANES-1:0] two_reads;
  logic [LANES-1:0] read_outside;
  logic [LANES-1:0] write_outside;
  logic [LANES-1:0] load_outside;
  logic [LANES-1:0] beat_extra;
  logic [LANES-1:0] edge_clash;
  logic [LANES-1:0] dec_en_split;
  logic [LANES-1:0] write_meet;
  logic             soft_outside;
  logic             sym_outside;
  logic             soft_clash;
  logic [LANES-1:0] sym_clash;

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      slot_loc_t rd_slot;
      logic      rd_hit;

      two_reads[b] = rd_valid && rd_req[b].v2_en && (rd_req[b].v1.bank == rd_req[b].v2.bank);
      read_outside[b] = rd_valid &&
          (32'(rd_req[b].node) >= NODES || 32'(rd_req[b].v1.row) >= EDGE_ROWS ||
           32'(rd_req[b].v1.bank) >= EDGE_BANKS || (rd_req[b].v2_en &&
           (32'(rd_req[b].v2.row) >= EDGE_ROWS || 32'(rd_req[b].v2.bank) >= EDGE_BANKS)));
      write_outside[b] = wr_valid &&
          (32'(wr_req[b].node) >= NODES || 32'(wr_req[b].slot.row) >= EDGE_ROWS ||
           32'(wr_req[b].slot.bank) >= EDGE_BANKS);
      load_outside[b] = load_valid[b] &&
          (32'(load_beat[b].node) >= NODES || (BEATS == 1 && load_beat[b].beat));
      beat_extra[b] = (BEATS == 1) &&
          ((rd_valid && rd_req[b].beat) || (wr_valid && wr_req[b].beat));
      dec_en_split[b] = wr_valid && (wr_req[b].dec_en != wr_req[0].dec_en);

      // The edge RAM that the write slot names, read at the write address
      rd_slot = rd_req[b].v1;
      rd_hit = (rd_req[b].v1.bank == wr_req[b].slot.bank);
      if (!rd_hit && rd_req[b].v2_en && (rd_req[b].v2.bank == wr_req[b].slot.bank)) begin
        rd_slot = rd_req[b].v2;
        rd_hit  = 1'b1;
      end
      edge_clash[b] = rd_valid && wr_valid && rd_hit && (32'(wr_req[b].slot.bank) < EDGE_BANKS) &&
          (edge_addr(rd_slot, rd_req[b].beat) == edge_addr(wr_req[b].slot, wr_req[b].beat));
    end
    soft_outside = soft_wr_valid &&
        (32'(soft_wr_req.node) >= NODES || (BEATS == 1 && soft_wr_req.beat));
    sym_outside = sym_rd_valid &&
        (32'(sym_rd_req.node) >= NODES || 32'(sym_rd_req.bank) >= LANES ||
         (BEATS == 1 && sym_rd_req.beat));

    // Words read in the cycle of their write are not defined for macros
    soft_clash = 1'b0;
    for (int unsigned b = 0; b < LANES; b++) begin
      soft_clash = soft_clash ||
          (rd_valid && soft_wr_valid && intr_addr(rd_req[b].node, rd_req[b].beat) ==
           intr_addr(soft_wr_req.node, soft_wr_req.beat));
      sym_clash[b] = sym_rd_valid && load_valid[b] && (sym_rd_req.half != half) &&
          (32'(sym_rd_req.bank) == b) &&
          (intr_addr(sym_rd_req.node, sym_rd_req.beat) ==
          intr_addr(load_beat[b].node, load_beat[b].beat));
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_write_meet
    assign write_meet[b] = (g_bank[b].g_intr[0].soft_take && g_bank[b].g_intr[0].load_take) ||
        (g_bank[b].g_intr[1].soft_take && g_bank[b].g_intr[1].load_take);
  end

  // The record is stored with each beat, so every beat of a node must carry
  // the record that its first beat brought
  chan_t             chan_first   [LANES][2][NODES];
  logic  [LANES-1:0] chan_changed;

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < LANES; b++) begin
      if (load_valid[b] && !load_beat[b].beat) begin
        chan_first[b][!half][NODE_W'(load_beat[b].node)] <= load_beat[b].chan;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      chan_changed[b] = load_valid[b] && load_beat[b].beat &&
          (load_beat[b].chan != chan_first[b][!half][NODE_W'(load_beat[b].node)]);
    end
  end

  // A read of the first beat of a node followed by its second beat returns
  // one record twice
  logic                 read_q;
  logic                 read_half_q;
  logic  [SYMIDX_W-1:0] read_node_q [LANES];
  logic  [   LANES-1:0] read_beat_q;
  logic  [   LANES-1:0] pair_q;
  chan_t                pair_chan_q [LANES];
  logic  [   LANES-1:0] pair_split;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      pair_q <= '0;
    end else begin
      read_q <= rd_valid;
      for (int unsigned b = 0; b < LANES; b++) begin
        pair_q[b] <= rd_valid && rd_req[b].beat && read_q && !read_beat_q[b] &&
                     (rd_req[b].node == read_node_q[b]) && (half == read_half_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      read_half_q <= half;
    end
    for (int unsigned b = 0; b < LANES; b++) begin
      if (rd_valid) begin
        read_node_q[b] <= rd_req[b].node;
        read_beat_q[b] <= rd_req[b].beat;
      end
      pair_chan_q[b] <= rd_chan[b];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      pair_split[b] = pair_q[b] && (rd_chan[b] != pair_chan_q[b]);
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) edge_clash == '0)
  else $error("bxb_msgmem: banks %b read and write one edge RAM at one address", edge_clash);

  a_two_reads_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) two_reads == '0)
  else $error("bxb_msgmem: banks %b get two reads in one edge RAM", two_reads);

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_outside == '0)
  else $error("bxb_msgmem: banks %b read outside the memory", read_outside);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_outside == '0)
  else $error("bxb_msgmem: banks %b write outside the memory", write_outside);

  a_load_range :
  assert property (@(posedge clk) disable iff (!rst_n) load_outside == '0)
  else $error("bxb_msgmem: banks %b load outside the half", load_outside);

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) beat_extra == '0)
  else $error("bxb_msgmem: banks %b second beat in a one-beat build", beat_extra);

  a_chan_every_beat :
  assert property (@(posedge clk) disable iff (!rst_n) chan_changed == '0)
  else $error("bxb_msgmem: banks %b second beat with another channel record", chan_changed);

  a_chan_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pair_split == '0)
  else $error("bxb_msgmem: banks %b beats of one node read with two records", pair_split);

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rd_valid,
        wr_valid,
        dec_clear,
        out_rd_valid,
        half,
        out_half,
        soft_wr_valid,
        sym_rd_valid,
        soft_busy,
        vnu_valid
      }
  ))
  else $error("bxb_msgmem: unknown control");

  // A soft write and a load beat of one cycle land in different RAMs
  a_write_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) write_meet == '0)
  else $error("bxb_msgmem: banks %b soft write and load beat on one intrinsic RAM", write_meet);

  a_read_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && sym_rd_valid |-> sym_rd_req.half != half)
  else $error("bxb_msgmem: readout and decode read on one intrinsic RAM");

  a_soft_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_clash)
  else $error("bxb_msgmem: decode read of an intrinsic word in the cycle of its soft write");

  a_sym_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n) sym_clash == '0)
  else
    $error("bxb_msgmem: banks %b readout of an intrinsic word in the cycle of its load", sym_clash);

  a_soft_write_meets_beat :
  assert property (@(posedge clk) disable iff (!rst_n) soft_wr_valid == soft_valid)
  else
    $error(
        "bxb_msgmem: soft write %0b without its VNU beat %0b",
        $sampled(
            soft_wr_valid
        ),
        $sampled(
            soft_valid
        )
    );

  a_soft_write_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_wr_valid |-> (soft_msg[0].first == !soft_wr_req.beat))
  else $error("bxb_msgmem: soft write of the wrong beat");

  a_soft_range :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_outside)
  else $error("bxb_msgmem: soft write outside the half");

  a_sym_range :
  assert property (@(posedge clk) disable iff (!rst_n) !sym_outside)
  else $error("bxb_msgmem: readout outside the half");

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) dec_clear |-> !wr_valid)
  else $error("bxb_msgmem: decision clear during a write");

  a_output_half :
  assert property (@(posedge clk) disable iff (!rst_n) (out_rd_valid && wr_valid) |-> (out_half != half))
  else $error("bxb_msgmem: output stage reads the half being decoded");

  a_out_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_valid |-> (32'(out_rd_word) < OUT_WORDS))
  else $error("bxb_msgmem: output word outside the code");

  // delta_valid is taken from bank 0 alone
  a_dec_en_uniform :
  assert property (@(posedge clk) disable iff (!rst_n) dec_en_split == '0)
  else $error("bxb_msgmem: banks %b disagree with bank 0 on the decision write", dec_en_split);
  /* verilator lint_on SYNCASYNCNET */
`endif

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================
  initial begin
    a_sym_latency :
    assert (SYM_RD_LATENCY == 2)
    else $error("bxb_msgmem: the readout takes 2 cycles");
  end

  initial begin
    a_lanes_divide :
    assert ((LANES & (LANES - 1)) == 0 && LANES <= OUT_SYMS && CFG.n_max % OUT_SYMS == 0)
    else $error("bxb_msgmem: lanes must be a power of two up to 16");
  end

  // The old decision is read in its write cycle, which only the flop array
  // of the wrapper answers with the old word
  initial begin
    a_decisions_in_flops :
    assert (longint'(SYM_W) * DEC_DEPTH <= bxb_ram_pkg::FLOP_BITS_MAX)
    else $error("bxb_msgmem: decision RAMs must stay flop arrays");
  end

endmodule
