// ============================================================================
// bxb_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module bxb_ram_sp
  import bxb_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef BXB_ASAP7_MACROS
  localparam bit USE_MACROS = (longint'(WIDTH) * DEPTH) > FLOP_BITS_MAX;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && wr_en) begin
        mem[addr] <= wr_data;
      end
    end

    logic [WIDTH-1:0] rd_word;

    // Addresses past DEPTH read as zero, so no read is left undefined
    if (DEPTH == 2 ** ADDR_W) begin : g_full
      assign rd_word = mem[addr];
    end else begin : g_partial
      assign rd_word = (32'(addr) < DEPTH) ? mem[addr] : '0;
    end

    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_data <= rd_word;
      end
    end

  end else begin : g_macros

    // ========================================================================
    // Macro tiles
    // ========================================================================
    localparam int unsigned KIND = best_kind(RAM_SINGLE, WIDTH, DEPTH);
    localparam int unsigned TILE_DEPTH = 32'(macro_depth(RAM_SINGLE, KIND));
    localparam int unsigned TILE_WIDTH = 32'(macro_width(RAM_SINGLE, KIND));
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int unsigned SLOTS = 2 ** ROW_W;

    logic [TILE_ADDR_W-1:0] word;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] rd_row_q;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns above WIDTH are never read
    logic [PAD_WIDTH-1:0] rd_data_pad[SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign word        = TILE_ADDR_W'(addr);
    assign wr_data_pad = PAD_WIDTH'(wr_data);

    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_row_q <= row_sel;
      end
    end

    assign rd_data = WIDTH'(rd_data_pad[rd_row_q]);

    // Unused row slots read as zero, so no select value is left undefined
    for (genvar row = ROWS; row < SLOTS; row++) begin : g_spare_row
      assign rd_data_pad[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_tile_row
      logic tile_ce;

      assign tile_ce = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_tile_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_pad[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_ram64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 1) begin : g_ram64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 2) begin : g_ram64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 3) begin : g_ram64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 4) begin : g_ram128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 5) begin : g_ram256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 6) begin : g_ram256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 7) begin : g_ram256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_ram2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("bxb_ram_sp: unknown enable");

  a_ctrl_known :
  assert property (@(posedge clk) en |-> !$isunknown({wr_en, addr}))
  else $error("bxb_ram_sp: unknown write enable or address");

  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("bxb_ram_sp: address past the end");
`endif

endmodule
