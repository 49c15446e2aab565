// ============================================================================
// bxb_codetab_enc.sv : encodable flag and first-parity solve constants
// ============================================================================

module bxb_codetab_enc
  import bxb_pkg::*;
  import bxb_host_pkg::*;
  import bxb_enc_pkg::*;
#(
    parameter cfg_t CFG     = CFG_DEFAULT,
    parameter type  solve_t = bxb_pkg::enc_solve_t
) (
    input logic clk,
    input logic rst_n,

    // Slot under validation
    input field_e             field,
    input zsel_e              zsel,
    input logic   [ROW_W-1:0] mb,
    input logic   [COL_W-1:0] nb,
    input logic               clear,

    // Block pass, one checked block per cycle
    input logic            block_valid,
    input ct_block_t       block,
    input logic      [1:0] block_dv,

    // Solve after the block pass
    input  logic   start,
    output logic   done,
    output logic   encodable,
    output solve_t result
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam int unsigned ROWS = CFG.mb_max;
  localparam int unsigned FIRST_MAX = 3;
  localparam int unsigned FIRST_W = $clog2(FIRST_MAX + 1);
  localparam int unsigned STATE_W = 4;
  localparam int unsigned ROW_SPAN = 2 ** ROW_W;

  typedef logic [7:0] log_t;

  typedef struct packed {
    sym_t               value;
    logic [SHIFT_W-1:0] shift;
  } term_t;

  typedef enum logic [STATE_W-1:0] {
    ENC_IDLE,
    ENC_WEIGHTS,
    ENC_PRODUCTS,
    ENC_MERGE,
    ENC_LOG,
    ENC_SETUP,
    ENC_WALK,
    ENC_INVERT,
    ENC_KAPPA
  } enc_state_e;

  function automatic log_t log_sub(input field_e code_field, input log_t a, input log_t b);
    return (a >= b) ? (a - b) : (a + field_order(code_field) - b);
  endfunction

  // ==========================================================================
  // Block pass records
  // ==========================================================================
  logic [  COL_W-1:0] kb;
  logic [  COL_W-1:0] diag_t;
  logic               structure_ok;
  logic [FIRST_W-1:0] first_count;
  logic [  ROW_W-1:0] first_row    [FIRST_MAX];
  logic [SHIFT_W-1:0] first_shift  [FIRST_MAX];
  log_t               first_log    [FIRST_MAX];
  log_t               upper_log    [     ROWS];
  log_t               lower_log    [     ROWS];
  log_t               block_log;

  // Read views over every index value
  // An index past the end reads the last entry. The views widen the read
  // muxes instead of clamping their indexes, which would lengthen the
  // weights and products steps.
  log_t               upper_read   [ ROW_SPAN];
  log_t               lower_read   [ ROW_SPAN];

  for (genvar index = 0; index < ROW_SPAN; index++) begin : g_row_read
    localparam int unsigned KEPT = (index < ROWS) ? index : ROWS - 1;
    assign upper_read[index] = upper_log[KEPT];
    assign lower_read[index] = lower_log[KEPT];
  end

  assign kb        = nb - COL_W'(mb);
  assign diag_t    = block.col - kb;
  assign block_log = gf_log(field, block.h);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      structure_ok <= 1'b0;
      first_count  <= '0;
      for (int entry = 0; entry < FIRST_MAX; entry++) begin
        first_row[entry]   <= '0;
        first_shift[entry] <= '0;
        first_log[entry]   <= '0;
      end
      for (int row = 0; row < ROWS; row++) begin
        upper_log[row] <= '0;
        lower_log[row] <= '0;
      end
    end else if (clear) begin
      structure_ok <= 1'b1;
      first_count  <= '0;
    end else if (block_valid && (block.col >= kb)) begin
      if (block.col == kb) begin
        // A valid column holds at most three blocks
        if (32'(first_count) < FIRST_MAX) begin
          first_row[first_count[1:0]]   <= block.row;
          first_shift[first_count[1:0]] <= block.shift;
          first_log[first_count[1:0]]   <= block_log;
          first_count                   <= first_count + 1'b1;
        end
      end else if ((block.shift != '0) || (block_dv != 2'd2)) begin
        structure_ok <= 1'b0;
      end else if (COL_W'(block.row) + 1'b1 == diag_t) begin
        upper_log[diag_t[ROW_W-1:0]] <= block_log;
      end else if (COL_W'(block.row) == diag_t) begin
        lower_log[diag_t[ROW_W-1:0]] <= block_log;
      end else begin
        structure_ok <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Row weights, products, merge and walk
  // ==========================================================================
  enc_state_e                 state;
  logic       [    ROW_W-1:0] weight_index;
  log_t                       weight_log     [     ROWS];
  log_t                       weight_read    [ ROW_SPAN];
  logic       [  FIRST_W-1:0] product_index;
  logic       [FIRST_MAX-1:0] product_select;
  logic       [          8:0] product_sum    [FIRST_MAX];
  logic       [          8:0] selected_sum;
  sym_t                       product        [FIRST_MAX];

  // Merge of equal shifts, entry e owns its shift when no earlier entry has it
  logic       [FIRST_MAX-1:0] owner;
  sym_t                       merged         [FIRST_MAX];
  logic       [FIRST_MAX-1:0] term;
  logic       [          1:0] term_count;
  sym_t                       low_value;
  logic       [  SHIFT_W-1:0] low_shift;
  sym_t                       high_value;
  logic       [  SHIFT_W-1:0] high_shift;

  always_comb begin
    for (int entry = 0; entry < FIRST_MAX; entry++) begin
      owner[entry]  = (32'(first_count) > entry);
      merged[entry] = product[entry];
      for (int other = 0; other < entry; other++) begin
        if (first_shift[other] == first_shift[entry]) begin
          owner[entry] = 1'b0;
        end
      end
      for (int other = entry + 1; other < FIRST_MAX; other++) begin
        if ((32'(first_count) > other) && (first_shift[other] == first_shift[entry])) begin
          merged[entry] = merged[entry] ^ product[other];
        end
      end
      term[entry] = owner[entry] && (merged[entry] != '0);
    end
  end

  // Ascending order of the two terms when there are two
  always_comb begin
    term_count = '0;
    low_value  = '0;
    low_shift  = '0;
    high_value = '0;
    high_shift = '0;
    for (int entry = FIRST_MAX - 1; entry >= 0; entry--) begin
      if (term[entry]) begin
        term_count = term_count + 1'b1;
        high_value = low_value;
        high_shift = low_shift;
        low_value  = merged[entry];
        low_shift  = first_shift[entry];
      end
    end
    if ((term_count == 2'd2) && (low_shift > high_shift)) begin
      {low_value, high_value} = {high_value, low_value};
      {low_shift, high_shift} = {high_shift, low_shift};
    end
  end

  // Terms after the merge, registered ahead of their logs
  logic  [          1:0] kept_count;
  term_t                 kept_low;
  term_t                 kept_high;

  log_t                  log_a;
  log_t                  log_b;
  logic                  two_terms;
  log_t                  log_c;
  logic  [  SHIFT_W-1:0] walk_delta;
  logic  [   ZIDX_W-1:0] walk_pos;
  logic  [     ZIDX_W:0] walk_next;
  logic  [   ZIDX_W-1:0] walk_wrap;
  log_t                  walk_log;
  logic  [ENC_LEN_W-1:0] walk_len;
  sym_t                  one_plus;

  for (genvar index = 0; index < ROW_SPAN; index++) begin : g_weight_read
    localparam int unsigned KEPT = (index < ROWS) ? index : ROWS - 1;
    assign weight_read[index] = weight_log[KEPT];
  end

  // Log sums of the first-column entries
  // Every entry forms its sum, and a one-hot select beside product_index
  // picks the one in turn, so that the index stays off the path into the
  // antilog table.
  always_comb begin
    selected_sum = '0;
    for (int entry = 0; entry < FIRST_MAX; entry++) begin
      product_sum[entry] = 9'(weight_read[first_row[entry]]) + 9'(first_log[entry]);
      if (product_select[entry]) begin
        selected_sum = selected_sum | product_sum[entry];
      end
    end
  end

  assign walk_next = (ZIDX_W + 1)'(walk_pos) + (ZIDX_W + 1)'(walk_delta);
  assign walk_wrap = (walk_next >= z_size(
      zsel
  )) ? ZIDX_W'(walk_next - z_size(
      zsel
  )) : ZIDX_W'(walk_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ENC_IDLE;
      done           <= 1'b0;
      encodable      <= 1'b0;
      result         <= '0;
      weight_index   <= '0;
      product_index  <= '0;
      product_select <= '0;
      kept_count     <= '0;
      kept_low       <= '0;
      kept_high      <= '0;
      log_a          <= '0;
      log_b          <= '0;
      two_terms      <= 1'b0;
      log_c          <= '0;
      walk_delta     <= '0;
      walk_pos       <= '0;
      walk_log       <= '0;
      walk_len       <= '0;
      one_plus       <= '0;
      for (int row = 0; row < ROWS; row++) begin
        weight_log[row] <= '0;
      end
      for (int entry = 0; entry < FIRST_MAX; entry++) begin
        product[entry] <= '0;
      end
    end else begin
      done <= 1'b0;
      case (state)
        ENC_IDLE: begin
          if (start) begin
            encodable      <= structure_ok;
            result         <= '0;
            weight_log[0]  <= '0;
            weight_index   <= ROW_W'(1);
            product_index  <= '0;
            product_select <= FIRST_MAX'(1);
            state          <= (mb > ROW_W'(1)) ? ENC_WEIGHTS : ENC_PRODUCTS;
          end
        end

        // log w_t = log w_(t-1) + log u_t - log l_t
        ENC_WEIGHTS: begin
          weight_log[weight_index] <= log_add(
              field,
              weight_read[weight_index-1'b1],
              log_sub(
                  field, upper_read[weight_index], lower_read[weight_index])
          );
          weight_index <= weight_index + 1'b1;
          if (5'(weight_index) + 5'd1 >= 5'(mb)) begin
            state <= ENC_PRODUCTS;
          end
        end

        // w_r h of each first-column block
        ENC_PRODUCTS: begin
          for (int entry = 0; entry < FIRST_MAX; entry++) begin
            if (product_select[entry] && (product_index < first_count)) begin
              product[entry] <= gf_alog(field, selected_sum);
            end
          end
          product_index  <= product_index + 1'b1;
          product_select <= product_select << 1;
          if (product_index + 1'b1 >= first_count) begin
            state <= ENC_MERGE;
          end
        end

        ENC_MERGE: begin
          kept_count <= term_count;
          kept_low   <= '{value: low_value, shift: low_shift};
          kept_high  <= '{value: high_value, shift: high_shift};
          state      <= ENC_LOG;
        end

        ENC_LOG: begin
          log_a      <= gf_log(field, (kept_count == 2'd1) ? kept_low.value : kept_high.value);
          log_b      <= gf_log(field, kept_low.value);
          two_terms  <= (kept_count == 2'd2);
          result.tau <= kept_low.shift;
          if ((kept_count == 2'd0) || (kept_count == 2'd3)) begin
            encodable <= 1'b0;
          end
          state <= ENC_SETUP;
        end

        ENC_SETUP: begin
          if (!two_terms) begin
            result.c     <= '0;
            result.beta  <= gf_alog(field, 9'(log_neg(field, log_a)));
            result.delta <= '0;
            result.len   <= ENC_LEN_W'(1);
            result.kappa <= sym_t'(1);
            done         <= 1'b1;
            state        <= ENC_IDLE;
          end else begin
            log_c        <= log_sub(field, log_a, log_b);
            result.c     <= gf_ratio(field, log_a, log_b);
            result.beta  <= gf_alog(field, 9'(log_neg(field, log_b)));
            result.delta <= kept_high.shift - result.tau;
            walk_delta   <= kept_high.shift - result.tau;
            walk_pos     <= ZIDX_W'(kept_high.shift - result.tau);
            walk_log     <= log_sub(field, log_a, log_b);
            walk_len     <= ENC_LEN_W'(1);
            state        <= ENC_WALK;
          end
        end

        // Step around the coset of index 0 until it closes
        ENC_WALK: begin
          walk_pos <= walk_wrap;
          walk_len <= walk_len + 1'b1;
          walk_log <= log_add(field, walk_log, log_c);
          if (walk_wrap == '0) begin
            result.len <= walk_len + 1'b1;
            state      <= ENC_INVERT;
          end
        end

        // c^L = 1 leaves C singular
        ENC_INVERT: begin
          if (walk_log == '0) begin
            encodable <= 1'b0;
          end
          one_plus <= gf_alog(field, 9'(walk_log)) ^ sym_t'(1);
          state    <= ENC_KAPPA;
        end

        ENC_KAPPA: begin
          result.kappa <= gf_alog(field, 9'(log_neg(field, gf_log(field, one_plus))));
          done         <= 1'b1;
          state        <= ENC_IDLE;
        end

        default: begin
          state <= ENC_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================
  // These stand outside the simulation-only section so that synthesis and
  // the elaboration check refuse a configuration that the widths cannot hold.
  if (CFG.mb_max >= 2 ** ROW_W) begin : g_rows_too_many
    $error("bxb_codetab_enc: %0d block rows do not fit the %0d-bit row index", CFG.mb_max, ROW_W);
  end

  if (CFG.nb_max >= 2 ** COL_W) begin : g_columns_too_many
    $error(
        "bxb_codetab_enc: %0d block columns do not fit the %0d-bit column index", CFG.nb_max, COL_W
    );
  end

  if (Z_MAX >= 2 ** ENC_LEN_W) begin : g_length_too_narrow
    $error("bxb_codetab_enc: a coset of %0d does not fit the %0d-bit length", Z_MAX, ENC_LEN_W);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state == ENC_IDLE))
  else $error("bxb_codetab_enc: start while solving");

  a_first_column_weight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(first_count) <= FIRST_MAX)
  else $error("bxb_codetab_enc: first parity column past three blocks");

  // The solve reads the records of the block pass over many cycles, so no
  // block pass may run beside it
  a_records_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state != ENC_IDLE) |-> !clear && !block_valid)
  else $error("bxb_codetab_enc: first-column records changed while solving");

  a_product_select :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == ENC_PRODUCTS) |-> (product_select == (FIRST_MAX'(1) << product_index)))
  else $error("bxb_codetab_enc: product select out of step with its index");

  a_log_after_merge :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ENC_MERGE) |=> (state == ENC_LOG))
  else $error("bxb_codetab_enc: merge not followed by the log state");

  a_kept_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == ENC_LOG) |-> (kept_count == term_count)
                   && (kept_low.value == low_value) && (kept_low.shift == low_shift)
                   && (kept_high.value == high_value) && (kept_high.shift == high_shift))
  else $error("bxb_codetab_enc: registered terms differ from the merge");

  a_terms_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == ENC_LOG) && (kept_count == 2'd2) |-> (kept_low.shift < kept_high.shift))
  else $error("bxb_codetab_enc: two terms out of shift order");

  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == ENC_WALK) |-> (32'(walk_len) <= Z_MAX))
  else $error("bxb_codetab_enc: coset walk past Z");

  a_kappa_defined :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == ENC_KAPPA) && encodable |-> (one_plus != '0))
  else $error("bxb_codetab_enc: kappa of a singular circulant");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
