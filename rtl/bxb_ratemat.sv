// ============================================================================
// bxb_ratemat.sv : rate recovery, HARQ combining and channel records
// ============================================================================

module bxb_ratemat #(
    parameter  bxb_pkg::cfg_t CFG       = bxb_pkg::CFG_DEFAULT,
    parameter  int unsigned   SOFT_JOBS = 4,
    parameter  type           JOB_T     = bxb_pkg::job_t,
    parameter  type           CHAN_T    = bxb_pkg::chan_t,
    parameter  type           CMD_T     = bxb_pkg::dma_cmd_t,
    parameter  type           RDATA_T   = bxb_pkg::dma_rdata_t,
    parameter  type           WDATA_T   = bxb_pkg::dma_wdata_t,
    parameter  type           WRSP_T    = bxb_pkg::dma_wrsp_t,
    localparam int unsigned   SEQ_W     = bxb_pkg::SEQ_W,
    localparam int unsigned   SYMIDX_W  = bxb_pkg::SYMIDX_W
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic job_valid,
    output logic job_ready,
    input  JOB_T job,
    input  logic job_abort,

    // LLR read client
    output logic   llr_cmd_valid,
    input  logic   llr_cmd_ready,
    output CMD_T   llr_cmd,
    input  logic   llr_data_valid,
    output logic   llr_data_ready,
    input  RDATA_T llr_data,

    // Soft input read client
    output logic   soft_in_cmd_valid,
    input  logic   soft_in_cmd_ready,
    output CMD_T   soft_in_cmd,
    input  logic   soft_in_data_valid,
    output logic   soft_in_data_ready,
    input  RDATA_T soft_in_data,

    // Soft output write client
    output logic   soft_out_cmd_valid,
    input  logic   soft_out_cmd_ready,
    output CMD_T   soft_out_cmd,
    output logic   soft_out_data_valid,
    input  logic   soft_out_data_ready,
    output WDATA_T soft_out_data,
    input  logic   soft_out_rsp_valid,
    output logic   soft_out_rsp_ready,
    input  WRSP_T  soft_out_rsp,

    // Client abort, shared by the three clients
    output logic dma_abort,
    input  logic llr_drained,
    input  logic soft_in_drained,
    input  logic soft_out_drained,

    // Channel records in codeword order
    output logic                 sym_valid,
    input  logic                 sym_ready,
    output logic  [SYMIDX_W-1:0] sym_index,
    output CHAN_T                sym_chan,

    // End of the load of a job
    output logic             done_valid,
    input  logic             done_ready,
    output logic [SEQ_W-1:0] done_seq,
    output logic             done_read_err,
    output logic             done_aborted,

    // Soft output outcome, one per job in job order
    output logic             soft_valid,
    input  logic             soft_ready,
    output logic [SEQ_W-1:0] soft_seq,
    output logic             soft_written_full,
    output logic             soft_write_err
);

  import bxb_pkg::*;

  localparam int unsigned LANES = AXI_DATA_W / 8;
  localparam int unsigned BYTES_W = 13;
  localparam int unsigned PEND_W = $clog2(SOFT_JOBS + 1);
  localparam int unsigned WINDOW_W = $clog2(2 * LANES + 1);
  localparam int unsigned PACK_W = $clog2(LANES + BITS_MAX + 1);
  localparam logic [5:0] LLR_LOW = 6'b10_0000;
  localparam logic signed [SOFT_W:0] SUM_MAX = (SOFT_W + 1)'(SOFT_MAX);
  localparam logic signed [SOFT_W:0] SUM_MIN = -SUM_MAX;
  localparam logic signed [SOFT_W:0] LLR_MIN = -(SOFT_W + 1)'(LDR_MAX);
  localparam logic [SOFT_W:0] MAG_MAX = (SOFT_W + 1)'(LDR_MAX);

  typedef enum logic [3:0] {
    IDLE,
    SETUP,
    SIZES,
    CMD_SOFT_IN,
    CMD_LLR,
    CMD_SOFT_OUT,
    RUN,
    FINISH,
    REPORT,
    ABORT_WAIT,
    ABORT_DRAIN
  } state_e;

  typedef struct packed {
    logic [SYMIDX_W-1:0] index;
    CHAN_T               chan;
  } sym_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             expect_rsp;
    logic             read_err;
  } pend_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             read_err;
    logic             aborted;
  } done_t;

  state_e                               state;
  logic                                 rst_live;
  logic                                 aborted_job;
  logic                                 flushing;
  logic                                 running;

  // Job constants, fields for later stages left unused
  /* verilator lint_off UNUSEDSIGNAL */
  JOB_T                                 job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [            3:0]             bits;
  logic   [   SYMIDX_W-1:0]             symbols;
  logic   [   SYMIDX_W-1:0]             sent_symbols;
  logic   [   SYMIDX_W-1:0]             punct_end;
  logic   [   SYMIDX_W-1:0]             short_end;
  logic   [DMA_BEATS_W-1:0]             llr_beats;
  logic   [DMA_BEATS_W-1:0]             soft_beats;
  logic   [DMA_BEATS_W-1:0]             blocks;
  logic   [    BYTES_W-1:0]             llr_bytes;
  logic                                 read_err;

  // Symbol walk
  logic   [   SYMIDX_W-1:0]             index;
  logic   [   SYMIDX_W-1:0]             index_next;
  logic                                 at_punct;
  logic                                 at_short;
  logic                                 walk_done;
  logic                                 fire;
  logic                                 take_llr;
  logic                                 take_soft;

  // Streams
  logic   [      LANES-1:0][ LLR_W-1:0] llr_beat;
  logic   [      LANES-1:0][SOFT_W-1:0] soft_beat;
  logic   [   BITS_MAX-1:0][ LLR_W-1:0] llr_head;
  logic   [   BITS_MAX-1:0][SOFT_W-1:0] soft_head;
  logic   [   WINDOW_W-1:0]             llr_count;
  logic   [   WINDOW_W-1:0]             soft_count;
  logic   [DMA_BEATS_W-1:0]             llr_seen;
  logic   [DMA_BEATS_W-1:0]             soft_seen;
  logic                                 llr_push;
  logic                                 llr_window_ready;
  logic                                 soft_window_ready;
  logic                                 soft_push;

  // Combining and records
  logic   [   BITS_MAX-1:0][SOFT_W-1:0] combined;
  CHAN_T                                chan;
  sym_t                                 sym_in;
  sym_t                                 sym_out;
  logic                                 sym_in_ready;
  logic                                 sym_out_valid;

  // Soft output
  logic                                 pack_space;
  logic                                 pack_valid;
  logic                                 pack_ready;
  logic   [      LANES-1:0][SOFT_W-1:0] pack_beat;
  logic   [     PACK_W-1:0]             pack_count;
  logic   [DMA_BEATS_W-1:0]             pack_beats;
  WDATA_T                               out_in;
  logic                                 out_valid;

  // Results
  logic                                 pend_push;
  logic                                 pend_in_ready;
  pend_t                                pend_in;
  logic                                 pend_valid;
  logic                                 pend_pop;
  pend_t                                pend_head;
  logic   [     PEND_W-1:0]             pend_count;
  logic                                 done_push;
  logic                                 done_in_ready;
  done_t                                done_in;
  done_t                                done_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy of the result queue is not needed
  logic   [            1:0]             done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Job control
  // ==========================================================================
  assign running   = (state == RUN);
  assign flushing  = (state == ABORT_WAIT) || (state == ABORT_DRAIN);
  assign dma_abort = (state == ABORT_DRAIN);
  assign job_ready = (state == IDLE) && rst_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_live <= 1'b0;
    end else begin
      rst_live <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      unique case (state)
        IDLE: begin
          if (job_valid && job_ready) begin
            state <= SETUP;
          end
        end
        SETUP:   state <= job_abort ? ABORT_WAIT : SIZES;
        SIZES: begin
          if (job_abort) begin
            state <= ABORT_WAIT;
          end else if (job_q.flags.harq_in) begin
            state <= CMD_SOFT_IN;
          end else if (sent_symbols != '0) begin
            state <= CMD_LLR;
          end else if (job_q.flags.harq_out) begin
            state <= CMD_SOFT_OUT;
          end else begin
            state <= RUN;
          end
        end
        CMD_SOFT_IN: begin
          if (job_abort) begin
            state <= ABORT_WAIT;
          end else if (soft_in_cmd_ready) begin
            if (llr_beats != '0) begin
              state <= CMD_LLR;
            end else if (job_q.flags.harq_out) begin
              state <= CMD_SOFT_OUT;
            end else begin
              state <= RUN;
            end
          end
        end
        CMD_LLR: begin
          if (job_abort) begin
            state <= ABORT_WAIT;
          end else if (llr_cmd_ready) begin
            state <= job_q.flags.harq_out ? CMD_SOFT_OUT : RUN;
          end
        end
        CMD_SOFT_OUT: begin
          if (job_abort) begin
            state <= ABORT_WAIT;
          end else if (soft_out_cmd_ready) begin
            state <= RUN;
          end
        end
        RUN: begin
          if (job_abort) begin
            state <= ABORT_WAIT;
          end else if (walk_done) begin
            state <= FINISH;
          end
        end
        FINISH: begin
          if (job_abort) begin
            state <= ABORT_WAIT;
          end else if (!sym_out_valid && pack_count == '0 && !out_valid) begin
            state <= REPORT;
          end
        end
        REPORT: begin
          if (pend_in_ready && done_in_ready) begin
            state <= IDLE;
          end
        end
        // Responses of earlier jobs come back before the client is aborted
        ABORT_WAIT: begin
          if (pend_count == '0) begin
            state <= ABORT_DRAIN;
          end
        end
        ABORT_DRAIN: begin
          if (llr_drained && soft_in_drained && soft_out_drained) begin
            state <= REPORT;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Job sizes
  // ==========================================================================
  // N = nb * Z and the transmitted symbols take two cycles after the job is
  // taken, so no multiply sits in the walk.
  logic job_clk;

  bxb_clk_gate u_job_gate (
      .clk        (clk),
      .enable     (job_valid && job_ready),
      .test_enable(1'b0),
      .clk_gated  (job_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q <= job;
  end

  always_ff @(posedge clk) begin
    if (state == SETUP) begin
      unique case (job_q.info.field)
        GF16:    bits <= 4'd4;
        GF64:    bits <= 4'd6;
        default: bits <= 4'd8;
      endcase
      unique case (job_q.info.zsel)
        Z16:     blocks <= DMA_BEATS_W'(job_q.info.nb);
        Z32:     blocks <= DMA_BEATS_W'(job_q.info.nb) << 1;
        Z48:     blocks <= DMA_BEATS_W'(job_q.info.nb) * 3;
        default: blocks <= DMA_BEATS_W'(job_q.info.nb) << 2;
      endcase
      punct_end <= job_q.punct_start + job_q.punct_len;
      short_end <= job_q.short_start + job_q.short_len;
    end
  end

  assign symbols      = SYMIDX_W'(blocks << 4);
  assign sent_symbols = symbols - job_q.punct_len - job_q.short_len;

  always_comb begin
    unique case (bits)
      4'd4:    llr_bytes = BYTES_W'(sent_symbols) << 2;
      4'd6:    llr_bytes = (BYTES_W'(sent_symbols) << 2) + (BYTES_W'(sent_symbols) << 1);
      default: llr_bytes = BYTES_W'(sent_symbols) << 3;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == SIZES) begin
      llr_beats <= DMA_BEATS_W'((llr_bytes + BYTES_W'(LANES - 1)) >> 4);
    end
  end

  always_comb begin
    unique case (bits)
      4'd4:    soft_beats = blocks << 2;
      4'd6:    soft_beats = (blocks << 2) + (blocks << 1);
      default: soft_beats = blocks << 3;
    endcase
  end

  // ==========================================================================
  // DMA commands
  // ==========================================================================
  // The soft input command goes first, because the DMA holds it while any
  // soft output write is outstanding, this job's own included. A command
  // taken in the cycle of an abort is cancelled by the client abort.
  assign soft_in_cmd_valid  = (state == CMD_SOFT_IN);
  assign llr_cmd_valid      = (state == CMD_LLR);
  assign soft_out_cmd_valid = (state == CMD_SOFT_OUT);

  always_comb begin
    soft_in_cmd        = '0;
    soft_in_cmd.addr   = job_q.soft_in_addr;
    soft_in_cmd.beats  = soft_beats;
    llr_cmd            = '0;
    llr_cmd.addr       = job_q.llr_addr;
    llr_cmd.beats      = llr_beats;
    soft_out_cmd       = '0;
    soft_out_cmd.addr  = job_q.soft_out_addr;
    soft_out_cmd.beats = soft_beats;
  end

  // ==========================================================================
  // Input streams
  // ==========================================================================
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      llr_beat[lane]  = llr_data.data[lane*8+:LLR_W];
      soft_beat[lane] = soft_in_data.data[lane*8+:SOFT_W];
    end
  end

  // No ready in reset or in the cycle it is released
  assign llr_data_ready     = llr_window_ready && rst_live;
  assign soft_in_data_ready = soft_window_ready && rst_live;

  assign llr_push           = llr_data_valid && llr_data_ready && !flushing;
  assign soft_push          = soft_in_data_valid && soft_in_data_ready && !flushing;

  bxb_ratemat_unpack #(
      .BYTE_W(LLR_W)
  ) u_llr (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flushing || state == REPORT),
      .beat_valid(llr_data_valid && rst_live),
      .beat_ready(llr_window_ready),
      .beat      (llr_beat),
      .take      (take_llr),
      .take_bytes(bits),
      .head      (llr_head),
      .count     (llr_count)
  );

  bxb_ratemat_unpack #(
      .BYTE_W(SOFT_W)
  ) u_soft_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flushing || state == REPORT),
      .beat_valid(soft_in_data_valid && rst_live),
      .beat_ready(soft_window_ready),
      .beat      (soft_beat),
      .take      (take_soft),
      .take_bytes(bits),
      .head      (soft_head),
      .count     (soft_count)
  );

  // Beats seen and read errors of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_seen  <= '0;
      soft_seen <= '0;
      read_err  <= 1'b0;
    end else if (state == SETUP) begin
      llr_seen  <= '0;
      soft_seen <= '0;
      read_err  <= 1'b0;
    end else begin
      if (llr_push) begin
        llr_seen <= llr_seen + 1'b1;
      end
      if (soft_push) begin
        soft_seen <= soft_seen + 1'b1;
      end
      if ((llr_push && llr_data.err) || (soft_push && soft_in_data.err)) begin
        read_err <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Symbol walk
  // ==========================================================================
  // Punctured and shortened symbols take no LLR bytes, every symbol takes
  // soft bytes when the job combines.
  assign take_llr = fire && !at_punct && !at_short;
  assign take_soft = fire && job_q.flags.harq_in;
  assign walk_done = (index == symbols);
  assign index_next = index + 1'b1;

  assign fire = running && !walk_done && sym_in_ready &&
      (!job_q.flags.harq_out || pack_space) &&
      (at_punct || at_short || llr_count >= WINDOW_W'(bits)) &&
      (!job_q.flags.harq_in || soft_count >= WINDOW_W'(bits));

  always_ff @(posedge clk) begin
    if (state == SIZES) begin
      index    <= '0;
      at_punct <= (job_q.punct_len != '0) && (job_q.punct_start == '0);
      at_short <= (job_q.short_len != '0) && (job_q.short_start == '0);
    end else if (fire) begin
      index    <= index_next;
      at_punct <= (index_next >= job_q.punct_start) && (index_next < punct_end);
      at_short <= (index_next >= job_q.short_start) && (index_next < short_end);
    end
  end

  // ==========================================================================
  // Combining and channel record
  // ==========================================================================
  // S = sat127(soft_in + L) also serves as the decoder value without HARQ
  // input, because then soft_in is 0 and |L| <= 31.
  always_comb begin
    chan        = '0;
    chan.forced = at_short;
    for (int unsigned bit_index = 0; bit_index < BITS_MAX; bit_index++) begin
      logic signed [SOFT_W:0] llr;
      logic signed [SOFT_W:0] stored;
      logic signed [SOFT_W:0] sum;
      logic        [SOFT_W:0] magnitude;

      llr = '0;
      if (!at_punct && !at_short) begin
        llr = (llr_head[bit_index] == LLR_LOW) ?
            LLR_MIN : (SOFT_W + 1)'($signed(llr_head[bit_index]));
      end
      stored = job_q.flags.harq_in ? (SOFT_W + 1)'($signed(soft_head[bit_index])) : '0;
      sum = stored + llr;
      if (sum > SUM_MAX) begin
        sum = SUM_MAX;
      end else if (sum < SUM_MIN) begin
        sum = SUM_MIN;
      end
      combined[bit_index] = SOFT_W'(sum);

      magnitude = sum[SOFT_W] ? (SOFT_W + 1)'(-sum) : sum;
      if (32'(bit_index) < 32'(bits)) begin
        if (at_short) begin
          chan.mag[bit_index] = LDR_W'(LDR_MAX);
        end else begin
          chan.hard[bit_index] = sum[SOFT_W];
          chan.mag[bit_index]  = (magnitude > MAG_MAX) ? LDR_W'(LDR_MAX) : LDR_W'(magnitude);
        end
      end
    end
  end

  always_comb begin
    sym_in.index = index;
    sym_in.chan  = chan;
  end

  bxb_skid #(
      .T(sym_t)
  ) u_sym (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire),
      .in_ready (sym_in_ready),
      .in_data  (sym_in),
      .out_valid(sym_out_valid),
      .out_ready(sym_ready || flushing),
      .out_data (sym_out)
  );

  assign sym_valid = sym_out_valid && !flushing;
  assign sym_index = sym_out.index;
  assign sym_chan  = sym_out.chan;

  // ==========================================================================
  // Soft output
  // ==========================================================================
  bxb_ratemat_pack #(
      .BYTE_W(SOFT_W)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flushing),
      .give      (fire && job_q.flags.harq_out),
      .give_bytes(bits),
      .bytes     (combined),
      .space     (pack_space),
      .beat_valid(pack_valid),
      .beat_ready(pack_ready),
      .beat      (pack_beat),
      .count     (pack_count)
  );

  always_ff @(posedge clk) begin
    if (state == SIZES) begin
      pack_beats <= '0;
    end else if (pack_valid && pack_ready) begin
      pack_beats <= pack_beats + 1'b1;
    end
  end

  always_comb begin
    out_in      = '0;
    out_in.data = pack_beat;
    out_in.last = (pack_beats == soft_beats - 1'b1);
  end

  bxb_skid #(
      .T(WDATA_T)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_valid && !flushing),
      .in_ready (pack_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(soft_out_data_ready || flushing),
      .out_data (soft_out_data)
  );

  assign soft_out_data_valid = out_valid && !flushing;

  // ==========================================================================
  // Results
  // ==========================================================================
  // An aborted job has no response to wait for, because the DMA discards it.
  assign pend_push           = (state == REPORT) && pend_in_ready && done_in_ready;
  assign done_push           = pend_push;
  assign pend_in.seq         = job_q.seq;
  assign pend_in.expect_rsp  = job_q.flags.harq_out && !aborted_job;
  assign pend_in.read_err    = read_err;
  assign done_in.seq         = job_q.seq;
  assign done_in.read_err    = read_err;
  assign done_in.aborted     = aborted_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_job <= 1'b0;
    end else if (state == SETUP) begin
      aborted_job <= 1'b0;
    end else if (state == ABORT_WAIT) begin
      aborted_job <= 1'b1;
    end
  end

  bxb_fifo #(
      .T    (pend_t),
      .DEPTH(SOFT_JOBS)
  ) u_pend (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_push),
      .in_ready (pend_in_ready),
      .in_data  (pend_in),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data (pend_head),
      .count    (pend_count)
  );

  assign soft_valid         = pend_valid && (!pend_head.expect_rsp || soft_out_rsp_valid);
  assign pend_pop           = soft_valid && soft_ready;
  assign soft_out_rsp_ready = pend_valid && pend_head.expect_rsp && soft_ready;
  assign soft_seq           = pend_head.seq;
  assign soft_write_err     = pend_head.expect_rsp && soft_out_rsp.err;
  assign soft_written_full  = pend_head.expect_rsp && !soft_out_rsp.err && !pend_head.read_err;

  bxb_fifo #(
      .T    (done_t),
      .DEPTH(2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_in_ready),
      .in_data  (done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done_out),
      .count    (done_count)
  );

  assign done_seq      = done_out.seq;
  assign done_read_err = done_out.read_err;
  assign done_aborted  = done_out.aborted;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (CFG.n_max > 2 ** SYMIDX_W - 1) begin : g_bad_symidx
    $fatal(1, "bxb_ratemat: symbol index too narrow for the configuration");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_streams_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == REPORT) && !aborted_job |->
      (llr_seen == llr_beats) && (soft_seen == (job_q.flags.harq_in ? soft_beats : '0)))
  else $error("bxb_ratemat: beat count of a stream differs from its command");

  a_no_stray_llr :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_push |-> (state inside {CMD_SOFT_OUT, RUN, FINISH}) && (llr_seen < llr_beats))
  else $error("bxb_ratemat: LLR beat outside its command");

  a_no_stray_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_push |-> job_q.flags.harq_in && (soft_seen < soft_beats))
  else $error("bxb_ratemat: soft input beat outside its command");

  a_llr_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_push |-> (llr_data.last == (llr_seen == llr_beats - 1'b1)))
  else $error("bxb_ratemat: LLR last flag out of place");

  a_soft_in_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_push |-> (soft_in_data.last == (soft_seen == soft_beats - 1'b1)))
  else $error("bxb_ratemat: soft input last flag out of place");

  a_soft_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid && pack_ready |-> job_q.flags.harq_out && (pack_beats < soft_beats))
  else $error("bxb_ratemat: soft output beat past the buffer");

  a_sym_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && !sym_ready && !job_abort |=> sym_valid || flushing)
  else $error("bxb_ratemat: symbol withdrawn without an abort");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
