// ============================================================================
// bxb_enc_rows.sv : encoder code-table reads and row preparation
// ============================================================================

module bxb_enc_rows
  import bxb_pkg::*;
  import bxb_enc_pkg::*;
#(
    parameter cfg_t CFG      = CFG_DEFAULT,
    parameter type  ct_req_t = bxb_pkg::enc_ct_req_t,
    parameter type  ct_rsp_t = bxb_pkg::enc_ct_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Codeword whose rows are fetched
    input  logic              start_valid,
    output logic              start_ready,
    input  set_t              start_set,
    input  logic [CODE_W-1:0] start_code,
    input  logic              start_slot,
    input  logic [   ROW_W:0] start_mb,
    input  logic [   COL_W:0] start_nb,

    // Code table
    output logic    ct_req_valid,
    input  logic    ct_req_ready,
    output ct_req_t ct_req,
    input  logic    ct_rsp_valid,
    input  ct_rsp_t ct_rsp,

    // Prepared rows to pass 1
    output logic     row_valid,
    input  logic     row_ready,
    output enc_row_t row,

    // Per-set tables
    output logic                   coef_wr,
    output set_t                   coef_set,
    output logic       [ROW_W-1:0] coef_row,
    output coef_t                  coef,
    output logic                   parity_wr,
    output set_t                   parity_set,
    output enc_solve_t             parity
);

  localparam int unsigned PENDING = ENC_CT_PENDING;
  localparam int unsigned PEND_W = $clog2(PENDING + 1);
  localparam int unsigned PORTS = CFG.ports;  // The parity columns of a row are worked out with its request
  typedef struct packed {
    set_t             set;
    logic [ROW_W-1:0] row;
    logic             last;
    logic [COL_W:0]   col_first;
    logic [COL_W:0]   col_lower;
    logic [COL_W:0]   col_upper;
  } tag_t;

  typedef struct packed {
    tag_t    tag;
    ct_rsp_t rsp;
  } entry_t;

  // ==========================================================================
  // Requests
  // ==========================================================================
  logic                req_active;
  set_t                req_set;
  logic   [CODE_W-1:0] req_code;
  logic                req_slot;
  logic   [ ROW_W-1:0] req_row;
  logic   [ ROW_W-1:0] req_last;
  logic   [   COL_W:0] req_kb;
  tag_t                req_tag;
  logic   [PEND_W-1:0] pending;
  logic   [PEND_W-1:0] fifo_count;
  logic                req_go;
  logic                tag_in_ready;
  logic                tag_valid;
  tag_t                tag_head;
  logic                fifo_in_ready;
  logic                fifo_valid;
  logic                fifo_pop;
  entry_t              fifo_head;
  entry_t              fifo_in;

  assign start_ready  = !req_active;
  assign ct_req_valid = req_active && (32'(pending) + 32'(fifo_count) < PENDING);
  assign req_go       = ct_req_valid && ct_req_ready;

  always_comb begin
    ct_req      = '0;
    ct_req.code = req_code;
    ct_req.slot = req_slot;
    ct_req.row  = req_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_active <= 1'b0;
      req_set    <= '0;
      req_code   <= '0;
      req_slot   <= 1'b0;
      req_row    <= '0;
      req_last   <= '0;
      req_kb     <= '0;
      pending    <= '0;
    end else begin
      pending <= pending + PEND_W'(req_go) - PEND_W'(ct_rsp_valid);
      if (start_valid && start_ready) begin
        req_active <= 1'b1;
        req_set    <= start_set;
        req_code   <= start_code;
        req_slot   <= start_slot;
        req_row    <= '0;
        req_last   <= ROW_W'(start_mb - 1'b1);
        req_kb     <= start_nb - (COL_W + 1)'(start_mb);
      end else if (req_go) begin
        req_row <= req_row + 1'b1;
        if (req_row == req_last) begin
          req_active <= 1'b0;
        end
      end
    end
  end

  bxb_fifo #(
      .T    (tag_t),
      .DEPTH(PENDING)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_go),
      .in_ready (tag_in_ready),
      .in_data  (req_tag),
      .out_valid(tag_valid),
      .out_ready(ct_rsp_valid),
      .out_data (tag_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    req_tag           = '0;
    req_tag.set       = req_set;
    req_tag.row       = req_row;
    req_tag.last      = (req_row == req_last);
    req_tag.col_first = req_kb;
    // Row 0 has no lower block, and column kb there is the first parity column
    req_tag.col_lower = (req_row == '0) ? '1 : req_kb + (COL_W + 1)'(req_row);
    req_tag.col_upper = req_kb + (COL_W + 1)'(req_row) + 1'b1;
  end

  assign fifo_in = '{tag: tag_head, rsp: ct_rsp};

  bxb_fifo #(
      .T    (entry_t),
      .DEPTH(PENDING)
  ) u_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ct_rsp_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Stage 0: find the parity blocks of the row
  // ==========================================================================
  field_e               head_field;
  logic   [ PORT_W-1:0] head_info_last;
  logic                 head_has_u;
  logic                 head_has_l;
  logic                 head_has_f;
  sym_t                 head_u;
  sym_t                 head_l;
  sym_t                 head_f;
  logic   [SHIFT_W-1:0] head_shift_f;
  logic   [    COL_W:0] head_col       [PORTS];

  assign head_field = fifo_head.rsp.code.field;

  always_comb begin
    head_info_last = '0;
    head_has_u     = 1'b0;
    head_has_l     = 1'b0;
    head_has_f     = 1'b0;
    head_u         = '0;
    head_l         = '0;
    head_f         = '0;
    head_shift_f   = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      head_col[p] = (COL_W + 1)'(fifo_head.rsp.row.port[p].col);
      if (DC_W'(p) < fifo_head.rsp.row.dc) begin
        if (head_col[p] < fifo_head.tag.col_first) begin
          head_info_last = PORT_W'(p);
        end
        if (head_col[p] == fifo_head.tag.col_upper) begin
          head_has_u = 1'b1;
          head_u     = fifo_head.rsp.row.port[p].h;
        end
        if (head_col[p] == fifo_head.tag.col_lower) begin
          head_has_l = 1'b1;
          head_l     = fifo_head.rsp.row.port[p].h;
        end
        if (head_col[p] == fifo_head.tag.col_first) begin
          head_has_f   = 1'b1;
          head_f       = fifo_head.rsp.row.port[p].h;
          head_shift_f = fifo_head.rsp.row.port[p].shift;
        end
      end
    end
  end

  // ==========================================================================
  // Stage 1: logs
  // ==========================================================================
  logic                     s1_valid;
  tag_t                     s1_tag;
  field_e                   s1_field;
  logic       [ PORT_W-1:0] s1_info_last;
  port_info_t [  PORTS-1:0] s1_port;
  logic                     s1_has_u;
  logic                     s1_has_l;
  logic                     s1_has_f;
  sym_t                     s1_u;
  sym_t                     s1_l;
  sym_t                     s1_f;
  logic       [SHIFT_W-1:0] s1_shift_f;
  enc_solve_t               s1_parity;
  logic                     s2_valid;
  logic                     advance_out;
  logic                     advance_s2;
  logic                     advance_s1;

  assign advance_out = !row_valid || row_ready;
  assign advance_s2  = !s2_valid || advance_out;
  assign advance_s1  = !s1_valid || advance_s2;
  assign fifo_pop    = fifo_valid && advance_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid     <= 1'b0;
      s1_tag       <= '0;
      s1_field     <= GF16;
      s1_info_last <= '0;
      s1_port      <= '0;
      s1_has_u     <= 1'b0;
      s1_has_l     <= 1'b0;
      s1_has_f     <= 1'b0;
      s1_u         <= '0;
      s1_l         <= '0;
      s1_f         <= '0;
      s1_shift_f   <= '0;
      s1_parity    <= '0;
    end else if (advance_s1) begin
      s1_valid <= fifo_valid;
      if (fifo_valid) begin
        s1_tag       <= fifo_head.tag;
        s1_field     <= head_field;
        s1_info_last <= head_info_last;
        s1_port      <= fifo_head.rsp.row.port;
        s1_has_u     <= head_has_u;
        s1_has_l     <= head_has_l;
        s1_has_f     <= head_has_f;
        s1_u         <= head_u;
        s1_l         <= head_l;
        s1_f         <= head_f;
        s1_shift_f   <= head_shift_f;
        s1_parity    <= fifo_head.rsp.parity;
      end
    end
  end

  // ==========================================================================
  // Stage 2: weights and coefficients
  // ==========================================================================
  // The parity columns of the tag are used up in stage 0
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                     s2_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  field_e                   s2_field;
  logic       [ PORT_W-1:0] s2_info_last;
  port_info_t [  PORTS-1:0] s2_port;
  logic                     s2_has_u;
  logic                     s2_has_l;
  logic                     s2_has_f;
  logic       [        7:0] s2_log_u;
  logic       [        7:0] s2_log_l;
  logic       [        7:0] s2_log_f;
  logic       [SHIFT_W-1:0] s2_shift_f;
  enc_solve_t               s2_parity;
  logic       [        7:0] log_weight;
  logic       [        7:0] log_u_prev;
  logic       [        7:0] log_weight_next;

  always_comb begin
    if (s2_tag.row == '0) begin
      log_weight_next = '0;
    end else begin
      log_weight_next =
          log_add(s2_field, log_add(s2_field, log_weight, log_u_prev), log_neg(s2_field, s2_log_l));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_tag       <= '0;
      s2_field     <= GF16;
      s2_info_last <= '0;
      s2_port      <= '0;
      s2_has_u     <= 1'b0;
      s2_has_l     <= 1'b0;
      s2_has_f     <= 1'b0;
      s2_log_u     <= '0;
      s2_log_l     <= '0;
      s2_log_f     <= '0;
      s2_shift_f   <= '0;
      s2_parity    <= '0;
    end else if (advance_s2) begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_tag       <= s1_tag;
        s2_field     <= s1_field;
        s2_info_last <= s1_info_last;
        s2_port      <= s1_port;
        s2_has_u     <= s1_has_u;
        s2_has_l     <= s1_has_l;
        s2_has_f     <= s1_has_f;
        s2_log_u     <= gf_log(s1_field, s1_u);
        s2_log_l     <= gf_log(s1_field, s1_l);
        s2_log_f     <= gf_log(s1_field, s1_f);
        s2_shift_f   <= s1_shift_f;
        s2_parity    <= s1_parity;
      end
    end
  end

  // ==========================================================================
  // Output to pass 1 and the per-set tables
  // ==========================================================================
  logic     move_out;
  enc_row_t row_q;
  field_e   row_field;

  assign move_out = advance_out && s2_valid;

  // The weight leaves as a log, and its antilog is taken on the way out
  always_comb begin
    row        = row_q;
    row.weight = gf_alog(row_field, 9'(log_weight));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid  <= 1'b0;
      row_q      <= '0;
      row_field  <= GF16;
      log_weight <= '0;
      log_u_prev <= '0;
      coef_wr    <= 1'b0;
      coef_set   <= '0;
      coef_row   <= '0;
      coef       <= '0;
      parity_wr  <= 1'b0;
      parity_set <= '0;
      parity     <= '0;
    end else begin
      coef_wr   <= move_out && s2_has_u;
      parity_wr <= move_out && (s2_tag.row == '0);
      if (advance_out) begin
        row_valid <= s2_valid;
      end
      if (move_out) begin
        row_q.set       <= s2_tag.set;
        row_q.row       <= s2_tag.row;
        row_q.last      <= s2_tag.last;
        row_q.info_last <= s2_info_last;
        row_q.port      <= s2_port;
        row_field       <= s2_field;
        log_weight      <= log_weight_next;
        log_u_prev      <= s2_log_u;
        coef_set        <= s2_tag.set;
        coef_row        <= s2_tag.row;
        coef.mu         <= gf_ratio(s2_field, '0, s2_log_u);
        coef.lambda     <= s2_has_l ? gf_ratio(s2_field, s2_log_l, s2_log_u) : '0;
        coef.phi        <= s2_has_f ? gf_ratio(s2_field, s2_log_f, s2_log_u) : '0;
        coef.shift_f    <= s2_has_f ? s2_shift_f : '0;
        parity_set      <= s2_tag.set;
        parity          <= s2_parity;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ct_rsp_valid |-> (tag_valid && fifo_in_ready))
  else $error("bxb_enc_rows: code-table response without a request or room");

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_go |-> tag_in_ready)
  else $error("bxb_enc_rows: tag FIFO full");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (ct_req_valid && !ct_req_ready) |=> (ct_req_valid && $stable(
      ct_req
  )))
  else $error("bxb_enc_rows: request withdrawn");

  a_info_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_pop |-> ((COL_W + 1)'(fifo_head.rsp.row.port[0].col) < fifo_head.tag.col_first))
  else $error("bxb_enc_rows: row without information blocks");

  a_upper_present :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_pop |-> (head_has_u == !fifo_head.tag.last))
  else $error("bxb_enc_rows: dual diagonal block missing");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
