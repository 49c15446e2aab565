// ============================================================================
// tb_sched_frame.sv : half owner collisions of the frame control
// ============================================================================

module tb_sched_frame;

  import bxb_pkg::*;
  import bxb_sched_pkg::*;

  localparam int unsigned CYCLES_MAX = 5000;
  localparam logic [SYMIDX_W:0] LIMIT_OPEN = '1;
  localparam logic [SYMIDX_W:0] POS_DONE = 11'd576;

  logic                     clk;
  logic                     rst_n;
  logic                     job_valid;
  logic                     job_ready;
  job_t                     job;
  logic                     load_claim;
  logic                     load_release;
  logic                     load_done;
  logic                     load_free;
  logic                     load_free_idle;
  logic        [SYMIDX_W:0] load_limit;
  logic                     abort_valid;
  logic        [ SEQ_W-1:0] abort_seq;
  frame_cfg_t               cfg;
  logic                     half;
  logic                     frame_start;
  logic                     frame_clear;
  logic                     run;
  logic                     stop;
  logic                     table_start;
  logic        [CODE_W-1:0] table_code;
  logic                     table_slot;
  logic                     table_done;
  logic                     zero_valid;
  logic                     zero_all;
  logic                     soft_start;
  logic                     soft_abort;
  logic                     soft_done;
  logic                     rec_valid;
  logic                     rec_ready;
  frame_rec_t               rec;
  logic                     readout_end;
  logic                     sym_active;
  logic                     sym_half;
  logic        [SYMIDX_W:0] sym_pos;

  int unsigned              errors;
  int unsigned              cycles;
  int unsigned              checks;

  bxb_sched_frame dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .load_claim    (load_claim),
      .load_release  (load_release),
      .load_done     (load_done),
      .load_free     (load_free),
      .load_free_idle(load_free_idle),
      .load_limit    (load_limit),
      .abort_valid   (abort_valid),
      .abort_seq     (abort_seq),
      .cfg           (cfg),
      .half          (half),
      .frame_start   (frame_start),
      .frame_clear   (frame_clear),
      .run           (run),
      .stop          (stop),
      .table_start   (table_start),
      .table_code    (table_code),
      .table_slot    (table_slot),
      .table_done    (table_done),
      .issue         (1'b0),
      .group_done    (1'b0),
      .zero_valid    (zero_valid),
      .zero_all      (zero_all),
      .zero_wait     (1'b0),
      .synd_busy     (1'b0),
      .tracker_empty (1'b1),
      .soft_start    (soft_start),
      .soft_abort    (soft_abort),
      .soft_done     (soft_done),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .out_half_busy (2'b00),
      .readout_end   (readout_end),
      .sym_active    (sym_active),
      .sym_half      (sym_half),
      .sym_pos       (sym_pos)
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
      $display("FAIL sched_frame: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Inputs change just after the edge and outputs are sampled 1 ns later
  task automatic next_cycle();
    @(posedge clk);
    #1;
    job_valid    = 1'b0;
    load_claim   = 1'b0;
    load_release = 1'b0;
    load_done    = 1'b0;
    abort_valid  = 1'b0;
    table_done   = 1'b0;
    zero_valid   = 1'b0;
    zero_all     = 1'b0;
    soft_done    = 1'b0;
    rec_ready    = 1'b0;
    readout_end  = 1'b0;
  endtask

  // Outputs settle 1 ns after the inputs change, before they are passed by value
  `define EXPECT_BIT(what, actual, expected) begin #1; expect_bit(what, actual, expected); end
  `define EXPECT_LIMIT(what, expected) begin #1; expect_limit(what, expected); end

  task automatic expect_bit(input string what, input logic actual, input logic expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("sched_frame: %s is %b, expected %b (cycle %0d)", what, actual, expected, cycles);
    end
  endtask

  task automatic expect_limit(input string what, input logic [SYMIDX_W:0] expected);
    checks++;
    if (load_limit !== expected) begin
      errors++;
      $error("sched_frame: %s, load_limit %0d, expected %0d (cycle %0d)", what, load_limit,
             expected, cycles);
    end
  endtask

  function automatic job_t make_job(input logic [SEQ_W-1:0] seq, input logic flagged);
    job_t value;
    value                  = '0;
    value.seq              = seq;
    value.info.valid       = 1'b1;
    value.info.field       = GF64;
    value.info.zsel        = Z32;
    value.info.mb          = 5'd4;
    value.info.nb          = 7'd12;
    value.nm               = 6'd16;
    value.iters            = 6'd8;
    value.flags.early_stop = 1'b1;
    value.flags.sym_out    = flagged;
    value.sym_k            = 6'd16;
    value.sym_addr         = 64'h0000_0040_0000_0000 + 64'(seq) * 64'h1_0000;
    return value;
  endfunction

  // Claim and fill the load half
  task automatic load(input bit claim_only = 1'b0);
    `EXPECT_BIT("load_free before a claim", load_free, 1'b1)
    load_claim = 1'b1;
    next_cycle();
    `EXPECT_BIT("load_free while loading", load_free, 1'b0)
    `EXPECT_BIT("load_free_idle while loading", load_free_idle, 1'b0)
    if (!claim_only) begin
      next_cycle();
      load_done = 1'b1;
      next_cycle();
    end
  endtask

  // Start a loaded job and decode it up to the drain
  task automatic start_frame(input job_t value);
    logic old_half;
    old_half  = half;
    job       = value;
    job_valid = 1'b1;
    `EXPECT_BIT("job_ready of a loaded half", job_ready, 1'b1)
    next_cycle();
    `EXPECT_BIT("half after a start", half, !old_half)
    `EXPECT_BIT("load_free after a start", load_free, 1'b1)
    table_done = 1'b1;
    next_cycle();
    zero_valid = 1'b1;
    zero_all   = 1'b1;
    next_cycle();
  endtask

  // Drain; a flagged frame must ask for the soft pass, an unflagged one not
  task automatic drain(input logic flagged);
    `EXPECT_BIT("soft_start at the drain", soft_start, flagged)
    next_cycle();
  endtask

  // Soft pass ends, with an abort in the same cycle when asked
  task automatic soft_end(input logic [SEQ_W-1:0] seq, input bit abort_with_done);
    repeat (3) begin
      `EXPECT_BIT("soft_abort without an abort", soft_abort, 1'b0)
      next_cycle();
    end
    soft_done = 1'b1;
    if (abort_with_done) begin
      abort_valid = 1'b1;
      abort_seq   = seq;
    end
    next_cycle();
  endtask

  task automatic take_record(input logic [SEQ_W-1:0] seq, input logic flagged, input logic aborted);
    `EXPECT_BIT("rec_valid", rec_valid, 1'b1)
    checks++;
    if (rec.seq !== seq || rec.sym_out !== flagged || rec.aborted !== aborted ||
        (flagged && (rec.sym_k !== 6'd16 ||
                     rec.sym_addr !== 64'h0000_0040_0000_0000 + 64'(seq) * 64'h1_0000))) begin
      errors++;
      $error("sched_frame: record seq %0d sym_out %b aborted %b k %0d, expected seq %0d %b %b",
             rec.seq, rec.sym_out, rec.aborted, rec.sym_k, seq, flagged, aborted);
    end
    rec_ready = 1'b1;
    next_cycle();
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  initial begin
    rst_n        = 1'b0;
    job          = '0;
    job_valid    = 1'b0;
    load_claim   = 1'b0;
    load_release = 1'b0;
    load_done    = 1'b0;
    abort_valid  = 1'b0;
    abort_seq    = '0;
    table_done   = 1'b0;
    zero_valid   = 1'b0;
    zero_all     = 1'b0;
    soft_done    = 1'b0;
    rec_ready    = 1'b0;
    readout_end  = 1'b0;
    sym_active   = 1'b0;
    sym_half     = 1'b0;
    sym_pos      = '0;
    errors       = 0;
    checks       = 0;
    cycles       = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    next_cycle();

    `EXPECT_BIT("half after reset", half, 1'b0)
    `EXPECT_BIT("load_free_idle after reset", load_free_idle, 1'b1)
    `EXPECT_LIMIT("after reset", LIMIT_OPEN)

    // A frame waits for a full load half
    load(1'b1);
    job       = make_job(8'd1, 1'b1);
    job_valid = 1'b1;
    `EXPECT_BIT("job_ready while loading", job_ready, 1'b0)
    next_cycle();
    load_done = 1'b1;
    next_cycle();

    // ------------------------------------------------------------------------
    // Frame 1, flagged, in half 1. Frame 2, flagged, in half 0.
    // ------------------------------------------------------------------------
    start_frame(make_job(8'd1, 1'b1));
    drain(1'b1);
    soft_end(8'd1, 1'b0);
    take_record(8'd1, 1'b1, 1'b0);
    `EXPECT_BIT("load_free_idle of a half without readout", load_free_idle, 1'b1)
    load();
    start_frame(make_job(8'd2, 1'b1));

    // Load half 1 waits for its readout, which has not begun
    `EXPECT_BIT("load_free on a half read out", load_free, 1'b1)
    `EXPECT_BIT("load_free_idle on a half read out", load_free_idle, 1'b0)
    `EXPECT_LIMIT("readout of half 1 not begun", '0)
    drain(1'b1);
    soft_end(8'd2, 1'b0);
    take_record(8'd2, 1'b1, 1'b0);

    // Frame 3 trails the readout of frame 1 and follows its position
    load(1'b1);
    sym_active = 1'b1;
    sym_half   = 1'b1;
    sym_pos    = 11'd40;
    next_cycle();
    next_cycle();
    `EXPECT_LIMIT("trailing the readout of half 1", 11'd40)

    // A short load completes before the readout ends and must wait for it
    load_done = 1'b1;
    next_cycle();
    job       = make_job(8'd3, 1'b0);
    job_valid = 1'b1;
    `EXPECT_BIT("job_ready with the readout still running", job_ready, 1'b0)
    next_cycle();
    sym_pos   = POS_DONE;
    job_valid = 1'b1;
    `EXPECT_BIT("job_ready with the readout still running", job_ready, 1'b0)
    next_cycle();

    sym_active  = 1'b0;
    readout_end = 1'b1;
    next_cycle();
    `EXPECT_LIMIT("after the readout of half 1", LIMIT_OPEN)
    start_frame(make_job(8'd3, 1'b0));

    // Stale position of half 1, while half 0 waits for the readout of frame 2
    `EXPECT_BIT("load_free_idle on half 0 read out", load_free_idle, 1'b0)
    `EXPECT_LIMIT("stale readout position of the other half", '0)

    // Claim of half 0 in the cycle its readout ends
    sym_active = 1'b1;
    sym_half   = 1'b0;
    sym_pos    = '0;
    next_cycle();
    sym_pos = 11'd17;
    next_cycle();
    next_cycle();
    `EXPECT_LIMIT("trailing the readout of half 0", 11'd17)
    sym_active  = 1'b0;
    sym_pos     = POS_DONE;
    readout_end = 1'b1;
    load_claim  = 1'b1;
    next_cycle();
    `EXPECT_BIT("load_free after a claim at readout end", load_free, 1'b0)
    `EXPECT_LIMIT("after a claim at readout end", LIMIT_OPEN)
    drain(1'b0);
    take_record(8'd3, 1'b0, 1'b0);
    load_done = 1'b1;
    next_cycle();

    // ------------------------------------------------------------------------
    // Frame 4, flagged, in half 0, aborted in the cycle of soft_done
    // ------------------------------------------------------------------------
    start_frame(make_job(8'd4, 1'b1));
    drain(1'b1);
    soft_end(8'd4, 1'b1);
    take_record(8'd4, 1'b1, 1'b1);

    // Frame 5, flagged, in half 1, aborted during its soft pass
    load();
    start_frame(make_job(8'd5, 1'b1));
    `EXPECT_BIT("load_free_idle of an aborted soft pass", load_free_idle, 1'b1)
    `EXPECT_LIMIT("half of an aborted soft pass", LIMIT_OPEN)
    drain(1'b1);
    next_cycle();
    abort_valid = 1'b1;
    abort_seq   = 8'd5;
    `EXPECT_BIT("soft_abort on an abort in the soft pass", soft_abort, 1'b1)
    next_cycle();
    soft_done = 1'b1;
    next_cycle();
    take_record(8'd5, 1'b1, 1'b1);

    // ------------------------------------------------------------------------
    // Frame 6, flagged, in half 0, then a release at its readout end
    // ------------------------------------------------------------------------
    load();
    start_frame(make_job(8'd6, 1'b1));
    `EXPECT_LIMIT("half 1 after an aborted soft pass", LIMIT_OPEN)
    drain(1'b1);
    soft_end(8'd6, 1'b0);
    take_record(8'd6, 1'b1, 1'b0);
    load();
    start_frame(make_job(8'd7, 1'b0));
    drain(1'b0);
    take_record(8'd7, 1'b0, 1'b0);

    // Load half 0 is claimed behind the readout, then released in the cycle
    // the readout ends
    load(1'b1);
    sym_active = 1'b1;
    sym_half   = 1'b0;
    sym_pos    = 11'd3;
    next_cycle();
    sym_active   = 1'b0;
    sym_pos      = POS_DONE;
    readout_end  = 1'b1;
    load_release = 1'b1;
    next_cycle();
    `EXPECT_BIT("load_free after a release at readout end", load_free, 1'b1)
    `EXPECT_BIT("load_free_idle after a release at readout end", load_free_idle, 1'b1)
    `EXPECT_LIMIT("after a release at readout end", LIMIT_OPEN)

    // The half takes a new load and a frame
    load();
    start_frame(make_job(8'd8, 1'b0));
    drain(1'b0);
    take_record(8'd8, 1'b0, 1'b0);

    repeat (4) next_cycle();
    if (errors == 0) begin
      $display("PASS sched_frame (%0d checks, %0d cycles)", checks, cycles);
    end else begin
      $display("FAIL sched_frame: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  `undef EXPECT_BIT
  `undef EXPECT_LIMIT

endmodule
