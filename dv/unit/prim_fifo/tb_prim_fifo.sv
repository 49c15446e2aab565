// ============================================================================
// tb_prim_fifo.sv : FIFO testbench against a queue model
// ============================================================================

module tb_prim_fifo;

`ifndef TB_FIFO_DEPTH
  `define TB_FIFO_DEPTH 5
`endif

  localparam int unsigned DEPTH = `TB_FIFO_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES_MAX = 40000;
  localparam int unsigned POPS_MIN = 2000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [10:0] value;
  } item_t;

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic                      in_ready;
  item_t                     in_data;
  logic                      out_valid;
  logic                      out_ready;
  item_t                     out_data;
  logic        [COUNT_W-1:0] count;

  item_t                     model       [$];
  int unsigned               errors;
  int unsigned               pushes;
  int unsigned               pops;
  int unsigned               cycles;
  int unsigned               in_rate;
  int unsigned               out_rate;
  bit                        checks_on;
  bit                        reset_cycle;

  bxb_fifo #(
      .T    (item_t),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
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
    if (cycles > CYCLES_MAX) begin
      $display("FAIL prim_fifo: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  task automatic fail(input string what);
    errors++;
    $error("prim_fifo: %s", what);
  endtask

  always @(posedge clk) begin
    if (rst_n && checks_on) begin
      if (count !== COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (in_ready !== (!reset_cycle && model.size() < DEPTH)) begin
        fail($sformatf("in_ready %b with %0d stored", in_ready, model.size()));
      end
      if (out_valid !== (model.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d stored", out_valid, model.size()));
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          fail("pop from an empty model");
        end else begin
          if (out_data !== model[0]) begin
            fail($sformatf("popped %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
          pops++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end
    reset_cycle <= !rst_n;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic item_t random_item();
    return item_t'($urandom);
  endfunction

  // Input side keeps valid and data until accepted
  initial begin
    in_valid = 1'b0;
    in_data  = random_item();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        in_valid = 1'b0;
      end else if (!in_valid || in_ready) begin
        #1;
        in_valid = ($urandom_range(99) < in_rate);
        in_data  = random_item();
      end
    end
  end

  initial begin
    out_ready = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      out_ready = ($urandom_range(99) < out_rate);
    end
  end

  task automatic apply_reset(input int unsigned length);
    #($urandom_range(1, 8));
    rst_n = 1'b0;
    model.delete();
    repeat (length) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (count !== '0 || out_valid !== 1'b0 || in_ready !== 1'b0) begin
      fail("state not cleared by reset, or ready in the cycle after it");
    end
  endtask

  task automatic run_phase(input int unsigned in_pct, input int unsigned out_pct,
                           input int unsigned length);
    in_rate  = in_pct;
    out_rate = out_pct;
    repeat (length) @(posedge clk);
  endtask

  initial begin
    errors      = 0;
    pushes      = 0;
    pops        = 0;
    cycles      = 0;
    in_rate     = 0;
    out_rate    = 0;
    checks_on   = 1'b0;
    reset_cycle = 1'b1;
    rst_n       = 1'b1;
    #2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n     = 1'b1;
    checks_on = 1'b1;

    // Fill to full, then drain
    run_phase(100, 0, DEPTH + 4);
    if (in_ready !== 1'b0 || count !== COUNT_W'(DEPTH)) begin
      fail("not full after filling");
    end
    run_phase(0, 100, DEPTH + 4);
    if (out_valid !== 1'b0 || count !== '0) begin
      fail("not empty after draining");
    end

    // Streaming at full rate, pushing into a full FIFO while popping
    run_phase(100, 100, 200);
    run_phase(100, 0, DEPTH + 2);
    run_phase(100, 100, 200);

    // Random rates
    for (int unsigned phase = 0; phase < 24; phase++) begin
      run_phase($urandom_range(10, 100), $urandom_range(10, 100), $urandom_range(100, 600));
    end

    // Reset in mid-traffic, then traffic in the first cycle after it
    for (int unsigned round = 0; round < 4; round++) begin
      run_phase(90, 40, 50);
      apply_reset($urandom_range(1, 3));
      run_phase(80, 60, 300);
    end

    run_phase(0, 100, DEPTH + 4);
    checks_on = 1'b0;

    if (pops < POPS_MIN) begin
      fail($sformatf("only %0d pops", pops));
    end
    if (errors == 0) begin
      $display("PASS prim_fifo (depth %0d, %0d pushes, %0d pops)", DEPTH, pushes, pops);
      $finish;
    end else begin
      $display("FAIL prim_fifo: %0d errors", errors);
      $fatal(1, "prim_fifo failed");
    end
  end

endmodule
