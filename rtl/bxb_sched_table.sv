// ============================================================================
// bxb_sched_table.sv : row and column tables of the running code
// ============================================================================

module bxb_sched_table
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter cfg_t CFG      = CFG_DEFAULT,
    parameter type  ct_req_t = bxb_pkg::ct_req_t,
    parameter type  ct_rsp_t = bxb_pkg::ct_rsp_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic      [  CODE_W-1:0] code,
    input  logic                     slot,
    input  logic      [     ROW_W:0] mb,
    output logic                     done,
    output logic                     ct_req_valid,
    output ct_req_t                  ct_req,
    input  logic                     ct_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The code fields arrive with the job
    input  ct_rsp_t                  ct_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output row_info_t                row_table    [CFG.mb_max],
    output col_slot_t                col_table    [CFG.nb_max][3],
    // Weight and bases of every column, for the soft pass
    output logic      [         1:0] col_dv       [CFG.nb_max],
    output logic      [SYMIDX_W-1:0] col_node_base[CFG.nb_max],
    output logic      [SYMIDX_W-1:0] col_edge_base[CFG.nb_max]
);

  // ==========================================================================
  // Row requests, one a cycle
  // ==========================================================================
  logic              sweep;
  logic [ ROW_W-1:0] req_row;
  logic [ ROW_W-1:0] rsp_row;
  logic [CODE_W-1:0] code_q;
  logic              slot_q;
  logic [   ROW_W:0] mb_q;
  logic              last_req;
  logic              last_rsp;

  assign last_req = ({1'b0, req_row} == mb_q - 1'b1);
  assign last_rsp = ({1'b0, rsp_row} == mb_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep   <= 1'b0;
      req_row <= '0;
      rsp_row <= '0;
      code_q  <= '0;
      slot_q  <= 1'b0;
      mb_q    <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        sweep   <= 1'b1;
        req_row <= '0;
        rsp_row <= '0;
        code_q  <= code;
        slot_q  <= slot;
        mb_q    <= mb;
      end else begin
        if (sweep && !last_req) begin
          req_row <= req_row + 1'b1;
        end
        if (ct_rsp_valid) begin
          rsp_row <= rsp_row + 1'b1;
          if (last_rsp) begin
            done <= 1'b1;
          end
        end
        if (sweep && last_req) begin
          sweep <= 1'b0;
        end
      end
    end
  end

  assign ct_req_valid = sweep;
  always_comb begin
    ct_req      = '0;
    ct_req.code = code_q;
    ct_req.slot = slot_q;
    ct_req.row  = req_row;
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (ct_rsp_valid) begin
      row_table[rsp_row] <= ct_rsp.row;
    end
  end

  // Every block of the row lands in the slot of its column
  for (genvar col = 0; col < CFG.nb_max; col++) begin : g_col
    for (genvar x = 0; x < 3; x++) begin : g_slot
      logic      hit;
      col_slot_t entry;

      always_comb begin
        hit   = 1'b0;
        entry = col_table[col][x];
        for (int unsigned p = 0; p < CFG.ports; p++) begin
          if (32'(p) < 32'(ct_rsp.row.dc) && 32'(ct_rsp.row.port[p].col) == col &&
              32'(ct_rsp.row.port[p].slot) == x) begin
            hit         = 1'b1;
            entry.row   = rsp_row;
            entry.shift = ct_rsp.row.port[p].shift;
            entry.h     = ct_rsp.row.port[p].h;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (ct_rsp_valid && hit) begin
          col_table[col][x] <= entry;
        end
      end
    end
  end

  // Column weight and bases, the same in every block of the column
  for (genvar col = 0; col < CFG.nb_max; col++) begin : g_col_info
    logic                hit;
    logic [         1:0] dv;
    logic [SYMIDX_W-1:0] node_base;
    logic [SYMIDX_W-1:0] edge_base;

    always_comb begin
      hit       = 1'b0;
      dv        = '0;
      node_base = '0;
      edge_base = '0;
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        if (32'(p) < 32'(ct_rsp.row.dc) && 32'(ct_rsp.row.port[p].col) == col) begin
          hit       = 1'b1;
          dv        = ct_rsp.row.port[p].dv;
          node_base = ct_rsp.row.port[p].node_base;
          edge_base = ct_rsp.row.port[p].edge_base;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ct_rsp_valid && hit) begin
        col_dv[col]        <= dv;
        col_node_base[col] <= node_base;
        col_edge_base[col] <= edge_base;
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
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (!sweep && !ct_rsp_valid))
  else $error("bxb_sched_table: sweep started during a sweep");

  a_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (mb != '0 && 32'(mb) <= CFG.mb_max))
  else $error("bxb_sched_table: row count outside the table");

  a_row_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      ct_rsp_valid |-> (ct_rsp.row.dc >= DC_W'(4) && 32'(ct_rsp.row.dc) <= CFG.ports))
  else $error("bxb_sched_table: row weight outside 4 to %0d", CFG.ports);

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ct_rsp_valid |-> ({1'b0, rsp_row} < mb_q))
  else $error("bxb_sched_table: response without a request");

  // Rows requested and not yet answered, so a sweep never takes the answer
  // of another
  logic [ROW_W:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + (ROW_W + 1)'(ct_req_valid) - (ROW_W + 1)'(ct_rsp_valid);
    end
  end

  a_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ct_rsp_valid |-> (outstanding != '0))
  else $error("bxb_sched_table: response without an outstanding request");

  a_start_none_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (outstanding == '0))
  else $error("bxb_sched_table: sweep started with rows still outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
