// ============================================================================
// tb_prim_rst_sync.sv : reset synchronizer testbench
// ============================================================================

module tb_prim_rst_sync;
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned STAGES = 2;
  localparam int unsigned PULSES = 400;
  localparam int unsigned CYCLES_MAX = 100000;

  logic        clk;
  logic        rst_n;
  logic        rst_sync_n;

  int unsigned errors;
  int unsigned cycles;
  int unsigned edges_since_release;
  int unsigned releases;
  int unsigned assertions;

  bxb_rst_sync #(
      .STAGES(STAGES)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  // Edges fall on half nanoseconds, so whole-nanosecond stimulus never meets one
  initial begin
    clk = 1'b0;
    #2.5;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL prim_rst_sync: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("prim_rst_sync: %s", what);
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================
  // The output is released by the STAGES-th rising edge after the input
  always @(posedge clk) begin
    if (rst_n) begin
      edges_since_release = edges_since_release + 1;
    end
  end

  always @(negedge rst_n) begin
    edges_since_release = 0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      fail("output not asserted right after the input");
    end
  end

  always @(negedge clk) begin
    #0.25;
    if (rst_n !== 1'b0 && cycles > 0) begin
      if (rst_sync_n !== (edges_since_release >= STAGES)) begin
        fail($sformatf("output %b after %0d edges", rst_sync_n, edges_since_release));
      end
    end else if (rst_n === 1'b0 && rst_sync_n !== 1'b0 && cycles > 0) begin
      fail("output released during reset");
    end
  end

  always @(posedge rst_sync_n) begin
    releases++;
  end

  always @(negedge rst_sync_n) begin
    assertions++;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    errors              = 0;
    cycles              = 0;
    releases            = 0;
    edges_since_release = 0;
    rst_n               = 1'b1;
    #2;
    assertions = 0;
    rst_n      = 1'b0;
    #1;

    // The output falls only where the chain started high, and never twice
    if (assertions > 1) begin
      fail($sformatf("%0d output falls at the first assertion, expected at most 1", assertions));
    end
    #20;
    rst_n = 1'b1;

    // Pulses of random length, some asserted on a clock edge; the extra half
    // nanoseconds bring the stimulus back to whole nanoseconds
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      #($urandom_range(1, 80));
      if (pulse % 8 == 0) begin
        @(posedge clk);
        rst_n = 1'b0;
        #0.5;
      end else begin
        rst_n = 1'b0;
      end
      #($urandom_range(1, 30));
      if (pulse % 8 == 4) begin
        @(posedge clk);
        #1.5;
      end
      rst_n = 1'b1;
    end
    #100;

    if (releases < PULSES / 4) begin
      fail($sformatf("only %0d releases seen", releases));
    end
    if (errors == 0) begin
      $display("PASS prim_rst_sync (%0d releases)", releases);
      $finish;
    end else begin
      $display("FAIL prim_rst_sync: %0d errors", errors);
      $fatal(1, "prim_rst_sync failed");
    end
  end

endmodule
