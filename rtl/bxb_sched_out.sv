// ============================================================================
// bxb_sched_out.sv : decision write, CRC-32 check and job result
// ============================================================================

module bxb_sched_out
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG          = CFG_DEFAULT,
    parameter  type         result_t     = bxb_pkg::result_t,
    parameter  type         dma_cmd_t    = bxb_pkg::dma_cmd_t,
    parameter  type         dma_wdata_t  = bxb_pkg::dma_wdata_t,
    parameter  type         dma_wrsp_t   = bxb_pkg::dma_wrsp_t,
    parameter  type         sym_rd_req_t = bxb_sched_pkg::sym_rd_req_t,
    localparam int unsigned OUT_SYMS     = BEAT_ENTRIES,
    localparam int unsigned OUT_WORDS    = CFG.n_max / OUT_SYMS,
    localparam int unsigned OUT_WORD_W   = $clog2(OUT_WORDS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Finished frames
    input  logic                         rec_valid,
    output logic                         rec_ready,
    input  frame_rec_t                   rec,
    output logic        [           1:0] half_busy,
    // Decision reads
    output logic                         out_half,
    output logic                         out_rd_valid,
    output logic        [OUT_WORD_W-1:0] out_rd_word,
    input  sym_t                         out_rd_sym         [OUT_SYMS],
    // DMA write client
    output logic                         dma_cmd_valid,
    input  logic                         dma_cmd_ready,
    output dma_cmd_t                     dma_cmd,
    output logic                         dma_wdata_valid,
    input  logic                         dma_wdata_ready,
    output dma_wdata_t                   dma_wdata,
    input  logic                         dma_wrsp_valid,
    output logic                         dma_wrsp_ready,
    input  dma_wrsp_t                    dma_wrsp,
    // Symbol record reads
    output logic                         sym_rd_valid,
    output sym_rd_req_t                  sym_rd_req,
    input  beat_t                        sym_rd_entries,
    input  soft_rec_t                    sym_rd_rec,
    output logic                         sym_active,
    output logic                         sym_half,
    output logic        [    SYMIDX_W:0] sym_pos,
    output logic                         readout_end,
    // Symbol output DMA write client
    output logic                         sym_dma_cmd_valid,
    input  logic                         sym_dma_cmd_ready,
    output dma_cmd_t                     sym_dma_cmd,
    output logic                         sym_dma_wdata_valid,
    input  logic                         sym_dma_wdata_ready,
    output dma_wdata_t                   sym_dma_wdata,
    input  logic                         sym_dma_wrsp_valid,
    output logic                         sym_dma_wrsp_ready,
    input  dma_wrsp_t                    sym_dma_wrsp,
    // Result
    output logic                         result_valid,
    input  logic                         result_ready,
    output result_t                      result
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam int unsigned CRC_WORDS_W = 3;
  localparam int unsigned CRC_WORD_SPAN = 2 ** CRC_WORDS_W;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_CMD,
    OUT_DATA,
    OUT_RESP,
    OUT_RESULT
  } out_state_e;

  // ==========================================================================
  // CRC-32, reflected
  // ==========================================================================
  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] value;
    value = crc ^ data;
    for (int unsigned i = 0; i < 32; i++) begin
      value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  // The hash is linear, so each bit after n words is the parity of a fixed
  // set of input bits. The sets are built here at elaboration and the logic
  // reads them as masks, which synthesis turns into balanced XOR trees where
  // the chained word steps gave chains. The functions only run at
  // elaboration and are kept out of line coverage.
  typedef logic [3:0][31:0][127:0] data_masks_t;
  typedef logic [3:0][31:0][31:0] shift_masks_t;

  /* verilator coverage_off */
  function automatic shift_masks_t crc_shift_masks();
    shift_masks_t masks;
    logic [31:0] value;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      value = 32'(1) << bit_index;
      for (int unsigned words = 0; words < 4; words++) begin
        value = crc_word(value, '0);
        for (int unsigned j = 0; j < 32; j++) begin
          masks[words][j][bit_index] = value[j];
        end
      end
    end
    return masks;
  endfunction

  // A data word enters the hash like the old value, so word w of n words
  // takes the shift of n - w words
  function automatic data_masks_t crc_data_masks(input shift_masks_t shift);
    data_masks_t masks;
    for (int unsigned words = 0; words < 4; words++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        for (int unsigned word = 0; word < 4; word++) begin
          masks[words][j][word*32+:32] = (word <= words) ? shift[(words-word)%4][j] : '0;
        end
      end
    end
    return masks;
  endfunction
  /* verilator coverage_on */

  localparam shift_masks_t CRC_SHIFT_MASKS = crc_shift_masks();
  localparam data_masks_t CRC_DATA_MASKS = crc_data_masks(CRC_SHIFT_MASKS);

  // Information bits of 16 symbols, bit k of symbol i at i*m + k
  function automatic logic [127:0] pack_bits(input sym_t syms[OUT_SYMS], input field_e field);
    logic [127:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < OUT_SYMS; i++) begin
      case (field)
        GF16:    bits[i*4+:4] = syms[i][3:0];
        GF64:    bits[i*6+:6] = syms[i][5:0];
        default: bits[i*8+:8] = syms[i];
      endcase
    end
    return bits;
  endfunction

  // ==========================================================================
  // Frame record
  // ==========================================================================
  out_state_e                   state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Code size fields are used once, when the record is taken
  frame_rec_t                   cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [DMA_BEATS_W-1:0] beats;
  logic       [DMA_BEATS_W-1:0] info_beats;
  logic       [ OUT_WORD_W-1:0] rd_word;
  logic                         rd_done;
  logic       [DMA_BEATS_W-1:0] push_word;
  logic                         rd_pending;
  logic                         write_err;
  logic                         dec_wait;
  logic                         sym_wait;
  logic                         sym_err;
  logic                         sym_start;
  logic                         sym_done;
  logic                         sym_done_err;
  logic       [           31:0] crc;
  logic       [           31:0] crc_rx;
  logic       [            2:0] chunks;
  logic       [DMA_BEATS_W-1:0] blocks16;

  assign rec_ready = (state == OUT_IDLE);
  assign out_half  = cur.half;
  assign blocks16  = DMA_BEATS_W'(int'(rec.zsel) + 1);

  always_comb begin
    case (cur.field)
      GF16:    chunks = 3'd2;
      GF64:    chunks = 3'd3;
      default: chunks = 3'd4;
    endcase
  end

  // ==========================================================================
  // Decision reads into the write FIFO
  // ==========================================================================
  dma_wdata_t                  fifo_in;
  logic                        fifo_push;
  logic                        fifo_in_ready;
  logic       [FIFO_CNT_W-1:0] fifo_count;
  logic       [FIFO_CNT_W-1:0] fifo_used;

  assign fifo_used    = fifo_count + FIFO_CNT_W'(rd_pending);
  assign out_rd_valid = (state == OUT_DATA) && !rd_done && (fifo_used < FIFO_CNT_W'(FIFO_DEPTH));
  assign out_rd_word  = rd_word;
  assign fifo_push    = rd_pending;

  always_comb begin
    fifo_in      = '0;
    fifo_in.last = (push_word == beats - 1'b1);
    for (int unsigned i = 0; i < OUT_SYMS; i++) begin
      fifo_in.data[i*8+:8] = out_rd_sym[i] & field_mask(cur.field);
    end
  end

  bxb_fifo #(
      .T    (dma_wdata_t),
      .DEPTH(FIFO_DEPTH)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(dma_wdata_valid),
      .out_ready(dma_wdata_ready),
      .out_data (dma_wdata),
      .count    (fifo_count)
  );

  // ==========================================================================
  // CRC over the information beats
  // ==========================================================================
  // The decision symbols reach the port late in the cycle, so each
  // information beat is registered before it is hashed. The CRC then lags
  // the write FIFO by one cycle, and the data state waits for it.
  logic [          127:0] info_bits;
  logic                   info_beat;
  logic                   info_last;
  logic                   crc_load;
  logic                   crc_clk;
  logic                   crc_pending;
  logic [CRC_WORDS_W-1:0] crc_words;
  logic [           31:0] crc_after   [          1:4];
  logic [           31:0] data_after  [          1:4];
  logic [           31:0] crc_data    [            4];
  logic [           31:0] crc_shifted [CRC_WORD_SPAN];

  assign info_bits = pack_bits(out_rd_sym, cur.field);
  assign info_beat = (push_word < info_beats);
  assign info_last = (push_word == info_beats - 1'b1);
  assign crc_load  = fifo_push && info_beat;

  bxb_clk_gate u_crc_gate (
      .clk        (clk),
      .enable     (crc_load),
      .test_enable(1'b0),
      .clk_gated  (crc_clk)
  );

  // The hash is linear, so the share of the data is formed ahead of the
  // stage register for every count of words, and the loop through crc only
  // shifts the old value and adds that share. The last four information bytes
  // carry the received CRC and are not hashed.
  always_comb begin
    for (int unsigned words = 0; words < 4; words++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        data_after[words+1][j] = ^(info_bits & CRC_DATA_MASKS[words][j]);
      end
    end
  end

  always_ff @(posedge crc_clk) begin
    for (int unsigned c = 0; c < 4; c++) begin
      crc_data[c] <= data_after[c+1];
    end
    crc_words <= chunks - 3'(info_last);
  end

  always_comb begin
    for (int unsigned words = 0; words < 4; words++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        crc_after[words+1][j] = ^(crc & CRC_SHIFT_MASKS[words][j]);
      end
    end
  end

  // Shift over every value of the word count
  // The count is loaded only with a CRC beat and is left open by reset, so
  // before the first beat it can lie outside 1 to 4. Every value takes the
  // shift of the same words as its crc_data share, which needs only the two
  // low bits of the count.
  for (genvar words = 0; words < CRC_WORD_SPAN; words++) begin : g_crc_shifted
    assign crc_shifted[words] = crc_after[(words+3)%4+1];
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= OUT_IDLE;
      cur         <= '0;
      beats       <= '0;
      info_beats  <= '0;
      rd_word     <= '0;
      rd_done     <= 1'b0;
      push_word   <= '0;
      rd_pending  <= 1'b0;
      crc_pending <= 1'b0;
      write_err   <= 1'b0;
      dec_wait    <= 1'b0;
      sym_wait    <= 1'b0;
      sym_err     <= 1'b0;
      crc         <= '0;
      crc_rx      <= '0;
    end else begin
      rd_pending  <= out_rd_valid;
      crc_pending <= crc_load;
      if (crc_pending) begin
        crc <= crc_shifted[crc_words] ^ crc_data[2'(crc_words-3'd1)];
      end
      if (out_rd_valid) begin
        rd_word <= rd_word + 1'b1;
        if (DMA_BEATS_W'(rd_word) == beats - 1'b1) begin
          rd_done <= 1'b1;
        end
      end
      if (fifo_push) begin
        push_word <= push_word + 1'b1;
        if (info_last) begin
          case (cur.field)
            GF16:    crc_rx <= info_bits[32+:32];
            GF64:    crc_rx <= info_bits[64+:32];
            default: crc_rx <= info_bits[96+:32];
          endcase
        end
      end

      // Both responses are taken whenever they come
      if (dma_cmd_valid && dma_cmd_ready) begin
        dec_wait <= 1'b1;
      end else if (dma_wrsp_valid && dma_wrsp_ready) begin
        dec_wait  <= 1'b0;
        write_err <= dma_wrsp.err;
      end

      if (sym_start) begin
        sym_wait <= 1'b1;
      end else if (sym_done) begin
        sym_wait <= 1'b0;
        sym_err  <= sym_done_err;
      end

      case (state)
        OUT_IDLE: begin
          if (rec_valid) begin
            cur        <= rec;
            beats      <= DMA_BEATS_W'(rec.nb) * blocks16;
            info_beats <= DMA_BEATS_W'(rec.nb - COL_W'(rec.mb)) * blocks16;
            rd_word    <= '0;
            rd_done    <= 1'b0;
            push_word  <= '0;
            write_err  <= 1'b0;
            sym_err    <= 1'b0;
            crc        <= '1;
            crc_rx     <= '0;
            state      <= rec.aborted ? OUT_RESULT : OUT_CMD;
          end
        end
        OUT_CMD: begin
          if (dma_cmd_ready) begin
            state <= OUT_DATA;
          end
        end
        OUT_DATA: begin
          if (rd_done && !rd_pending && fifo_count == '0 && !crc_pending) begin
            state <= OUT_RESP;
          end
        end
        OUT_RESP: begin
          if (!dec_wait && !sym_wait) begin
            state <= OUT_RESULT;
          end
        end
        default: begin
          if (result_ready) begin
            state <= OUT_IDLE;
          end
        end
      endcase
    end
  end

  always_comb begin
    dma_cmd       = '0;
    dma_cmd.addr  = cur.dec_addr;
    dma_cmd.beats = beats;
  end

  assign dma_cmd_valid = (state == OUT_CMD);
  assign dma_wrsp_ready = dec_wait;

  // ==========================================================================
  // Symbol records
  // ==========================================================================
  // The records follow the decision command, and they stream in full even
  // after a write error, so the readout always ends and frees its half.
  assign sym_start = dma_cmd_valid && dma_cmd_ready && cur.sym_out;

  bxb_sched_sym #(
      .CFG         (CFG),
      .dma_cmd_t   (dma_cmd_t),
      .dma_wdata_t (dma_wdata_t),
      .dma_wrsp_t  (dma_wrsp_t),
      .sym_rd_req_t(sym_rd_req_t)
  ) u_sym (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (sym_start),
      .rec            (cur),
      .done           (sym_done),
      .err            (sym_done_err),
      .rd_valid       (sym_rd_valid),
      .rd_req         (sym_rd_req),
      .rd_entries     (sym_rd_entries),
      .rd_rec         (sym_rd_rec),
      .active         (sym_active),
      .active_half    (sym_half),
      .pos            (sym_pos),
      .readout_end    (readout_end),
      .dma_cmd_valid  (sym_dma_cmd_valid),
      .dma_cmd_ready  (sym_dma_cmd_ready),
      .dma_cmd        (sym_dma_cmd),
      .dma_wdata_valid(sym_dma_wdata_valid),
      .dma_wdata_ready(sym_dma_wdata_ready),
      .dma_wdata      (sym_dma_wdata),
      .dma_wrsp_valid (sym_dma_wrsp_valid),
      .dma_wrsp_ready (sym_dma_wrsp_ready),
      .dma_wrsp       (sym_dma_wrsp)
  );

  // ==========================================================================
  // Result
  // ==========================================================================
  logic crc_match;

  assign crc_match    = ((crc ^ 32'hFFFF_FFFF) == crc_rx);
  assign result_valid = (state == OUT_RESULT);

  always_comb begin
    result        = '0;
    result.seq    = cur.seq;
    result.iters  = cur.iters;
    result.crc_ok = cur.crc_check && !cur.aborted && crc_match;
    if (cur.aborted) begin
      result.status = ST_ABORTED;
    end else if (write_err || sym_err) begin
      result.status = ST_BUS_ERR;
    end else if (!cur.success) begin
      result.status = ST_DECODE_FAIL;
    end else if (cur.crc_check && !crc_match) begin
      result.status = ST_CRC_FAIL;
    end else begin
      result.status = ST_OK;
    end
  end

  assign half_busy[0] = (state != OUT_IDLE) && !cur.half;
  assign half_busy[1] = (state != OUT_IDLE) && cur.half;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rec_valid, dma_cmd_ready, dma_wdata_ready, dma_wrsp_valid, result_ready}
  ))
  else $error("bxb_sched_out: unknown handshake");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("bxb_sched_out: decision beat pushed into a full FIFO");

  a_info_covers_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_valid && rec_ready && !rec.aborted) |-> (rec.nb > (COL_W + 1)'(rec.mb)))
  else $error("bxb_sched_out: code without information symbols");

  a_crc_stage_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_valid && rec_ready) || result_valid |-> !crc_pending)
  else $error("bxb_sched_out: CRC stage busy at a record or result");

  a_crc_words :
  assert property (@(posedge clk) disable iff (!rst_n) crc_pending |-> crc_words inside {[1 : 4]})
  else $error("bxb_sched_out: CRC beat with %0d words", crc_words);

  a_no_early_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wrsp_valid |-> (dec_wait && (state == OUT_RESP || state == OUT_DATA)))
  else $error("bxb_sched_out: write response before the data");

  a_symbols_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_wait |-> (cur.sym_out && !cur.aborted && state != OUT_IDLE))
  else $error("bxb_sched_out: symbol output outside a flagged frame");

  a_result_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> (!dec_wait && !sym_wait))
  else $error("bxb_sched_out: result before every write response");

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_valid && !result_ready) |=> (result_valid && $stable(
      result
  )))
  else $error("bxb_sched_out: result changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
