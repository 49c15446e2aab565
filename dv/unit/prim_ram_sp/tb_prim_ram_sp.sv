// ============================================================================
// tb_prim_ram_sp.sv : single-port RAM testbench against an array model
// ============================================================================

module tb_prim_ram_sp;

`ifndef TB_RAM_WIDTH
  `define TB_RAM_WIDTH 24
`endif
`ifndef TB_RAM_DEPTH
  `define TB_RAM_DEPTH 100
`endif

  localparam int unsigned WIDTH = `TB_RAM_WIDTH;
  localparam int unsigned DEPTH = `TB_RAM_DEPTH;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned CHECKS_MIN = 8000;

  logic                     clk;
  logic                     en;
  logic                     wr_en;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wr_data;
  logic        [ WIDTH-1:0] rd_data;

  logic        [ WIDTH-1:0] model          [DEPTH];
  bit                       written        [DEPTH];
  logic        [ WIDTH-1:0] expected;
  bit                       expected_known;
  int unsigned              errors;
  int unsigned              checks;
  int unsigned              reads;
  int unsigned              cycles;

  bxb_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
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
    if (cycles > CYCLES + 8 * DEPTH + 100) begin
      $display("FAIL prim_ram_sp: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("prim_ram_sp: %s", what);
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================
  // The output holds through writes and idle cycles until the next read
  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      if (rd_data !== expected) begin
        fail($sformatf("read data %h, expected %h", rd_data, expected));
      end
    end
    if (en && !wr_en) begin
      expected       = model[addr];
      expected_known = written[addr];
      reads++;
    end
    if (en && wr_en) begin
      model[addr]   = wr_data;
      written[addr] = 1'b1;
    end
  end

`ifdef TB_EXPECT_MACROS
  // The array must be tiled in both directions
  initial begin
    #1;
    if (dut.g_macros.ROWS < 2 || dut.g_macros.COLS < 2) begin
      fail($sformatf("tiles %0d x %0d", dut.g_macros.ROWS, dut.g_macros.COLS));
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

  task automatic drive(input bit enable, input bit write, input logic [ADDR_W-1:0] address);
    @(negedge clk);
    en      = enable;
    wr_en   = write;
    addr    = address;
    wr_data = random_data();
  endtask

  initial begin
    errors         = 0;
    checks         = 0;
    reads          = 0;
    cycles         = 0;
    expected_known = 1'b0;
    expected       = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
    en      = 1'b0;
    wr_en   = 1'b0;
    addr    = '0;
    wr_data = '0;

    // Fill every word, then read it back in both directions
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b1, 1'b1, ADDR_W'(index));
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b1, 1'b0, ADDR_W'(index));
    end
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b1, 1'b0, ADDR_W'(DEPTH - 1 - index));
    end

    // Write then read of one address, and a write to the word last read
    for (int unsigned index = 0; index < DEPTH; index++) begin
      drive(1'b1, 1'b1, ADDR_W'(index));
      drive(1'b1, 1'b0, ADDR_W'(index));
      drive(1'b1, 1'b1, ADDR_W'(index));
      drive(1'b0, 1'b1, ADDR_W'(index));
    end

    // Random traffic; write enable toggles while the port is idle
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      drive($urandom_range(99) < 75, 1'($urandom_range(1)), random_addr());
    end
    drive(1'b0, 1'b0, '0);
    drive(1'b0, 1'b0, '0);

    if (checks < CHECKS_MIN || reads < CYCLES / 4) begin
      fail($sformatf("only %0d checks of %0d reads", checks, reads));
    end
    if (errors == 0) begin
      $display("PASS prim_ram_sp (%0dx%0d, %0d checks, %0d reads)", DEPTH, WIDTH, checks, reads);
      $finish;
    end else begin
      $display("FAIL prim_ram_sp: %0d errors", errors);
      $fatal(1, "prim_ram_sp failed");
    end
  end

endmodule
