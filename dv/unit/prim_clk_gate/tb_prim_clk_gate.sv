// ============================================================================
// tb_prim_clk_gate.sv : clock gate testbench against an edge model
// ============================================================================

module tb_prim_clk_gate;
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned WIDTH = 16;
  localparam realtime HALF = 5.0;
  localparam int unsigned CYCLES_PLAIN = 2000;
  localparam int unsigned CYCLES_FORCED = 1000;
  localparam int unsigned CYCLES_MIXED = 1000;
  localparam int unsigned CHANGES_MIN = 100;

  typedef enum logic [1:0] {
    TEST_OFF,
    TEST_ON,
    TEST_TOGGLE
  } test_mode_e;

  logic                    clk;
  logic                    enable;
  logic                    test_enable;
  logic                    clk_gated;

  logic        [WIDTH-1:0] data;
  logic        [WIDTH-1:0] data_q;

  test_mode_e              test_mode;
  realtime                 clk_rise_at;
  realtime                 clk_fall_at;
  realtime                 gated_rise_at;
  int unsigned             errors;
  int unsigned             edges;
  int unsigned             gated_edges;
  int unsigned             loads_expected;
  int unsigned             skips_expected;
  int unsigned             forced_edges;
  int unsigned             high_rises;
  int unsigned             high_falls;
  int unsigned             low_changes;
  int unsigned             test_changes_high;
  logic        [WIDTH-1:0] data_expected;
  bit                      data_known;

  bxb_clk_gate dut (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  // Flop behind the gate, loaded only through the gated clock
  always_ff @(posedge clk_gated) begin
    data_q <= data;
  end

  // ==========================================================================
  // Clock
  // ==========================================================================
  // The edge times are noted by the generator itself before any process that
  // the edge wakes can run, so the gated clock is compared against them.
  initial begin
    clk         = 1'b0;
    clk_rise_at = 0.0;
    clk_fall_at = 0.0;
    forever begin
      #(HALF);
      clk = ~clk;
      if (clk) begin
        clk_rise_at = $realtime;
      end else begin
        clk_fall_at = $realtime;
      end
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("prim_clk_gate: %s at %0t", what, $realtime);
  endtask

  // ==========================================================================
  // Glitch checks
  // ==========================================================================
  // The gated clock rises only with the clock, falls only with it, and every
  // pulse is a full high phase. Its settling from the start value at time 0
  // is left out.
  always @(posedge clk_gated) begin
    if ($realtime > 0.0) begin
      gated_edges++;
      gated_rise_at = $realtime;
      if (clk !== 1'b1 || $realtime != clk_rise_at) begin
        fail("gated clock rose away from a rising clock edge");
      end
    end
  end

  always @(negedge clk_gated) begin
    if ($realtime > 0.0) begin
      if (clk !== 1'b0 || $realtime != clk_fall_at) begin
        fail("gated clock fell away from a falling clock edge");
      end
      if ($realtime - gated_rise_at != HALF) begin
        fail($sformatf("gated pulse of %0t, expected %0t", $realtime - gated_rise_at, HALF));
      end
    end
  end

  // ==========================================================================
  // Model
  // ==========================================================================
  // An edge passes when enable or test_enable is high as the clock rises;
  // changes in the high phase wait for the next low phase.
  always @(posedge clk) begin
    edges++;
    if (enable === 1'b1 || test_enable === 1'b1) begin
      loads_expected++;
      data_expected = data;
      data_known    = 1'b1;
      if (test_enable === 1'b1) begin
        forced_edges++;
      end
    end else begin
      skips_expected++;
    end
  end

  // Compared in the middle of the low phase, away from every stimulus change
  always @(negedge clk) begin
    #2.1;
    if (clk_gated !== 1'b0) begin
      fail("gated clock high in the low phase");
    end
    if (gated_edges != loads_expected) begin
      fail($sformatf("%0d gated edges, expected %0d", gated_edges, loads_expected));
      gated_edges = loads_expected;
    end
    if (data_known && data_q !== data_expected) begin
      fail($sformatf("flop holds %h, expected %h", data_q, data_expected));
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Data changes once in every low phase, always to a new value
  initial begin
    data = WIDTH'($urandom);
    forever begin
      @(negedge clk);
      #1.3;
      data = data + WIDTH'($urandom_range(1, 2 ** WIDTH - 1));
    end
  end

  // Enables change on a 0.5 ns grid offset by 0.3 ns, so never on a clock
  // edge, in both phases of the clock
  initial begin
    enable      = 1'b0;
    test_enable = 1'b0;
    #0.3;
    forever begin
      if ($urandom_range(7) == 0) begin
        enable = ~enable;
        if (clk === 1'b0) begin
          low_changes++;
        end else if (enable) begin
          high_rises++;
        end else begin
          high_falls++;
        end
      end
      case (test_mode)
        TEST_OFF: test_enable = 1'b0;
        TEST_ON:  test_enable = 1'b1;
        default: begin
          if ($urandom_range(15) == 0) begin
            test_enable = ~test_enable;
            if (clk === 1'b1) begin
              test_changes_high++;
            end
          end
        end
      endcase
      #0.5;
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    errors            = 0;
    edges             = 0;
    gated_edges       = 0;
    loads_expected    = 0;
    skips_expected    = 0;
    forced_edges      = 0;
    high_rises        = 0;
    high_falls        = 0;
    low_changes       = 0;
    test_changes_high = 0;
    data_known        = 1'b0;
    gated_rise_at     = 0.0;
    test_mode         = TEST_OFF;

    // Functional enable alone, then forced on, then both changing
    repeat (CYCLES_PLAIN) @(posedge clk);
    test_mode = TEST_ON;
    repeat (CYCLES_FORCED) @(posedge clk);
    test_mode = TEST_TOGGLE;
    repeat (CYCLES_MIXED) @(posedge clk);
    @(negedge clk);
    #3;

    if (high_rises < CHANGES_MIN || high_falls < CHANGES_MIN || low_changes < CHANGES_MIN) begin
      fail($sformatf(
           "enable changed %0d/%0d times high (rise/fall) and %0d low",
           high_rises,
           high_falls,
           low_changes
           ));
    end
    if (forced_edges < CYCLES_FORCED || test_changes_high < CHANGES_MIN / 4) begin
      fail($sformatf(
           "%0d forced edges, test enable changed %0d times high", forced_edges, test_changes_high
           ));
    end
    if (skips_expected < CHANGES_MIN) begin
      fail($sformatf("only %0d edges held", skips_expected));
    end
    if (errors == 0) begin
      $display("PASS prim_clk_gate (%0d edges, %0d passed, %0d held, %0d forced)", edges,
               loads_expected, skips_expected, forced_edges);
      $finish;
    end else begin
      $display("FAIL prim_clk_gate: %0d errors", errors);
      $fatal(1, "prim_clk_gate failed");
    end
  end

endmodule
