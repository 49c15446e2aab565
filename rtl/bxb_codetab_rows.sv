// ============================================================================
// bxb_codetab_rows.sv : code-table row RAM and its read port
// ============================================================================

module bxb_codetab_rows
  import bxb_pkg::*;
#(
    parameter cfg_t CFG       = CFG_DEFAULT,
    parameter type  ct_req_t  = bxb_pkg::ct_req_t,
    parameter type  ct_rsp_t  = bxb_pkg::ct_rsp_t,
    parameter type  enc_req_t = bxb_pkg::enc_ct_req_t,
    parameter type  enc_rsp_t = bxb_pkg::enc_ct_rsp_t,
    parameter type  solve_t   = bxb_pkg::enc_solve_t
) (
    input logic clk,
    input logic rst_n,

    // Row writes of validation
    input logic                                wr_en,
    input logic      [$clog2(2*CFG.codes)-1:0] wr_slot,
    input logic      [              ROW_W-1:0] wr_row,
    input row_info_t                           wr_data,

    // Scheduler reads, with the slot's fields looked up by the caller
    input  logic       ct_req_valid,
    input  ct_req_t    ct_req,
    input  code_info_t ct_req_info,
    output logic       ct_rsp_valid,
    output ct_rsp_t    ct_rsp,

    // Encoder reads, served when the scheduler does not read
    input  logic       enc_req_valid,
    output logic       enc_req_ready,
    input  enc_req_t   enc_req,
    input  code_info_t enc_req_info,
    input  solve_t     enc_req_solve,
    output logic       enc_rsp_valid,
    output enc_rsp_t   enc_rsp
);

  localparam int unsigned SLOT_W = $clog2(2 * CFG.codes);
  localparam int unsigned ROW_DEPTH = 2 * CFG.codes * CFG.mb_max;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_DEPTH);

  function automatic logic [ROW_ADDR_W-1:0] row_addr(input logic [SLOT_W-1:0] index,
                                                     input logic [ROW_W-1:0] row);
    return ROW_ADDR_W'(index) * ROW_ADDR_W'(CFG.mb_max) + ROW_ADDR_W'(row);
  endfunction

  // ==========================================================================
  // Row RAM
  // ==========================================================================
  // The RAM registers its read and write ports, one copy per tile row, so no
  // address net reaches more than one tile row of macros. A read given in
  // cycle 0 is performed in cycle 1 and its row is at rd_data in cycle 2.
  logic                       enc_go;
  logic                       rd_en;
  logic      [ROW_ADDR_W-1:0] rd_addr;
  row_info_t                  rd_row;

  assign enc_req_ready = !ct_req_valid;
  assign enc_go = enc_req_valid && !ct_req_valid;
  assign rd_en = ct_req_valid || enc_go;
  assign rd_addr = ct_req_valid ? row_addr(
      {ct_req.code, ct_req.slot}, ct_req.row
  ) : row_addr(
      {enc_req.code, enc_req.slot}, enc_req.row
  );

  bxb_ram_1r1w #(
      .WIDTH     ($bits(row_info_t)),
      .DEPTH     (ROW_DEPTH),
      .READ_AHEAD(1'b1),
      .LATE_WRITE(1'b1),
      .GROUP_ROWS(1)
  ) u_rows (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(row_addr(wr_slot, wr_row)),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_row)
  );

  // ==========================================================================
  // Responses, two cycles after the request
  // ==========================================================================
  logic       ct_read_q;
  code_info_t ct_info_q;
  code_info_t ct_rsp_code;
  logic       enc_read_q;
  code_info_t enc_info_q;
  solve_t     enc_solve_q;
  code_info_t enc_rsp_code;
  solve_t     enc_rsp_solve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_read_q    <= 1'b0;
      ct_rsp_valid <= 1'b0;
      ct_info_q    <= '0;
      ct_rsp_code  <= '0;
    end else begin
      ct_read_q    <= ct_req_valid;
      ct_rsp_valid <= ct_read_q;
      if (ct_req_valid) begin
        ct_info_q <= ct_req_info;
      end
      if (ct_read_q) begin
        ct_rsp_code <= ct_info_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_read_q    <= 1'b0;
      enc_rsp_valid <= 1'b0;
      enc_info_q    <= '0;
      enc_solve_q   <= '0;
      enc_rsp_code  <= '0;
      enc_rsp_solve <= '0;
    end else begin
      enc_read_q    <= enc_go;
      enc_rsp_valid <= enc_read_q;
      if (enc_go) begin
        enc_info_q  <= enc_req_info;
        enc_solve_q <= enc_req_solve;
      end
      if (enc_read_q) begin
        enc_rsp_code  <= enc_info_q;
        enc_rsp_solve <= enc_solve_q;
      end
    end
  end

  assign ct_rsp.code    = ct_rsp_code;
  assign ct_rsp.row     = rd_row;
  assign enc_rsp.code   = enc_rsp_code;
  assign enc_rsp.row    = rd_row;
  assign enc_rsp.parity = enc_rsp_solve;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_one_row_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(ct_rsp_valid && enc_rsp_valid))
  else $error("bxb_codetab_rows: scheduler and encoder answered together");

  a_enc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (enc_req_valid && !enc_req_ready) |=> (enc_req_valid && $stable(
      enc_req
  )))
  else $error("bxb_codetab_rows: encoder request withdrawn");

  a_row_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_row) < CFG.mb_max))
  else $error("bxb_codetab_rows: row write past the rows of a slot");

  a_row_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_en |-> (32'(ct_req_valid ? ct_req.row : enc_req.row) < CFG.mb_max))
  else $error("bxb_codetab_rows: row read past the rows of a slot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
