// ============================================================================
// bxb_msgmem.sv : edge, intrinsic, channel and decision memories
// ============================================================================

module bxb_msgmem
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG         = CFG_DEFAULT,
    parameter  type         rd_req_t    = bxb_sched_pkg::mem_rd_req_t,
    parameter  type         wr_req_t    = bxb_sched_pkg::mem_wr_req_t,
    parameter  type         cnp_beat_t  = bxb_pkg::cnp_beat_t,
    parameter  type         load_beat_t = bxb_pkg::load_beat_t,
    localparam int unsigned LANES       = CFG.lanes,
    localparam int unsigned OUT_SYMS    = BEAT_ENTRIES,
    localparam int unsigned OUT_WORDS   = CFG.n_max / OUT_SYMS,
    localparam int unsigned OUT_WORD_W  = $clog2(OUT_WORDS)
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
  localparam int unsigned INTR_HALF = NODES * BEATS;
  localparam int unsigned INTR_DEPTH = 2 * INTR_HALF;
  localparam int unsigned INTR_AW = $clog2(INTR_DEPTH);
  localparam int unsigned OUT_PER_LANE = OUT_SYMS / LANES;

  /* verilator lint_off UNUSEDSIGNAL */
  // The RAM bank is chosen by the caller
  function automatic logic [EDGE_AW-1:0] edge_addr(input slot_loc_t loc, input logic beat);
    if (BEATS > 1) begin
      return EDGE_AW'({loc.row, beat});
    end
    return EDGE_AW'(loc.row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [INTR_AW-1:0] intr_addr(
      input logic which, input logic [SYMIDX_W-1:0] node, input logic beat);
    logic [INTR_AW-1:0] word;
    word = (BEATS > 1) ? INTR_AW'({node, beat}) : INTR_AW'(node);
    return which ? word + INTR_AW'(INTR_HALF) : word;
  endfunction

  // ==========================================================================
  // Banks
  // ==========================================================================
  logic [1:0] rd_v1_bank_q[LANES];
  logic [1:0] rd_v2_bank_q[LANES];

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    beat_t rd_edge[EDGE_BANKS];
    count_t count_mem[EDGE_BANKS][EDGE_ROWS];
    chan_t chan_mem[2][NODES];
    sym_t dec_mem[2][NODES];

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

`ifndef SYNTHESIS
      // Sampling the reset in disable iff is not a synchronous use of it
      /* verilator lint_off SYNCASYNCNET */
      a_no_read_during_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rd_en && wr_en) |-> (rd_addr != edge_addr(
          wr_req[b].slot, wr_req[b].beat
      )))
      else $error("bxb_msgmem: bank %0d edge %0d read and written at one address", b, m);
      /* verilator lint_on SYNCASYNCNET */
`endif
    end

    always_ff @(posedge clk) begin
      if (rd_valid) begin
        rd_v1_bank_q[b] <= rd_req[b].v1.bank;
        rd_v2_bank_q[b] <= rd_req[b].v2.bank;
      end
    end

    assign rd_v1[b] = rd_edge[rd_v1_bank_q[b]];
    assign rd_v2[b] = rd_edge[rd_v2_bank_q[b]];

    // Intrinsic lists, both halves in one RAM
    logic load_wr;

    assign load_wr = load_valid[b];

    bxb_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(INTR_DEPTH)
    ) u_intr (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (load_wr),
        .wr_addr(intr_addr(!half, load_beat[b].node, load_beat[b].beat)),
        .wr_data(load_beat[b].entries),
        .rd_en  (rd_valid),
        .rd_addr(intr_addr(half, rd_req[b].node, rd_req[b].beat)),
        .rd_data(rd_intr[b])
    );

    // Counts and channel records
    always_ff @(posedge clk) begin
      if (rd_valid) begin
        rd_count1[b] <= count_mem[rd_req[b].v1.bank][EDGE_ROW_AW'(rd_req[b].v1.row)];
        rd_count2[b] <= count_mem[rd_req[b].v2.bank][EDGE_ROW_AW'(rd_req[b].v2.row)];
        rd_chan[b]   <= chan_mem[half][NODE_W'(rd_req[b].node)];
      end
    end

    always_ff @(posedge clk) begin
      if (wr_valid && wr_req[b].dec_en) begin
        count_mem[wr_req[b].slot.bank][EDGE_ROW_AW'(wr_req[b].slot.row)] <= wr_msg[b].count;
      end
    end

    always_ff @(posedge clk) begin
      if (load_wr && !load_beat[b].beat) begin
        chan_mem[!half][NODE_W'(load_beat[b].node)] <= load_beat[b].chan;
      end
    end

    // Decisions and their change
    always_ff @(posedge clk) begin
      if (dec_clear) begin
        dec_mem[half] <= '{default: '0};
      end else if (wr_valid && wr_req[b].dec_en) begin
        dec_mem[half][NODE_W'(wr_req[b].node)] <= wr_msg[b].decision;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_valid && wr_req[b].dec_en) begin
        delta[b] <= wr_msg[b].decision ^ dec_mem[half][NODE_W'(wr_req[b].node)];
      end else begin
        delta[b] <= '0;
      end
    end

`ifndef SYNTHESIS
    // Sampling the reset in disable iff is not a synchronous use of it
    /* verilator lint_off SYNCASYNCNET */
    a_two_reads_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_valid && rd_req[b].v2_en) |-> (rd_req[b].v1.bank != rd_req[b].v2.bank))
    else $error("bxb_msgmem: bank %0d gets two reads in one edge RAM", b);

    a_read_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid |-> (32'(rd_req[b].node) < NODES && 32'(rd_req[b].v1.row) < EDGE_ROWS &&
                      rd_req[b].v1.bank < 2'd3 &&
                      (!rd_req[b].v2_en || (32'(rd_req[b].v2.row) < EDGE_ROWS && rd_req[b].v2.bank < 2'd3))))
    else $error("bxb_msgmem: bank %0d read outside the memory", b);

    a_write_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid |-> (32'(wr_req[b].node) < NODES && 32'(wr_req[b].slot.row) < EDGE_ROWS &&
                      wr_req[b].slot.bank < 2'd3))
    else $error("bxb_msgmem: bank %0d write outside the memory", b);

    a_load_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_valid[b] |-> (32'(load_beat[b].node) < NODES && (BEATS > 1 || !load_beat[b].beat)))
    else $error("bxb_msgmem: bank %0d load outside the half", b);

    a_beat_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((rd_valid && rd_req[b].beat) || (wr_valid && wr_req[b].beat)) |-> (BEATS > 1))
    else $error("bxb_msgmem: bank %0d second beat in a one-beat build", b);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_valid <= 1'b0;
    end else begin
      delta_valid <= wr_valid && wr_req[0].dec_en;
    end
  end

  // ==========================================================================
  // Output stage reads
  // ==========================================================================
  for (genvar i = 0; i < OUT_SYMS; i++) begin : g_out
    localparam int unsigned BANK = i % LANES;
    localparam int unsigned OFFSET = i / LANES;

    always_ff @(posedge clk) begin
      if (out_rd_valid) begin
        out_rd_sym[i] <= g_bank[BANK].dec_mem[out_half][NODE_W'(out_rd_word*OUT_PER_LANE+OFFSET)];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_valid, wr_valid, dec_clear, out_rd_valid, half, out_half}
  ))
  else $error("bxb_msgmem: unknown control");

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) dec_clear |-> !wr_valid)
  else $error("bxb_msgmem: decision clear during a write");

  a_output_half :
  assert property (@(posedge clk) disable iff (!rst_n) (out_rd_valid && wr_valid) |-> (out_half != half))
  else $error("bxb_msgmem: output stage reads the half being decoded");

  a_out_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_valid |-> (32'(out_rd_word) < OUT_WORDS))
  else $error("bxb_msgmem: output word outside the code");

  a_dec_en_uniform :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (wr_req[0].dec_en == wr_req[LANES-1].dec_en))
  else $error("bxb_msgmem: banks disagree on the decision write");
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    a_lanes_divide :
    assert ((LANES & (LANES - 1)) == 0 && LANES <= OUT_SYMS && CFG.n_max % OUT_SYMS == 0)
    else $error("bxb_msgmem: lanes must be a power of two up to 16");
  end
`endif

endmodule
