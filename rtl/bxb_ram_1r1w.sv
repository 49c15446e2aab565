// ============================================================================
// bxb_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module bxb_ram_1r1w
  import bxb_ram_pkg::*;
#(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned DEPTH      = 16,
    // With READ_AHEAD set, rd_en and rd_addr are given one cycle before the
    // read and are registered here, GROUP_ROWS tile rows to an address copy
    parameter  bit          READ_AHEAD = 1'b0,
    // With LATE_WRITE set, the macro write is registered here and lands one
    // cycle later, and a read of that address in between takes the pending word
    parameter  bit          LATE_WRITE = 1'b0,
    parameter  int unsigned GROUP_ROWS = 8,
    // With CLOCK_GATE set, each word of a flop array gets its own clock gate,
    // open only for a write of that word; macro tiles ignore it
    parameter  bit          CLOCK_GATE = 1'b0,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // Only the read-ahead and late-write enables are reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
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
    logic [ WIDTH-1:0] mem       [DEPTH];
    logic              read;
    logic [ADDR_W-1:0] read_addr;

    // LATE_WRITE changes nothing here, as the array has no macro pins to
    // drive and already behaves as the late write does from outside
    if (READ_AHEAD) begin : g_ahead
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read <= 1'b0;
        end else begin
          read <= rd_en;
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_addr <= rd_addr;
        end
      end
    end else begin : g_direct
      assign read      = rd_en;
      assign read_addr = rd_addr;
    end

    if (CLOCK_GATE) begin : g_gated
      for (genvar word = 0; word < DEPTH; word++) begin : g_word
        logic             word_clk;
        logic [WIDTH-1:0] word_q;

        bxb_clk_gate u_gate (
            .clk        (clk),
            .enable     (wr_en && (wr_addr == ADDR_W'(word))),
            .test_enable(1'b0),
            .clk_gated  (word_clk)
        );

        always_ff @(posedge word_clk) begin
          word_q <= wr_data;
        end

        assign mem[word] = word_q;
      end
    end else begin : g_enabled
      always_ff @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end
    end

    logic [WIDTH-1:0] rd_word;

    // Addresses past DEPTH read as zero, so no read is left undefined
    if (DEPTH == 2 ** ADDR_W) begin : g_full
      assign rd_word = mem[read_addr];
    end else begin : g_partial
      assign rd_word = (32'(read_addr) < DEPTH) ? mem[read_addr] : '0;
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rd_data <= rd_word;
      end
    end

  end else begin : g_macros

    // ========================================================================
    // Macro tiles
    // ========================================================================
    localparam int unsigned KIND = best_kind(RAM_REGFILE, WIDTH, DEPTH);
    localparam int unsigned TILE_DEPTH = 32'(macro_depth(RAM_REGFILE, KIND));
    localparam int unsigned TILE_WIDTH = 32'(macro_width(RAM_REGFILE, KIND));
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int unsigned SLOTS = 2 ** ROW_W;

    localparam int unsigned GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

    logic [TILE_ADDR_W-1:0] wr_word;
    logic [TILE_ADDR_W-1:0] rd_word;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] rd_row_q;
    logic [  PAD_WIDTH-1:0] wr_data_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Padding columns above WIDTH are never read
    logic [  PAD_WIDTH-1:0] rd_data_pad [ SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   read;
    logic [      ROW_W-1:0] read_row;
    logic [       ROWS-1:0] tile_rd_en;
    logic [TILE_ADDR_W-1:0] tile_rd_word[GROUPS];

    assign wr_word     = TILE_ADDR_W'(wr_addr);
    assign rd_word     = TILE_ADDR_W'(rd_addr);
    assign wr_data_pad = PAD_WIDTH'(wr_data);

    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
    end else begin : g_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Read enables and addresses at the tiles
    if (READ_AHEAD) begin : g_ahead
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read       <= 1'b0;
          tile_rd_en <= '0;
        end else begin
          read <= rd_en;
          for (int row = 0; row < ROWS; row++) begin
            tile_rd_en[row] <= rd_en && (rd_row == ROW_W'(row));
          end
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row <= rd_row;
        end
      end

      // Each group loads its own copy only for a read of its rows, so the
      // copies are not equal registers and synthesis keeps them apart.
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic hit;

        assign hit = rd_en && ((32'(rd_row) / GROUP_ROWS) == group);

        always_ff @(posedge clk) begin
          if (hit) begin
            tile_rd_word[group] <= rd_word;
          end
        end
      end
    end else begin : g_direct
      assign read     = rd_en;
      assign read_row = rd_row;

      for (genvar row = 0; row < ROWS; row++) begin : g_enable
        assign tile_rd_en[row] = rd_en && (rd_row == ROW_W'(row));
      end

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        assign tile_rd_word[group] = rd_word;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rd_row_q <= read_row;
      end
    end

    // Write enables, addresses and data at the tiles
    logic [       ROWS-1:0] tile_wr_en;
    logic [TILE_ADDR_W-1:0] tile_wr_word[GROUPS];
    logic [  PAD_WIDTH-1:0] tile_wr_data[GROUPS];

    if (LATE_WRITE) begin : g_late
      logic [WIDTH-1:0] write_data_q;
      logic             collide;
      logic             bypass_q;
      logic [WIDTH-1:0] bypass_data_q;

      // The pending write enables take a synchronous reset. A write that was
      // performed before reset asserts still reaches the macros at the next
      // edge, because the contents are kept over reset.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          tile_wr_en <= '0;
        end else begin
          for (int row = 0; row < ROWS; row++) begin
            tile_wr_en[row] <= wr_en && (wr_row == ROW_W'(row));
          end
        end
      end

      always_ff @(posedge clk) begin
        if (wr_en) begin
          write_data_q <= wr_data;
        end
      end

      // As with the read copies, a group loads only for a write of its rows
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic hit;

        assign hit = wr_en && ((32'(wr_row) / GROUP_ROWS) == group);

        always_ff @(posedge clk) begin
          if (hit) begin
            tile_wr_word[group] <= wr_word;
            tile_wr_data[group] <= wr_data_pad;
          end
        end
      end

      // Pending write hit by the read of this cycle
      if (READ_AHEAD) begin : g_collide_ahead
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            collide <= 1'b0;
          end else begin
            collide <= rd_en && wr_en && (rd_addr == wr_addr);
          end
        end
      end else begin : g_collide_direct
        logic              write_pending;
        logic [ADDR_W-1:0] write_addr_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            write_pending <= 1'b0;
          end else begin
            write_pending <= wr_en;
          end
        end

        always_ff @(posedge clk) begin
          if (wr_en) begin
            write_addr_q <= wr_addr;
          end
        end

        assign collide = rd_en && write_pending && (rd_addr == write_addr_q);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bypass_q <= 1'b0;
        end else if (read) begin
          bypass_q <= collide;
        end
      end

      always_ff @(posedge clk) begin
        if (read && collide) begin
          bypass_data_q <= write_data_q;
        end
      end

      assign rd_data = bypass_q ? bypass_data_q : WIDTH'(rd_data_pad[rd_row_q]);
    end else begin : g_early
      for (genvar row = 0; row < ROWS; row++) begin : g_enable
        assign tile_wr_en[row] = wr_en && (wr_row == ROW_W'(row));
      end

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        assign tile_wr_word[group] = wr_word;
        assign tile_wr_data[group] = wr_data_pad;
      end

      assign rd_data = WIDTH'(rd_data_pad[rd_row_q]);
    end

    // Unused row slots read as zero, so no select value is left undefined
    for (genvar row = ROWS; row < SLOTS; row++) begin : g_spare_row
      assign rd_data_pad[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_tile_row
      for (genvar col = 0; col < COLS; col++) begin : g_tile_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = tile_wr_data[row/GROUP_ROWS][col*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_pad[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en[row]),
              .raddr_in (tile_rd_word[row/GROUP_ROWS]),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (tile_wr_en[row]),
              .waddr_in (tile_wr_word[row/GROUP_ROWS]),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (KIND == 1) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en[row]),
              .raddr_in (tile_rd_word[row/GROUP_ROWS]),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (tile_wr_en[row]),
              .waddr_in (tile_wr_word[row/GROUP_ROWS]),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en[row]),
              .raddr_in (tile_rd_word[row/GROUP_ROWS]),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (tile_wr_en[row]),
              .waddr_in (tile_wr_word[row/GROUP_ROWS]),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_wr_ctrl_known :
  assert property (@(posedge clk) !$isunknown(wr_en))
  else $error("bxb_ram_1r1w: unknown write enable");

  a_rd_ctrl_known :
  assert property (@(posedge clk) !$isunknown(rd_en))
  else $error("bxb_ram_1r1w: unknown read enable");

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("bxb_ram_1r1w: unknown write address");

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("bxb_ram_1r1w: unknown read address");

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("bxb_ram_1r1w: write address past the end");

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("bxb_ram_1r1w: read address past the end");
`endif

endmodule
