// ============================================================================
// tb_prim_ram_1r1w.sv : 1R1W RAM testbench against an array model
// ============================================================================

module tb_prim_ram_1r1w;

`ifndef TB_RAM_WIDTH
  `define TB_RAM_WIDTH 13
`endif
`ifndef TB_RAM_DEPTH
  `define TB_RAM_DEPTH 48
`endif
`ifndef TB_RAM_GROUP_ROWS
  `define TB_RAM_GROUP_ROWS 8
`endif
`ifdef TB_RAM_AHEAD
  `define TB_RAM_READ_AHEAD 1'b1
`else
  `define TB_RAM_READ_AHEAD 1'b0
`endif
`ifdef TB_RAM_LATE
  `define TB_RAM_LATE_WRITE 1'b1
`else
  `define TB_RAM_LATE_WRITE 1'b0
`endif
`ifdef TB_RAM_GATED
  `define TB_RAM_CLOCK_GATE 1'b1
`else
  `define TB_RAM_CLOCK_GATE 1'b0
`endif

  localparam int unsigned WIDTH = `TB_RAM_WIDTH;
  localparam int unsigned DEPTH = `TB_RAM_DEPTH;
  localparam bit READ_AHEAD = `TB_RAM_READ_AHEAD;
  localparam bit LATE_WRITE = `TB_RAM_LATE_WRITE;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned CHECKS_MIN = 8000;

  logic                     clk;
  logic                     rst_n;
  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;
  logic                     dut_wr_en;
  logic        [ADDR_W-1:0] dut_wr_addr;
  logic        [ WIDTH-1:0] dut_wr_data;
  logic                     model_rd_en;
  logic        [ADDR_W-1:0] model_rd_addr;

  logic        [ WIDTH-1:0] model          [DEPTH];
  bit                       written        [DEPTH];
  logic        [ WIDTH-1:0] expected;
  bit                       expected_known;
  int unsigned              errors;
  int unsigned              checks;
  int unsigned              collisions;
  int unsigned              follows;
  int unsigned              cycles;

  bxb_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .READ_AHEAD(READ_AHEAD),
      .LATE_WRITE(LATE_WRITE),
      .GROUP_ROWS(`TB_RAM_GROUP_ROWS),
      .CLOCK_GATE(`TB_RAM_CLOCK_GATE)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (dut_wr_en),
      .wr_addr(dut_wr_addr),
      .wr_data(dut_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 2 * CYCLES + 4 * DEPTH + 100) begin
      $display("FAIL prim_ram_1r1w: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("prim_ram_1r1w: %s", what);
  endtask

  // ==========================================================================
  // Read ahead
  // ==========================================================================
  // With READ_AHEAD the RAM takes the read one cycle before it happens, so
  // the writes are delayed by a cycle here and the model sees both late.
  if (READ_AHEAD) begin : g_ahead
    initial begin
      dut_wr_en   = 1'b0;
      model_rd_en = 1'b0;
    end

    always @(posedge clk) begin
      dut_wr_en     <= wr_en;
      dut_wr_addr   <= wr_addr;
      dut_wr_data   <= wr_data;
      model_rd_en   <= rd_en;
      model_rd_addr <= rd_addr;
    end
  end else begin : g_direct
    assign dut_wr_en     = wr_en;
    assign dut_wr_addr   = wr_addr;
    assign dut_wr_data   = wr_data;
    assign model_rd_en   = rd_en;
    assign model_rd_addr = rd_addr;
  end

  // ==========================================================================
  // Model
  // ==========================================================================
  // A read returns the contents before a write of the same edge, and the
  // output holds until the next read.
  logic              last_wr_en;
  logic [ADDR_W-1:0] last_wr_addr;

  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      if (rd_data !== expected) begin
        fail($sformatf("read data %h, expected %h", rd_data, expected));
      end
    end
    if (model_rd_en) begin
      expected       = model[model_rd_addr];
      expected_known = written[model_rd_addr];
      if (dut_wr_en && dut_wr_addr == model_rd_addr) begin
        collisions++;
      end
      if (last_wr_en && last_wr_addr == model_rd_addr && written[model_rd_addr]) begin
        follows++;
      end
    end
    last_wr_en   = dut_wr_en;
    last_wr_addr = dut_wr_addr;
    if (dut_wr_en) begin
      model[dut_wr_addr]   = dut_wr_data;
      written[dut_wr_addr] = 1'b1;
    end
  end

`ifdef TB_RAM_GATED
  // The words must sit behind their own gates, which the build refuses
  // to find otherwise
  logic gated_word_clk;

  assign gated_word_clk = dut.g_flops.g_gated.g_word[DEPTH-1].word_clk;
`endif

`ifdef TB_EXPECT_MACROS
  // The array must be tiled in both directions
  initial begin
    #1;
    if (dut.g_macros.ROWS < 2 || dut.g_macros.COLS < 2) begin
      fail($sformatf("tiles %0d x %0d", dut.g_macros.ROWS, dut.g_macros.COLS));
    end
    if ((READ_AHEAD || LATE_WRITE) && dut.g_macros.GROUPS < 2) begin
      fail($sformatf("%0d address group", dut.g_macros.GROUPS));
    end
  end
`endif

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  task automatic drive(input bit write, input logic [ADDR_W-1:0] waddr, input bit read,
                       input logic [ADDR_W-1:0] raddr);
    @(negedge clk);
    wr_en   = write;
    wr_addr = waddr;
    wr_data = random_data();
    rd_en   = read;
    rd_addr = raddr;
  endtask

  initial begin
    errors         = 0;
    checks         = 0;
    collisions     = 0;
    follows        = 0;
    last_wr_en     = 1'b0;
    rst_n          = 1'b1;
    cycles         = 0;
    expected_known = 1'b0;
    expected       = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    // A falling edge after time 0, so the asynchronous reset acts at once
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill every word, then read it back in both directions
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b1, ADDR_W'(index), 1'b0, '0);
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b0, '0, 1'b1, ADDR_W'(DEPTH - 1 - index));
    end

    // Read and write of one address on the same edge
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b1, ADDR_W'(index), 1'b1, ADDR_W'(index));
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
    end

    // Read on the edge after a write, of the same word and of others
    for (int unsigned index = 0; index < DEPTH; index++) begin
      logic [ADDR_W-1:0] other;
      other = ADDR_W'((index + DEPTH / 2 + 1) % DEPTH);
      drive(1'b1, ADDR_W'(index), 1'b0, '0);
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
      drive(1'b1, ADDR_W'(index), 1'b0, '0);
      drive(1'b1, other, 1'b1, ADDR_W'(index));
      drive(1'b0, '0, 1'b1, other);
      drive(1'b1, ADDR_W'(index), 1'b0, '0);
      drive(1'b1, ADDR_W'(index), 1'b1, ADDR_W'(index));
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
      drive(1'b1, ADDR_W'(index), 1'b0, '0);
      drive(1'b0, '0, 1'b1, other);
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
    end

    // Output holds while no read is issued
    drive(1'b0, '0, 1'b1, ADDR_W'(DEPTH / 2));
    for (int unsigned index = 0; index < 16; index++) begin
      drive(1'b1, ADDR_W'(DEPTH / 2), 1'b0, '0);
    end

    // Reset in the cycle after a write; the word must survive it. The output
    // after reset is not defined until the next read.
    for (int unsigned index = 0; index < 4; index++) begin
      drive(1'b1, ADDR_W'(index), 1'b0, '0);
      drive(1'b0, '0, 1'b0, '0);
      if (READ_AHEAD) begin
        drive(1'b0, '0, 1'b0, '0);
      end
      expected_known = 1'b0;
      rst_n          = 1'b0;
      drive(1'b0, '0, 1'b0, '0);
      rst_n = 1'b1;
      drive(1'b0, '0, 1'b1, ADDR_W'(index));
      drive(1'b0, '0, 1'b0, '0);
      drive(1'b0, '0, 1'b0, '0);
    end

    // Random traffic, a quarter of it on colliding addresses
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic [ADDR_W-1:0] waddr;
      waddr = random_addr();
      drive($urandom_range(99) < 60, waddr, $urandom_range(99) < 70, ($urandom_range(3
            ) == 0) ? waddr : random_addr());
    end
    drive(1'b0, '0, 1'b0, '0);
    drive(1'b0, '0, 1'b0, '0);
    drive(1'b0, '0, 1'b0, '0);

    if (checks < CHECKS_MIN || collisions < DEPTH || follows < 3 * DEPTH) begin
      fail(
          $sformatf(
          "only %0d checks, %0d collisions and %0d reads after a write", checks, collisions, follows
          ));
    end
    if (errors == 0) begin
      $display("PASS prim_ram_1r1w (%0dx%0d, %0d checks, %0d collisions)", DEPTH, WIDTH, checks,
               collisions);
      $finish;
    end else begin
      $display("FAIL prim_ram_1r1w: %0d errors", errors);
      $fatal(1, "prim_ram_1r1w failed");
    end
  end

endmodule
