// ============================================================================
// bxb_sched_sym.sv : symbol record readout and write
// ============================================================================

module bxb_sched_sym
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG          = CFG_DEFAULT,
    parameter  type         dma_cmd_t    = bxb_pkg::dma_cmd_t,
    parameter  type         dma_wdata_t  = bxb_pkg::dma_wdata_t,
    parameter  type         dma_wrsp_t   = bxb_pkg::dma_wrsp_t,
    parameter  type         sym_rd_req_t = bxb_sched_pkg::sym_rd_req_t,
    localparam int unsigned LANES        = CFG.lanes,
    localparam int unsigned LANE_W       = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Frame from the output stage
    input  logic                     start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the half, code size and record fields are read here
    input  frame_rec_t               rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     done,
    output logic                     err,
    // Intrinsic word reads
    output logic                     rd_valid,
    output sym_rd_req_t              rd_req,
    input  beat_t                    rd_entries,
    input  soft_rec_t                rd_rec,
    // Readout position
    output logic                     active,
    output logic                     active_half,
    output logic        [SYMIDX_W:0] pos,
    output logic                     readout_end,
    // DMA write client
    output logic                     dma_cmd_valid,
    input  logic                     dma_cmd_ready,
    output dma_cmd_t                 dma_cmd,
    output logic                     dma_wdata_valid,
    input  logic                     dma_wdata_ready,
    output dma_wdata_t               dma_wdata,
    input  logic                     dma_wrsp_valid,
    output logic                     dma_wrsp_ready,
    input  dma_wrsp_t                dma_wrsp
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SLOT_W = 3;  // output beats of a record, 1..5
  localparam int unsigned HALF_ENTRIES = BEAT_ENTRIES;
  localparam int unsigned REC_ENTRIES = 2 * BEAT_ENTRIES;
  localparam int unsigned PAIRS_PER_BEAT = DMA_BEAT_BYTES / 2;
  localparam int unsigned PAIR_SHIFT = $clog2(PAIRS_PER_BEAT);
  localparam int unsigned SUM_W = $clog2((1 << NM_W) + PAIRS_PER_BEAT);
  localparam int unsigned REC_BEATS_MAX = 5;
  localparam int unsigned PAIRS = REC_BEATS_MAX * PAIRS_PER_BEAT;
  localparam int unsigned NODE_SHIFT = LANE_W_MAX - LANE_W;

  // One output beat on its way from the read to the FIFO
  typedef struct packed {
    logic              valid;
    logic              read;      // a word is read in this beat's slot
    logic              high;      // word beat 1, entries 16 to 31
    logic              complete;  // every word of the symbol is read
    logic              finish;    // last read of the readout
    logic [SLOT_W-1:0] slot;      // output beat within the record
    logic              last;      // last beat of the command
  } token_t;

  // The same beat at the formatter
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              last;
  } fmt_tag_t;

  // ==========================================================================
  // Job
  // ==========================================================================
  logic                reading;
  logic                cmd_pending;
  logic                rsp_pending;
  logic                two_words;
  logic [    NM_W-1:0] record_k;
  logic [  SLOT_W-1:0] slot_last;
  logic [SYMIDX_W-1:0] node_last;
  logic [  SLOT_W-1:0] start_beats;
  logic [SYMIDX_W-1:0] start_nodes;
  logic [SYMIDX_W-1:0] start_syms;

  // Records of K entries take K + 1 pairs, rounded up to whole beats, and
  // symbols sit LANES to a node index
  assign start_beats = SLOT_W'((SUM_W'(rec.sym_k) + SUM_W'(PAIRS_PER_BEAT)) >> PAIR_SHIFT);
  assign start_nodes = SYMIDX_W'(rec.nb) * SYMIDX_W'(int'(rec.zsel) + 1) << NODE_SHIFT;
  assign start_syms  = SYMIDX_W'(rec.nb) * SYMIDX_W'(int'(rec.zsel) + 1) << LANE_W_MAX;

  // ==========================================================================
  // Read issue
  // ==========================================================================
  logic   [    SLOT_W-1:0] rd_slot;
  logic   [    LANE_W-1:0] rd_bank;
  logic   [  SYMIDX_W-1:0] rd_node;
  logic                    slot_read;
  logic                    slot_high;
  logic                    sym_last;
  logic                    issue;
  logic   [FIFO_CNT_W-1:0] in_flight;
  logic   [FIFO_CNT_W-1:0] fifo_count;
  logic                    push;
  token_t                  issue_token;

  assign slot_read = (rd_slot == '0) || (two_words && rd_slot == SLOT_W'(1));
  assign slot_high = (rd_slot == SLOT_W'(1));
  assign sym_last  = (rd_bank == LANE_W'(LANES - 1)) && (rd_node == node_last);
  assign issue     = reading && (in_flight + fifo_count < FIFO_CNT_W'(FIFO_DEPTH));

  always_comb begin
    issue_token          = '0;
    issue_token.valid    = issue;
    issue_token.read     = slot_read;
    issue_token.high     = slot_high;
    issue_token.complete = two_words ? slot_high : (rd_slot == '0);
    issue_token.finish   = issue_token.complete && sym_last;
    issue_token.slot     = rd_slot;
    issue_token.last     = (rd_slot == slot_last) && sym_last;
  end

  assign rd_valid = issue && slot_read;

  always_comb begin
    rd_req      = '0;
    rd_req.half = active_half;
    rd_req.bank = LANE_W_MAX'(rd_bank);
    rd_req.node = rd_node;
    rd_req.beat = slot_high;
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  token_t    token_pipe[SYM_RD_LATENCY];
  fmt_tag_t  token_fmt;
  beat_t     words     [             2];
  soft_rec_t info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < SYM_RD_LATENCY; stage++) begin
        token_pipe[stage] <= '0;
      end
      token_fmt <= '0;
    end else begin
      token_pipe[0] <= issue_token;
      for (int unsigned stage = 1; stage < SYM_RD_LATENCY; stage++) begin
        token_pipe[stage] <= token_pipe[stage-1];
      end
      token_fmt.valid <= token_pipe[SYM_RD_LATENCY-1].valid;
      token_fmt.slot  <= token_pipe[SYM_RD_LATENCY-1].slot;
      token_fmt.last  <= token_pipe[SYM_RD_LATENCY-1].last;
    end
  end

  // Record data is qualified by its token, so it needs no reset
  always_ff @(posedge clk) begin
    if (token_pipe[SYM_RD_LATENCY-1].valid && token_pipe[SYM_RD_LATENCY-1].read) begin
      if (token_pipe[SYM_RD_LATENCY-1].high) begin
        words[1] <= rd_entries;
      end else begin
        words[0] <= rd_entries;
        info     <= rd_rec;
      end
    end
  end

  // ==========================================================================
  // Record format
  // ==========================================================================
  // Byte pair p of a record is the count and gamma for p = 0 and entry p - 1
  // after that. Output beat j takes pairs 8j to 8j + 7, so every beat is a
  // 5:1 select of the held record.
  logic       [    15:0] pairs         [PAIRS];
  logic       [NM_W-1:0] valid_to;
  dma_wdata_t            fifo_in;
  logic                  fifo_in_ready;

  assign valid_to = (NM_W'(info.count) < record_k) ? NM_W'(info.count) : record_k;

  always_comb begin
    pairs[0] = {8'(info.gamma), 8'(info.count)};
    for (int unsigned i = 0; i < PAIRS - 1; i++) begin
      if (i < REC_ENTRIES && NM_W'(i) < valid_to) begin
        pairs[i+1] = {
          8'(words[i/HALF_ENTRIES][i%HALF_ENTRIES].ldr), words[i/HALF_ENTRIES][i%HALF_ENTRIES].sym
        };
      end else begin
        pairs[i+1] = '0;
      end
    end
  end

  always_comb begin
    fifo_in      = '0;
    fifo_in.last = token_fmt.last;
    for (int unsigned pair = 0; pair < PAIRS_PER_BEAT; pair++) begin
      for (int unsigned beat = 0; beat < REC_BEATS_MAX; beat++) begin
        if (token_fmt.slot == SLOT_W'(beat)) begin
          fifo_in.data[pair*16+:16] = pairs[beat*PAIRS_PER_BEAT+pair];
        end
      end
    end
  end

  assign push = token_fmt.valid;

  bxb_fifo #(
      .T    (dma_wdata_t),
      .DEPTH(FIFO_DEPTH)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(dma_wdata_valid),
      .out_ready(dma_wdata_ready),
      .out_data (dma_wdata),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading     <= 1'b0;
      cmd_pending <= 1'b0;
      rsp_pending <= 1'b0;
      active      <= 1'b0;
      active_half <= 1'b0;
      pos         <= '0;
      readout_end <= 1'b0;
      done        <= 1'b0;
      err         <= 1'b0;
      two_words   <= 1'b0;
      record_k    <= '0;
      slot_last   <= '0;
      node_last   <= '0;
      rd_slot     <= '0;
      rd_bank     <= '0;
      rd_node     <= '0;
      in_flight   <= '0;
      dma_cmd     <= '0;
    end else begin
      readout_end <= 1'b0;
      done        <= 1'b0;
      in_flight   <= in_flight + FIFO_CNT_W'(issue) - FIFO_CNT_W'(push);

      if (start) begin
        reading       <= 1'b1;
        cmd_pending   <= 1'b1;
        rsp_pending   <= 1'b1;
        active        <= 1'b1;
        active_half   <= rec.half;
        pos           <= '0;
        err           <= 1'b0;
        two_words     <= (rec.sym_k > NM_W'(HALF_ENTRIES));
        record_k      <= rec.sym_k;
        slot_last     <= start_beats - 1'b1;
        node_last     <= start_nodes - 1'b1;
        rd_slot       <= '0;
        rd_bank       <= '0;
        rd_node       <= '0;
        dma_cmd.addr  <= rec.sym_addr;
        dma_cmd.beats <= DMA_BEATS_W'(start_syms) * DMA_BEATS_W'(start_beats);
      end

      if (issue) begin
        if (rd_slot == slot_last) begin
          rd_slot <= '0;
          if (rd_bank == LANE_W'(LANES - 1)) begin
            rd_bank <= '0;
            rd_node <= rd_node + 1'b1;
          end else begin
            rd_bank <= rd_bank + 1'b1;
          end
          if (sym_last) begin
            reading <= 1'b0;
          end
        end else begin
          rd_slot <= rd_slot + 1'b1;
        end
      end

      // A symbol counts as read once its last word is back, so a load behind
      // the readout never meets a read still in the memory pipeline
      if (token_pipe[SYM_RD_LATENCY-1].valid && token_pipe[SYM_RD_LATENCY-1].complete) begin
        pos <= pos + 1'b1;
        if (token_pipe[SYM_RD_LATENCY-1].finish) begin
          active      <= 1'b0;
          readout_end <= 1'b1;
        end
      end

      if (dma_cmd_valid && dma_cmd_ready) begin
        cmd_pending <= 1'b0;
      end

      if (dma_wrsp_valid && dma_wrsp_ready) begin
        rsp_pending <= 1'b0;
        err         <= dma_wrsp.err;
        done        <= 1'b1;
      end
    end
  end

  assign dma_cmd_valid  = cmd_pending;
  assign dma_wrsp_ready = rsp_pending && !cmd_pending;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (PAIRS_PER_BEAT != (1 << PAIR_SHIFT)) begin : g_bad_pairs
    $fatal(1, "bxb_sched_sym: byte pairs per beat must be a power of two");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Beats pushed in the current command
  int unsigned pushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= 0;
    end else if (start) begin
      pushed <= 0;
    end else if (push) begin
      pushed <= pushed + 1;
    end
  end

  // Readout from its start to readout_end, and its field
  logic   readout_open;
  logic   readout_closed;
  field_e readout_field;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_open   <= 1'b0;
      readout_closed <= 1'b0;
      readout_field  <= GF16;
    end else if (start) begin
      readout_open   <= 1'b1;
      readout_closed <= 1'b0;
      readout_field  <= rec.field;
    end else if (readout_end) begin
      readout_open   <= 1'b0;
      readout_closed <= 1'b1;
    end
  end

  // Symbol bytes of the pushed beat with bits above m, all but the count
  sym_t above_m;
  logic sym_over;

  assign above_m = ~field_mask(readout_field);

  always_comb begin
    sym_over = 1'b0;
    for (int unsigned pair = 0; pair < PAIRS_PER_BEAT; pair++) begin
      if ((token_fmt.slot != '0 || pair != 0) && ((fifo_in.data[pair*16+:SYM_W] & above_m) != '0)) begin
        sym_over = 1'b1;
      end
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, dma_cmd_ready, dma_wdata_ready, dma_wrsp_valid}
  ))
  else $error("bxb_sched_sym: unknown handshake");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (!reading && !rsp_pending && !active && in_flight == '0 && fifo_count == '0))
  else $error("bxb_sched_sym: readout started while the last one runs");

  a_start_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (rec.sym_out && !rec.aborted && rec.sym_k != '0 && 32'(rec.sym_k) <= REC_ENTRIES))
  else $error("bxb_sched_sym: readout of a record without symbol output");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_in_ready)
  else $error("bxb_sched_sym: record beat pushed into a full FIFO");

  a_read_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> active)
  else $error("bxb_sched_sym: word read outside a readout");

  a_words_per_beats :
  assert property (@(posedge clk) disable iff (!rst_n) two_words |-> (slot_last >= SLOT_W'(2)))
  else $error("bxb_sched_sym: record shorter than its words");

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (fifo_in.last == (pushed + 1 == 32'(dma_cmd.beats))))
  else $error("bxb_sched_sym: last flag off the command length");

  a_pos_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> (32'(pos) <= 32'(node_last + 1'b1) * LANES))
  else $error("bxb_sched_sym: readout position past the code");

  a_end_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n)
      readout_end |-> (!active && 32'(pos) == 32'(node_last + 1'b1) * LANES))
  else $error("bxb_sched_sym: readout ended short of the code");

  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !readout_open)
  else $error("bxb_sched_sym: readout started before the last one ended");

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) readout_end |-> readout_open)
  else $error("bxb_sched_sym: readout end without a readout in progress");

  a_end_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> readout_closed)
  else $error("bxb_sched_sym: done before the readout ended");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_cmd_valid && !dma_cmd_ready) |=> (dma_cmd_valid && $stable(
      dma_cmd
  )))
  else $error("bxb_sched_sym: DMA command changed or dropped while waiting");

  a_sym_in_field :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !sym_over)
  else $error("bxb_sched_sym: record symbol with bits above the field width");

  a_response_pending :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wrsp_valid |-> rsp_pending)
  else $error("bxb_sched_sym: write response without a command");

  a_response_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dma_wrsp_valid && dma_wrsp_ready) |->
      (!reading && in_flight == '0 && fifo_count == '0 && pushed == 32'(dma_cmd.beats)))
  else $error("bxb_sched_sym: write response before every beat was sent");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
