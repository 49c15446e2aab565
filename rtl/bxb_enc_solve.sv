// ============================================================================
// bxb_enc_solve.sv : first parity block, seed and walk stages
// ============================================================================

module bxb_enc_solve
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
  import bxb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Seed stage
    input  logic       seed_start,
    input  set_t       seed_set,
    input  logic       seed_skip,
    input  field_e     seed_field,
    input  zsel_e      seed_zsel,
    input  enc_solve_t seed_parity,
    output logic       seed_done,
    output set_t       seed_rd_set,
    output zidx_t      seed_rd_index,
    input  sym_t       seed_rd_data,

    // Walk stage
    input  logic       walk_start,
    input  set_t       walk_set,
    input  logic       walk_skip,
    input  field_e     walk_field,
    input  zsel_e      walk_zsel,
    input  enc_solve_t walk_parity,
    output logic       walk_done,
    output set_t       walk_rd_set,
    output zidx_t      walk_rd_index,
    input  sym_t       walk_rd_data,

    // First parity block writes
    output logic  p0_wr_en,
    output set_t  p0_wr_set,
    output zidx_t p0_wr_index,
    output sym_t  p0_wr_data
);

  localparam int unsigned SEEDS = 4;
  localparam int unsigned SEEDS_W = $clog2(SEEDS + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DRAIN
  } stage_e;

  // ==========================================================================
  // Seed FIFO
  // ==========================================================================
  logic               seed_push;
  logic               seed_push_ready;
  sym_t               seed_push_data;
  logic               seed_avail;
  logic               seed_pop;
  sym_t               seed_head;
  logic [SEEDS_W-1:0] seed_count;

  bxb_fifo #(
      .T    (sym_t),
      .DEPTH(SEEDS)
  ) u_seeds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seed_push),
      .in_ready (seed_push_ready),
      .in_data  (seed_push_data),
      .out_valid(seed_avail),
      .out_ready(seed_pop),
      .out_data (seed_head),
      .count    (seed_count)
  );

  // ==========================================================================
  // Seed stage: Horner sum of every coset
  // ==========================================================================
  stage_e                     s_state;
  set_t                       s_set;
  field_e                     s_field;
  zsel_e                      s_zsel;
  // The seed stage has no use for kappa
  /* verilator lint_off UNUSEDSIGNAL */
  enc_solve_t                 s_par;
  /* verilator lint_on UNUSEDSIGNAL */
  gf_matrix_t                 s_c_matrix;
  gf_matrix_t                 s_beta_matrix;
  zidx_t                      s_index;
  logic       [ENC_LEN_W-1:0] s_step;
  logic       [     ZIDX_W:0] s_count;
  logic                       s_issue;
  logic                       s_end_coset;
  logic                       s_room;
  logic                       s1_valid;
  logic                       s1_first;
  logic                       s1_last;
  sym_t                       s1_value;
  sym_t                       s_horner;
  sym_t                       s_horner_next;

  assign s_end_coset = (s_step == s_par.len);
  assign s_room = (32'(seed_count) + 32'(s1_valid && s1_last)) < SEEDS;
  assign s_issue = (s_state == ST_RUN) && (!s_end_coset || s_room);
  assign seed_rd_set = s_set;
  assign seed_rd_index = sub_mod(s_index, zidx_t'(s_par.tau), s_zsel);

  assign s_horner_next = (s1_first ? '0 : gf_apply(
      s_c_matrix, s_horner
  )) ^ gf_apply(
      s_beta_matrix, s1_value
  );
  assign seed_push = s1_valid && s1_last;
  assign seed_push_data = s_horner_next;
  assign seed_done = (s_state == ST_DRAIN) && !s1_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_state       <= ST_IDLE;
      s_set         <= '0;
      s_field       <= GF16;
      s_zsel        <= Z16;
      s_par         <= '0;
      s_c_matrix    <= '0;
      s_beta_matrix <= '0;
      s_index       <= '0;
      s_step        <= '0;
      s_count       <= '0;
      s1_valid      <= 1'b0;
      s1_first      <= 1'b0;
      s1_last       <= 1'b0;
      s1_value      <= '0;
      s_horner      <= '0;
    end else begin
      s1_valid <= s_issue;
      if (s_issue) begin
        s1_first <= (s_step == ENC_LEN_W'(1));
        s1_last  <= s_end_coset;
        s1_value <= seed_rd_data;
      end
      if (s1_valid) begin
        s_horner <= s_horner_next;
      end

      case (s_state)
        ST_IDLE: begin
          if (seed_start) begin
            s_set   <= seed_set;
            s_field <= seed_field;
            s_zsel  <= seed_zsel;
            s_par   <= seed_parity;
            s_state <= seed_skip ? ST_DRAIN : ST_SETUP;
          end
        end
        ST_SETUP: begin
          s_c_matrix    <= gf_columns(s_par.c, s_field);
          s_beta_matrix <= gf_columns(s_par.beta, s_field);
          s_index       <= sub_mod('0, zidx_t'(s_par.delta), s_zsel);
          s_step        <= ENC_LEN_W'(1);
          s_count       <= '0;
          s_state       <= ST_RUN;
        end
        ST_RUN: begin
          if (s_issue) begin
            s_count <= s_count + 1'b1;
            if (s_end_coset) begin
              // j_L is the coset start k, so the next coset starts at k + 1
              s_step  <= ENC_LEN_W'(1);
              s_index <= sub_mod(s_index + 1'b1, zidx_t'(s_par.delta), s_zsel);
            end else begin
              s_step  <= s_step + 1'b1;
              s_index <= sub_mod(s_index, zidx_t'(s_par.delta), s_zsel);
            end
            if (s_count == z_size(s_zsel) - 1'b1) begin
              s_state <= ST_DRAIN;
            end
          end
        end
        default: begin
          if (!s1_valid) begin
            s_state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Walk stage: p0 around every coset from its seed
  // ==========================================================================
  stage_e                     w_state;
  set_t                       w_set;
  field_e                     w_field;
  zsel_e                      w_zsel;
  enc_solve_t                 w_par;
  gf_matrix_t                 w_c_matrix;
  gf_matrix_t                 w_beta_matrix;
  gf_matrix_t                 w_kappa_matrix;
  zidx_t                      w_coset;
  zidx_t                      w_index;
  logic       [ENC_LEN_W-1:0] w_step;
  logic       [     ZIDX_W:0] w_count;
  logic                       w_at_seed;
  logic                       w_issue;
  logic                       w1_valid;
  logic                       w1_seed;
  sym_t                       w1_value;
  zidx_t                      w1_index;
  sym_t                       w_x;
  sym_t                       w_x_next;

  assign w_at_seed = (w_step == '0);
  assign w_issue = (w_state == ST_RUN) && (!w_at_seed || seed_avail);
  assign seed_pop = w_issue && w_at_seed;
  assign walk_rd_set = w_set;
  assign walk_rd_index = sub_mod(w_index, zidx_t'(w_par.tau), w_zsel);

  assign w_x_next = w1_seed ? gf_apply(
      w_kappa_matrix, w1_value
  ) : (gf_apply(
      w_c_matrix, w_x
  ) ^ gf_apply(
      w_beta_matrix, w1_value
  ));
  assign p0_wr_en = w1_valid;
  assign p0_wr_set = w_set;
  assign p0_wr_index = w1_index;
  assign p0_wr_data = w_x_next;
  assign walk_done = (w_state == ST_DRAIN) && !w1_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_state        <= ST_IDLE;
      w_set          <= '0;
      w_field        <= GF16;
      w_zsel         <= Z16;
      w_par          <= '0;
      w_c_matrix     <= '0;
      w_beta_matrix  <= '0;
      w_kappa_matrix <= '0;
      w_coset        <= '0;
      w_index        <= '0;
      w_step         <= '0;
      w_count        <= '0;
      w1_valid       <= 1'b0;
      w1_seed        <= 1'b0;
      w1_value       <= '0;
      w1_index       <= '0;
      w_x            <= '0;
    end else begin
      w1_valid <= w_issue;
      if (w_issue) begin
        w1_seed  <= w_at_seed;
        w1_value <= w_at_seed ? seed_head : walk_rd_data;
        w1_index <= w_index;
      end
      if (w1_valid) begin
        w_x <= w_x_next;
      end

      case (w_state)
        ST_IDLE: begin
          if (walk_start) begin
            w_set   <= walk_set;
            w_field <= walk_field;
            w_zsel  <= walk_zsel;
            w_par   <= walk_parity;
            w_state <= walk_skip ? ST_DRAIN : ST_SETUP;
          end
        end
        ST_SETUP: begin
          w_c_matrix     <= gf_columns(w_par.c, w_field);
          w_beta_matrix  <= gf_columns(w_par.beta, w_field);
          w_kappa_matrix <= gf_columns(w_par.kappa, w_field);
          w_coset        <= '0;
          w_index        <= '0;
          w_step         <= '0;
          w_count        <= '0;
          w_state        <= ST_RUN;
        end
        ST_RUN: begin
          if (w_issue) begin
            w_count <= w_count + 1'b1;
            if (w_step == w_par.len - 1'b1) begin
              w_step  <= '0;
              w_coset <= w_coset + 1'b1;
              w_index <= w_coset + 1'b1;
            end else begin
              w_step  <= w_step + 1'b1;
              w_index <= sub_mod(w_index, zidx_t'(w_par.delta), w_zsel);
            end
            if (w_count == z_size(w_zsel) - 1'b1) begin
              w_state <= ST_DRAIN;
            end
          end
        end
        default: begin
          if (!w1_valid) begin
            w_state <= ST_IDLE;
          end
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
  a_seed_room :
  assert property (@(posedge clk) disable iff (!rst_n) seed_push |-> seed_push_ready)
  else $error("bxb_enc_solve: seed FIFO overflow");

  a_seed_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seed_start |-> (s_state == ST_IDLE))
  else $error("bxb_enc_solve: seed start while busy");

  a_walk_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> (w_state == ST_IDLE))
  else $error("bxb_enc_solve: walk start while busy");

  a_coset_length :
  assert property (@(posedge clk) disable iff (!rst_n) (s_state == ST_SETUP) |-> (s_par.len != '0))
  else $error("bxb_enc_solve: coset length 0");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
