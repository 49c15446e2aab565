// ============================================================================
// bxb_enc_pass1.sv : information part of every check and weighted sum
// ============================================================================

module bxb_enc_pass1
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
  import bxb_enc_pkg::*;
#(
    parameter  int unsigned INFO_WORDS  = 27,
    parameter  int unsigned SUM_WORDS   = 35,
    localparam int unsigned INFO_ADDR_W = $clog2(ENC_SETS * INFO_WORDS),
    localparam int unsigned SUM_ADDR_W  = $clog2(ENC_SETS * SUM_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Codeword
    input  logic   start,
    input  set_t   start_set,
    input  logic   start_skip,
    input  field_e start_field,
    input  zsel_e  start_zsel,
    output logic   done,

    // Rows
    input  logic     row_valid,
    output logic     row_ready,
    input  enc_row_t row,

    // Information memory, output stage first
    output logic                     info_rd_req,
    output logic   [INFO_ADDR_W-1:0] info_rd_addr,
    input  logic                     info_rd_grant,
    input  lanes_t                   info_rd_data,

    // Sum memory
    output logic                    sum_wr_en,
    output logic   [SUM_ADDR_W-1:0] sum_wr_addr,
    output lanes_t                  sum_wr_data,

    // Weighted sum, one word read and written back
    output logic   ws_wr_en,
    output set_t   ws_set,
    output grp_t   ws_group,
    input  lanes_t ws_rd_data,
    output lanes_t ws_wr_data
);

  // ==========================================================================
  // Codeword state
  // ==========================================================================
  logic                active;
  logic                issue_done;
  set_t                set_q;
  logic                skip_q;
  field_e              field_q;
  zsel_e               zsel_q;
  logic   [   GRP_W:0] group_count;
  logic   [PORT_W-1:0] block;
  logic   [   GRP_W:0] read_index;

  assign group_count = groups(zsel_q);

  // ==========================================================================
  // Read issue
  // ==========================================================================
  // Only the column, shift and coefficient of a port are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  port_info_t                   cur_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      GRP_W-1:0] shift_hi;
  logic       [     LANE_W-1:0] shift_lo;
  logic                         prime;
  logic       [        GRP_W:0] reads;
  logic                         last_read;
  logic                         last_block;
  logic       [        GRP_W:0] word_raw;
  logic       [      GRP_W-1:0] word;
  logic       [INFO_ADDR_W-1:0] column_base;
  logic                         issue;
  logic                         step;

  assign cur_port = row.port[block];
  assign shift_hi = GRP_W'(cur_port.shift >> LANE_W);
  assign shift_lo = cur_port.shift[LANE_W-1:0];
  // A shift that is not a multiple of 16 needs one word more than it has groups
  assign prime = (shift_lo != '0) && (group_count > 1);
  assign reads = group_count + (GRP_W + 1)'(prime);
  assign last_read = (read_index == reads - 1'b1);
  assign last_block = (block == row.info_last);
  assign word_raw = (GRP_W + 1)'(shift_hi) + read_index;
  assign word = GRP_W'((word_raw >= group_count) ? word_raw - group_count : word_raw);
  assign column_base = INFO_ADDR_W'(set_q) * INFO_ADDR_W'(INFO_WORDS)
                     + INFO_ADDR_W'(cur_port.col) * INFO_ADDR_W'(group_count);

  assign info_rd_req = active && !issue_done && row_valid && !skip_q;
  assign info_rd_addr = column_base + INFO_ADDR_W'(word);
  assign issue = info_rd_req && info_rd_grant;
  // A skipped codeword only drains its rows
  assign step = issue || (active && !issue_done && row_valid && skip_q);
  assign row_ready = step && (skip_q || (last_read && last_block));

  // ==========================================================================
  // Stage D: rotate and multiply
  // ==========================================================================
  logic                    d_valid;
  logic                    d_out;
  logic                    d_prime;
  logic       [LANE_W-1:0] d_shift;
  grp_t                    d_group;
  gf_matrix_t              d_matrix;
  logic                    d_first;
  logic                    d_last;
  logic       [ ROW_W-1:0] d_row;
  sym_t                    d_weight;
  lanes_t                  prev_word;
  lanes_t                  d_beat;
  lanes_t                  d_product;

  assign d_beat    = window(d_prime ? prev_word : info_rd_data, info_rd_data, d_shift);
  assign d_product = apply_lanes(d_matrix, d_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid  <= 1'b0;
      d_out    <= 1'b0;
      d_prime  <= 1'b0;
      d_shift  <= '0;
      d_group  <= '0;
      d_matrix <= '0;
      d_first  <= 1'b0;
      d_last   <= 1'b0;
      d_row    <= '0;
      d_weight <= '0;
    end else begin
      d_valid <= issue;
      if (issue) begin
        d_out    <= !prime || (read_index != '0);
        d_prime  <= prime;
        d_shift  <= shift_lo;
        d_group  <= grp_t'(prime ? read_index - 1'b1 : read_index);
        d_matrix <= gf_columns(cur_port.h, field_q);
        d_first  <= (block == '0);
        d_last   <= last_block;
        d_row    <= row.row;
        d_weight <= row.weight;
      end
    end
  end

  // The first read of a block with a priming word carries no group
  always_ff @(posedge clk) begin
    if (d_valid) begin
      prev_word <= info_rd_data;
    end
  end

  // ==========================================================================
  // Stage A: accumulate over the blocks of a row, write the sum memory
  // ==========================================================================
  logic               a_valid;
  grp_t               a_group;
  lanes_t             a_product;
  logic               a_first;
  logic               a_last;
  logic   [ROW_W-1:0] a_row;
  sym_t               a_weight;
  lanes_t             acc       [GRP_MAX];
  lanes_t             a_sum;

  assign a_sum = a_first ? a_product : (acc[a_group] ^ a_product);
  assign sum_wr_en = a_valid && a_last;
  assign sum_wr_addr = SUM_ADDR_W'(set_q) * SUM_ADDR_W'(SUM_WORDS)
                     + SUM_ADDR_W'(a_row) * SUM_ADDR_W'(group_count) + SUM_ADDR_W'(a_group);
  assign sum_wr_data = a_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid   <= 1'b0;
      a_group   <= '0;
      a_product <= '0;
      a_first   <= 1'b0;
      a_last    <= 1'b0;
      a_row     <= '0;
      a_weight  <= '0;
    end else begin
      a_valid <= d_valid && d_out;
      if (d_valid && d_out) begin
        a_group   <= d_group;
        a_product <= d_product;
        a_first   <= d_first;
        a_last    <= d_last;
        a_row     <= d_row;
        a_weight  <= d_weight;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && !a_last) begin
      acc[a_group] <= a_sum;
    end
  end

  // ==========================================================================
  // Stage S: weighted sum
  // ==========================================================================
  logic       s_valid;
  logic       s_first_row;
  grp_t       s_group;
  lanes_t     s_value;
  gf_matrix_t s_matrix;

  assign ws_wr_en   = s_valid;
  assign ws_set     = set_q;
  assign ws_group   = s_group;
  assign ws_wr_data = (s_first_row ? '0 : ws_rd_data) ^ apply_lanes(s_matrix, s_value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid     <= 1'b0;
      s_first_row <= 1'b0;
      s_group     <= '0;
      s_value     <= '0;
      s_matrix    <= '0;
    end else begin
      s_valid <= a_valid && a_last;
      if (a_valid && a_last) begin
        s_first_row <= (a_row == '0);
        s_group     <= a_group;
        s_value     <= a_sum;
        s_matrix    <= gf_columns(a_weight, field_q);
      end
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  assign done = active && issue_done && !d_valid && !a_valid && !s_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      issue_done <= 1'b0;
      set_q      <= '0;
      skip_q     <= 1'b0;
      field_q    <= GF16;
      zsel_q     <= Z16;
      block      <= '0;
      read_index <= '0;
    end else begin
      if (start) begin
        active     <= 1'b1;
        issue_done <= 1'b0;
        set_q      <= start_set;
        skip_q     <= start_skip;
        field_q    <= start_field;
        zsel_q     <= start_zsel;
        block      <= '0;
        read_index <= '0;
      end else if (done) begin
        active <= 1'b0;
      end else if (step) begin
        if (skip_q || (last_read && last_block)) begin
          block      <= '0;
          read_index <= '0;
          issue_done <= row.last;
        end else if (last_read) begin
          block      <= block + 1'b1;
          read_index <= '0;
        end else begin
          read_index <= read_index + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("bxb_enc_pass1: start while busy");

  a_row_of_set :
  assert property (@(posedge clk) disable iff (!rst_n) (row_valid && row_ready) |-> (row.set == set_q))
  else $error("bxb_enc_pass1: row of another codeword");

  a_word_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> (32'(info_rd_addr) < (32'(set_q) + 1) * INFO_WORDS))
  else $error("bxb_enc_pass1: information read outside its set");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
