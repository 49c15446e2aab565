// ============================================================================
// bxb_enc_emit.sv : pass 2 down the dual diagonal and codeword write
// ============================================================================

module bxb_enc_emit
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
  import bxb_enc_pkg::*;
#(
    parameter  int unsigned INFO_WORDS  = 27,
    parameter  int unsigned SUM_WORDS   = 35,
    parameter  type         dma_cmd_t   = bxb_pkg::dma_cmd_t,
    parameter  type         dma_wdata_t = bxb_pkg::dma_wdata_t,
    localparam int unsigned INFO_ADDR_W = $clog2(ENC_SETS * INFO_WORDS),
    localparam int unsigned SUM_ADDR_W  = $clog2(ENC_SETS * SUM_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Codeword
    input  logic                     start,
    input  set_t                     start_set,
    input  logic                     start_skip,
    input  field_e                   start_field,
    input  zsel_e                    start_zsel,
    input  logic   [        ROW_W:0] start_mb,
    input  logic   [DMA_BEATS_W-1:0] start_info_beats,
    input  logic   [DMA_BEATS_W-1:0] start_beats,
    input  logic   [ AXI_ADDR_W-1:0] start_addr,
    output logic                     done,

    // Memories
    output logic                     info_rd_en,
    output logic   [INFO_ADDR_W-1:0] info_rd_addr,
    input  lanes_t                   info_rd_data,
    output logic                     sum_rd_en,
    output logic   [ SUM_ADDR_W-1:0] sum_rd_addr,
    input  lanes_t                   sum_rd_data,
    output set_t                     p0_set,
    output grp_t                     p0_lo_word,
    output grp_t                     p0_hi_word,
    input  lanes_t                   p0_lo,
    input  lanes_t                   p0_hi,
    output set_t                     coef_set,
    output logic   [      ROW_W-1:0] coef_row,
    input  coef_t                    coef,

    // DMA write client
    output logic       wr_cmd_valid,
    input  logic       wr_cmd_ready,
    output dma_cmd_t   wr_cmd,
    output logic       wr_data_valid,
    input  logic       wr_data_ready,
    output dma_wdata_t wr_data
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    EM_IDLE,
    EM_RUN,
    EM_FINISH
  } emit_state_e;

  typedef enum logic [1:0] {
    PH_INFO,
    PH_P0,
    PH_PARITY
  } phase_e;

  // ==========================================================================
  // Codeword state
  // ==========================================================================
  emit_state_e                   state;
  set_t                          set_q;
  field_e                        field_q;
  zsel_e                         zsel_q;
  logic        [      ROW_W-1:0] last_row;
  logic        [DMA_BEATS_W-1:0] info_beats;
  logic        [DMA_BEATS_W-1:0] beats;
  logic        [ AXI_ADDR_W-1:0] addr_q;
  logic                          cmd_pending;
  logic                          issued_all;
  phase_e                        phase;
  logic        [DMA_BEATS_W-1:0] beat;
  logic        [DMA_BEATS_W-1:0] word;
  logic        [      ROW_W-1:0] row;
  grp_t                          group;
  logic        [        GRP_W:0] group_count;

  assign group_count = groups(zsel_q);

  // ==========================================================================
  // Stage A: reads
  // ==========================================================================
  logic                  b_valid;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic                  issue;
  logic                  last_group;
  logic [       GRP_W:0] window_raw;
  grp_t                  window_lo;
  grp_t                  window_hi;
  logic [     GRP_W-1:0] shift_hi;

  assign issue      = (state == EM_RUN) && !issued_all
                   && ((32'(fifo_count) + 32'(b_valid)) < FIFO_DEPTH);
  assign last_group = (GRP_W + 1)'(group) == group_count - 1'b1;

  assign shift_hi = GRP_W'(coef.shift_f >> LANE_W);
  assign window_raw = (GRP_W + 1)'(group) + (GRP_W + 1)'(shift_hi);
  assign window_lo = grp_t'((window_raw >= group_count) ? window_raw - group_count : window_raw);
  assign window_hi = ((GRP_W + 1)'(window_lo) + 1'b1 == group_count) ? '0 : window_lo + 1'b1;

  assign info_rd_en = issue && (phase == PH_INFO);
  assign info_rd_addr = INFO_ADDR_W'(set_q) * INFO_ADDR_W'(INFO_WORDS) + INFO_ADDR_W'(word);
  assign sum_rd_en = issue && (phase == PH_PARITY);
  assign sum_rd_addr  = SUM_ADDR_W'(set_q) * SUM_ADDR_W'(SUM_WORDS)
                      + SUM_ADDR_W'(row) * SUM_ADDR_W'(group_count) + SUM_ADDR_W'(group);
  assign p0_set = set_q;
  assign p0_lo_word = (phase == PH_PARITY) ? window_lo : group;
  assign p0_hi_word = (phase == PH_PARITY) ? window_hi : group;
  assign coef_set = set_q;
  assign coef_row = row;

  // ==========================================================================
  // Stage B: beat
  // ==========================================================================
  phase_e                  b_phase;
  grp_t                    b_group;
  logic                    b_last;
  logic                    b_first_row;
  lanes_t                  b_p0_lo;
  lanes_t                  b_p0_hi;
  logic       [LANE_W-1:0] b_shift;
  gf_matrix_t              b_mu;
  gf_matrix_t              b_phi;
  gf_matrix_t              b_lambda;
  lanes_t                  history       [GRP_MAX];
  lanes_t                  b_previous;
  lanes_t                  b_parity;
  dma_wdata_t              fifo_in;
  logic                    fifo_in_ready;

  assign b_previous = b_first_row ? '0 : history[b_group];
  assign b_parity = apply_lanes(
      b_mu, sum_rd_data
  ) ^ apply_lanes(
      b_phi, window(b_p0_lo, b_p0_hi, b_shift)
  ) ^ apply_lanes(
      b_lambda, b_previous
  );

  always_comb begin
    fifo_in      = '0;
    fifo_in.last = b_last;
    case (b_phase)
      PH_INFO: fifo_in.data = info_rd_data;
      PH_P0:   fifo_in.data = b_p0_lo;
      default: fifo_in.data = b_parity;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid     <= 1'b0;
      b_phase     <= PH_INFO;
      b_group     <= '0;
      b_last      <= 1'b0;
      b_first_row <= 1'b0;
      b_p0_lo     <= '0;
      b_p0_hi     <= '0;
      b_shift     <= '0;
      b_mu        <= '0;
      b_phi       <= '0;
      b_lambda    <= '0;
    end else begin
      b_valid <= issue;
      if (issue) begin
        b_phase     <= phase;
        b_group     <= group;
        b_last      <= (beat == beats - 1'b1);
        b_first_row <= (row == '0);
        b_p0_lo     <= p0_lo;
        b_p0_hi     <= p0_hi;
        b_shift     <= coef.shift_f[LANE_W-1:0];
        b_mu        <= gf_columns(coef.mu, field_q);
        b_phi       <= gf_columns(coef.phi, field_q);
        b_lambda    <= gf_columns(coef.lambda, field_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid && (b_phase == PH_PARITY)) begin
      history[b_group] <= b_parity;
    end
  end

  bxb_fifo #(
      .T    (dma_wdata_t),
      .DEPTH(FIFO_DEPTH)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(wr_data_valid),
      .out_ready(wr_data_ready),
      .out_data (wr_data),
      .count    (fifo_count)
  );

  always_comb begin
    wr_cmd       = '0;
    wr_cmd.addr  = addr_q;
    wr_cmd.beats = beats;
  end

  assign wr_cmd_valid = cmd_pending;

  // ==========================================================================
  // Control
  // ==========================================================================
  assign done = (state == EM_FINISH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= EM_IDLE;
      set_q       <= '0;
      field_q     <= GF16;
      zsel_q      <= Z16;
      last_row    <= '0;
      info_beats  <= '0;
      beats       <= '0;
      addr_q      <= '0;
      cmd_pending <= 1'b0;
      issued_all  <= 1'b0;
      phase       <= PH_INFO;
      beat        <= '0;
      word        <= '0;
      row         <= '0;
      group       <= '0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        cmd_pending <= 1'b0;
      end

      case (state)
        EM_IDLE: begin
          if (start) begin
            set_q       <= start_set;
            field_q     <= start_field;
            zsel_q      <= start_zsel;
            last_row    <= ROW_W'(start_mb - 2'd2);
            info_beats  <= start_info_beats;
            beats       <= start_beats;
            addr_q      <= start_addr;
            cmd_pending <= !start_skip;
            issued_all  <= 1'b0;
            phase       <= PH_INFO;
            beat        <= '0;
            word        <= '0;
            row         <= '0;
            group       <= '0;
            state       <= start_skip ? EM_FINISH : EM_RUN;
          end
        end

        EM_RUN: begin
          if (issue) begin
            beat <= beat + 1'b1;
            case (phase)
              PH_INFO: begin
                word <= word + 1'b1;
                if (word == info_beats - 1'b1) begin
                  phase <= PH_P0;
                end
              end
              PH_P0: begin
                group <= group + 1'b1;
                if (last_group) begin
                  group <= '0;
                  phase <= PH_PARITY;
                end
              end
              default: begin
                group <= group + 1'b1;
                if (last_group) begin
                  group <= '0;
                  row   <= row + 1'b1;
                  if (row == last_row) begin
                    issued_all <= 1'b1;
                  end
                end
              end
            endcase
          end
          if (issued_all && !b_valid && !cmd_pending) begin
            state <= EM_FINISH;
          end
        end

        default: begin
          state <= EM_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> fifo_in_ready)
  else $error("bxb_enc_emit: beat pushed into a full FIFO");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state == EM_IDLE))
  else $error("bxb_enc_emit: start while busy");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (wr_cmd_valid && !wr_cmd_ready) |=> (wr_cmd_valid && $stable(
      wr_cmd
  )))
  else $error("bxb_enc_emit: write command withdrawn");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) (b_valid && b_last) |-> issued_all)
  else $error("bxb_enc_emit: last beat before the last parity word");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, wr_cmd_ready, wr_data_ready}
  ))
  else $error("bxb_enc_emit: unknown control input");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
