// ============================================================================
// tb_enc.sv : encoder against the model's codewords
// ============================================================================

module tb_enc;
  import bxb_pkg::*;
  import bxb_tb_code_pkg::*;
  import tb_enc_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam longint unsigned WATCHDOG_DEFAULT = 2_000_000;
  localparam logic [AXI_ADDR_W-1:0] INFO_BASE = 64'h0000_0010_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] WORD_BASE = 64'h0000_0020_0000_0000;
  localparam int unsigned DETAIL_MAX = 12;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;
  logic                    job_valid;
  logic                    job_ready;
  enc_job_t                job;
  logic                    job_aborted;
  logic                    abort_valid;
  logic        [SEQ_W-1:0] abort_seq;
  logic                    ct_req_valid;
  logic                    ct_req_ready;
  enc_ct_req_t             ct_req;
  logic                    ct_rsp_valid;
  enc_ct_rsp_t             ct_rsp;
  logic                    rd_cmd_valid;
  logic                    rd_cmd_ready;
  dma_cmd_t                rd_cmd;
  logic                    rd_data_valid;
  logic                    rd_data_ready;
  dma_rdata_t              rd_data;
  logic                    wr_cmd_valid;
  logic                    wr_cmd_ready;
  dma_cmd_t                wr_cmd;
  logic                    wr_data_valid;
  logic                    wr_data_ready;
  dma_wdata_t              wr_data;
  logic                    wr_rsp_valid;
  logic                    wr_rsp_ready;
  dma_wrsp_t               wr_rsp;
  logic                    result_valid;
  logic                    result_ready;
  enc_result_t             result;

  bxb_enc #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .job_aborted  (job_aborted),
      .abort_valid  (abort_valid),
      .abort_seq    (abort_seq),
      .ct_req_valid (ct_req_valid),
      .ct_req_ready (ct_req_ready),
      .ct_req       (ct_req),
      .ct_rsp_valid (ct_rsp_valid),
      .ct_rsp       (ct_rsp),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd       (rd_cmd),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd       (wr_cmd),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .wr_rsp       (wr_rsp),
      .result_valid (result_valid),
      .result_ready (result_ready),
      .result       (result)
  );

  // ==========================================================================
  // State of the run
  // ==========================================================================
  enc_code                     codes           [$];
  enc_frame                    frames          [$];
  enc_frame                    table_of        [bit            [4:0]];
  enc_frame                    in_flight       [$];
  enc_frame                    read_order      [$];
  enc_frame                    write_order     [$];
  enc_frame                    result_order    [$];
  int unsigned                 write_cmds;
  int unsigned                 all_cmds;
  int unsigned                 rsp_given;
  bit                          stray_word;
  int unsigned                 write_beat;
  int unsigned                 write_frame;
  int unsigned                 rsp_due         [$];
  bit                          rsp_err         [$];
  longint unsigned             ct_due          [$];
  enc_ct_rsp_t                 ct_answer       [$];
  longint unsigned             cycle;
  longint unsigned             watchdog;
  longint unsigned             last_beat_cycle [$];
  int unsigned                 errors;
  int unsigned                 details;
  int unsigned                 results_seen;
  bit                          fast;
  bit                          in_reset;
  bit                          rsp_taken;
  bit                          ct_hold;
  logic            [SEQ_W-1:0] abort_requests  [$];
  logic            [SEQ_W-1:0] last_result_seq;
  bit                          stall_writes;
  int unsigned                 jobs_accepted;
  int unsigned                 ct_requests;
  int unsigned                 results_due;
  bit                          started;
  bit                          abort_sent      [int unsigned];
  string                       vector_path;

  function automatic void fail(string what);
    errors++;
    if (details < DETAIL_MAX) $display("ERROR %0t %s", $time, what);
    details++;
  endfunction

  // Ready and valid rates of the models, percent
  function automatic bit chance(int unsigned percent);
    return fast || ($urandom_range(99) < percent);
  endfunction

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("FAIL tb_enc: watchdog after %0d cycles, %0d of %0d results", cycle, results_seen,
               frames.size());
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Port rules
  // ==========================================================================
  logic rst_q;

  always @(negedge clk) begin
    rst_q <= rst_n;
    if (started && (!rst_n || !rst_q)) begin
      if (job_ready !== 1'b0 || rd_data_ready !== 1'b0 || wr_rsp_ready !== 1'b0 ||
          ct_req_valid !== 1'b0 || rd_cmd_valid !== 1'b0 || wr_cmd_valid !== 1'b0 ||
          wr_data_valid !== 1'b0 || result_valid !== 1'b0) begin
        fail("port active in reset or in the cycle it is released");
      end
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        job_ready,
        ct_req_valid,
        rd_cmd_valid,
        rd_data_ready,
        wr_cmd_valid,
        wr_data_valid,
        wr_rsp_ready,
        result_valid
      }
  ))
  else fail("X on a handshake");

  a_rd_data_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rd_data_valid |-> rd_data_ready)
  else fail("rd_data_ready low with read data offered");

  a_ct_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ct_req_valid && !ct_req_ready |=> ct_req_valid && $stable(
      ct_req
  ))
  else fail("code-table request changed before ready");

  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid && $stable(
      rd_cmd
  ))
  else fail("read command changed before ready");

  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid && $stable(
      wr_cmd
  ))
  else fail("write command changed before ready");

  a_wr_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ))
  else fail("write beat changed before ready");

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid && !result_ready |=> result_valid && $stable(
      result
  ))
  else fail("result changed before ready");

  // ==========================================================================
  // Code table
  // ==========================================================================
  // Requests are checked against the jobs in flight and answered in order,
  // one to four cycles later (one in the rate phase)
  always @(posedge clk) begin
    if (!in_reset && ct_req_valid && ct_req_ready) ct_requests++;
    if (!in_reset && ct_req_valid && ct_req_ready) begin
      automatic bit [4:0] key = {ct_req.slot, ct_req.code};
      automatic bit owned = 0;
      foreach (in_flight[i]) begin
        if (in_flight[i].entry() == ct_req.code && in_flight[i].table_slot() == ct_req.slot)
          owned = 1;
      end
      if (!owned || !table_of.exists(key)) begin
        fail($sformatf(
             "code-table read of code %0d slot %0d, which no job in flight uses",
             ct_req.code,
             ct_req.slot
             ));
      end else if (ct_req.row >= table_of[key].code.mb) begin
        fail($sformatf(
             "code-table read of row %0d of a code with mb %0d", ct_req.row, table_of[key].code.mb
             ));
      end else begin
        automatic enc_ct_rsp_t answer;
        automatic enc_code code = table_of[key].code;
        answer.code   = code.info();
        answer.row    = code.row_info(32'(ct_req.row));
        answer.parity = code.parity;
        ct_answer.push_back(answer);
        ct_due.push_back(cycle + (fast ? 1 : $urandom_range(1, 4)));
      end
    end
  end

  initial begin
    ct_req_ready = 1'b0;
    ct_rsp_valid = 1'b0;
    ct_rsp       = '0;
    forever begin
      @(posedge clk);
      #1;
      ct_rsp_valid = 1'b0;
      ct_rsp       = '0;
      if (!in_reset && !ct_hold && ct_due.size() > 0 && ct_due[0] <= cycle) begin
        void'(ct_due.pop_front());
        ct_rsp_valid = 1'b1;
        ct_rsp       = ct_answer.pop_front();
      end
      ct_req_ready = !in_reset && chance(60);
    end
  end

  // ==========================================================================
  // Information reads
  // ==========================================================================
  enc_frame read_cmds[$];

  always @(posedge clk) begin
    if (!in_reset && rd_cmd_valid && rd_cmd_ready) begin
      if (read_order.size() == 0) begin
        fail("read command with no job waiting for its information");
      end else begin
        automatic enc_frame frame = read_order.pop_front();
        if (rd_cmd.addr != INFO_BASE + 64'(frame.id * 'h1000) ||
            32'(rd_cmd.beats) != frame.code.k() / 16) begin
          fail($sformatf("%s: read command %h, %0d beats", frame.name(), rd_cmd.addr, rd_cmd.beats
               ));
        end
        read_cmds.push_back(frame);
      end
    end
  end

  // Beats of the oldest command, with random gaps. An abort frame holds its
  // information until the abort has been sent, so the job is still reading.
  initial begin
    rd_cmd_ready  = 1'b0;
    rd_data_valid = 1'b0;
    rd_data       = '0;
    forever begin
      @(posedge clk);
      #1;
      rd_cmd_ready = !in_reset && chance(50);
      if (!in_reset && read_cmds.size() > 0 && !rd_data_valid) begin
        automatic enc_frame frame = read_cmds[0];
        if (frame.kind != KIND_ABORT || abort_sent.exists(frame.id)) begin
          automatic int unsigned beats = frame.code.k() / 16;
          for (int unsigned beat = 0; beat < beats && !in_reset; beat++) begin
            while (!chance(
                70
            ) && !in_reset) begin
              rd_data_valid = 1'b0;
              @(posedge clk);
              #1;
              rd_cmd_ready = !in_reset && chance(50);
            end
            rd_data_valid = 1'b1;
            for (int unsigned lane = 0; lane < 16; lane++) begin
              rd_data.data[8*lane+:8] = frame.info[16*beat+lane] |
                  (8'($urandom) & ~8'(frame.code.q - 1));
            end
            rd_data.last = (beat == beats - 1);
            rd_data.err  = (frame.kind == KIND_READ_ERROR && beat == frame.argument);
            @(posedge clk);
            #1;
            rd_cmd_ready = !in_reset && chance(50);
          end
          rd_data_valid = 1'b0;
          rd_data       = '0;
          if (!in_reset) void'(read_cmds.pop_front());
        end
      end
    end
  end

  // ==========================================================================
  // Aborts
  // ==========================================================================
  initial begin
    abort_valid = 1'b0;
    abort_seq   = '0;
    forever begin
      automatic enc_frame frame = null;
      @(posedge clk);
      #1;
      abort_valid = 1'b0;
      if (abort_requests.size() > 0) begin
        abort_valid = !in_reset;
        abort_seq   = abort_requests.pop_front();
        continue;
      end
      // now and then an abort of a job that has completed, which must change nothing
      if (!fast && results_seen > 8 && $urandom_range(299) == 0) begin
        abort_valid = !in_reset;
        abort_seq   = last_result_seq - SEQ_W'(4);
        continue;
      end
      foreach (read_cmds[i]) begin
        if (frame == null && read_cmds[i].kind == KIND_ABORT && !abort_sent.exists(read_cmds[i].id))
          frame = read_cmds[i];
      end
      if (frame != null) begin
        repeat (frame.argument) @(posedge clk);
        #1;
        abort_valid = !in_reset;
        abort_seq = SEQ_W'(frame.seq);
        abort_sent[frame.id] = 1;
      end
    end
  end

  // ==========================================================================
  // Codeword writes
  // ==========================================================================
  always @(posedge clk) begin
    if (!in_reset && wr_cmd_valid && wr_cmd_ready) all_cmds++;
    if (!in_reset && wr_cmd_valid && wr_cmd_ready) begin
      if (write_cmds >= write_order.size()) begin
        fail("write command with no codeword due");
      end else begin
        automatic enc_frame frame = write_order[write_cmds];
        if (wr_cmd.addr != WORD_BASE + 64'(frame.id * 'h1000) ||
            32'(wr_cmd.beats) != frame.code.n() / 16) begin
          fail($sformatf("%s: write command %h, %0d beats", frame.name(), wr_cmd.addr, wr_cmd.beats
               ));
        end
        write_cmds++;
      end
    end

    if (!in_reset && wr_rsp_valid && wr_rsp_ready) rsp_taken = 1'b1;

    if (!in_reset && wr_data_valid && wr_data_ready) begin
      if (write_frame >= write_order.size()) begin
        // answered all the same, so that the job can report its status
        if (!stray_word) fail($sformatf("codeword beats at %0d with no codeword due", cycle));
        stray_word = !wr_data.last;
        if (wr_data.last) begin
          rsp_due.push_back(32'(cycle) + 1);
          rsp_err.push_back(1'b0);
        end
      end else begin
        automatic enc_frame frame = write_order[write_frame];
        automatic int unsigned beats = frame.code.n() / 16;
        for (int unsigned lane = 0; lane < 16; lane++) begin
          automatic int unsigned index = 16 * write_beat + lane;
          if (wr_data.data[8*lane+:8] !== frame.expected[index]) begin
            if (frame.mismatches == 0) begin
              fail($sformatf(
                   "%s: symbol %0d is %h, model %h",
                   frame.name(),
                   index,
                   wr_data.data[8*lane+:8],
                   frame.expected[index]
                   ));
            end
            frame.mismatches++;
          end
        end
        if (wr_data.last !== (write_beat == beats - 1)) begin
          fail($sformatf(
               "%s: last %b on beat %0d of %0d", frame.name(), wr_data.last, write_beat, beats));
        end
        write_beat++;
        if (write_beat == beats) begin
          frame.beats_written = beats;
          last_beat_cycle.push_back(cycle);
          rsp_due.push_back(32'(cycle) + (fast ? 1 : $urandom_range(1, 30)));
          rsp_err.push_back(frame.kind == KIND_WRITE_ERROR);
          write_beat = 0;
          write_frame++;
        end
      end
    end
  end

  initial begin
    wr_cmd_ready  = 1'b0;
    wr_data_ready = 1'b0;
    wr_rsp_valid  = 1'b0;
    wr_rsp        = '0;
    forever begin
      @(posedge clk);
      #1;
      if (rsp_taken) begin
        wr_rsp_valid = 1'b0;
        rsp_taken    = 1'b0;
        rsp_given++;
        void'(rsp_due.pop_front());
        void'(rsp_err.pop_front());
      end
      // a response never comes before its command was taken
      if (!in_reset && !wr_rsp_valid && rsp_due.size() > 0 && rsp_due[0] <= cycle &&
          all_cmds > rsp_given) begin
        wr_rsp_valid = 1'b1;
        wr_rsp.err   = rsp_err[0];
      end
      wr_cmd_ready  = !in_reset && !stall_writes && chance(50);
      wr_data_ready = !in_reset && !stall_writes && chance(40);
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  initial begin
    result_ready = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      result_ready = !in_reset && chance(60);
    end
  end

  always @(posedge clk) begin
    if (!in_reset && result_valid && result_ready) begin
      results_seen++;
      last_result_seq = result.seq;
      if (result_order.size() == 0) begin
        fail($sformatf("result for seq %0d with no job in flight", result.seq));
      end else begin
        automatic enc_frame frame = result_order.pop_front();
        void'(in_flight.pop_front());
        if (result.seq != SEQ_W'(frame.seq)) begin
          fail($sformatf("%s: result seq %0d out of order", frame.name(), result.seq));
        end
        if (result.status != frame.status()) begin
          fail($sformatf("%s: status %0d, expected %0d", frame.name(), result.status, frame.status()
               ));
        end
        if (frame.writes() && frame.beats_written != frame.code.n() / 16) begin
          fail($sformatf("%s: result before its codeword was written", frame.name()));
        end
      end
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================
  function automatic bit slot_taken(enc_frame frame);
    foreach (in_flight[i]) begin
      if (in_flight[i].entry() == frame.entry() && in_flight[i].table_slot() == frame.table_slot() &&
          in_flight[i].code_index != frame.code_index)
        return 1;
    end
    return 0;
  endfunction

  // A table slot is rewritten only when no job in flight reads it. A job
  // offered with its abort reads nothing.
  task automatic submit(enc_frame frame, int unsigned seq, bit aborted = 0);
    while (slot_taken(
        frame
    )) begin
      @(posedge clk);
      #1;
    end
    frame.seq = seq;
    job_valid = 1'b1;
    job_aborted = aborted;
    job.seq = SEQ_W'(seq);
    job.code = frame.entry();
    job.slot = frame.table_slot();
    job.info = frame.code.info();
    job.info_addr = INFO_BASE + 64'(frame.id * 'h1000);
    job.cw_addr = WORD_BASE + 64'(frame.id * 'h1000);
    table_of[{frame.table_slot(), frame.entry()}] = frame;
    in_flight.push_back(frame);
    if (!aborted) read_order.push_back(frame);
    result_order.push_back(frame);
    results_due++;
    if (frame.writes()) write_order.push_back(frame);
    do @(posedge clk); while (!job_ready);
    jobs_accepted++;
    #1;
    job_valid   = 1'b0;
    job_aborted = 1'b0;
    job         = '0;
  endtask

  // Interval between the last beats of one group of rate frames, after the
  // first two
  function automatic void measure_rate(int unsigned first, enc_code code);
    int unsigned last = last_beat_cycle.size() - 1;
    real         interval;
    if (code == null) return;
    if (last_beat_cycle.size() < first + 5) begin
      fail("too few rate frames to measure the interval");
      return;
    end
    interval = real'(last_beat_cycle[last] - last_beat_cycle[first+2]) / real'(last - first - 2);
    $display("tb_enc: %0.1f cycles per codeword back to back, Z %0d, mb %0d, bound mb*Z = %0d",
             interval, code.z, code.mb, code.mb * code.z);
    if (interval > real'(code.mb * code.z)) begin
      fail($sformatf("codeword interval %0.1f above mb*Z = %0d", interval, code.mb * code.z));
    end
  endfunction

  // The job runs alone with its code-table answers held, so it is still in
  // pass 1 when the abort arrives after its last information beat
  task automatic abort_while_encoding(enc_frame frame, int unsigned seq);
    int unsigned waited = 0;
    while (result_order.size() > 0) @(posedge clk);
    #1;
    ct_hold = 1'b1;
    ct_requests = 0;
    submit(frame, seq);
    while ((read_order.size() > 0 || read_cmds.size() > 0 || ct_requests == 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (frame.argument) @(posedge clk);
    abort_requests.push_back(SEQ_W'(frame.seq));
    repeat (21) @(posedge clk);
    #1;
    ct_hold = 1'b0;
    while (result_order.size() > 0) @(posedge clk);
    #1;
  endtask

  // With every write held back no set is freed, so exactly ENC_SETS jobs are
  // taken and the next one waits
  task automatic fill_sets(ref int unsigned seq);
    int unsigned first = jobs_accepted;
    int unsigned base = seq;
    stall_writes = 1'b1;
    fork
      begin
        for (int unsigned i = 0; i <= ENC_SETS; i++)
        submit(frames[4*i].copy(1020 + i), (base + i) % 256);
      end
    join_none
    seq += ENC_SETS + 1;
    repeat (4000) @(posedge clk);
    if (jobs_accepted - first != ENC_SETS) begin
      fail($sformatf(
           "%0d jobs taken with every write held back, %0d sets", jobs_accepted - first, ENC_SETS));
    end
    #1;
    stall_writes = 1'b0;
    while (result_order.size() > 0 || jobs_accepted - first < ENC_SETS + 1) @(posedge clk);
    #1;
  endtask

  // With every write held back the sets fill, and the next job waits at the
  // port with its abort. It must start aborted without a read, and the job
  // behind it must read and encode as usual.
  task automatic abort_offered(ref int unsigned seq);
    int unsigned first = jobs_accepted;
    int unsigned base = seq;
    enc_frame    held = frames[0].copy(1030 + ENC_SETS);
    held.kind    = KIND_ABORT_ENCODING;
    stall_writes = 1'b1;
    fork
      begin
        for (int unsigned i = 0; i < ENC_SETS; i++)
        submit(frames[4*i].copy(1030 + i), (base + i) % 256);
        submit(held, (base + ENC_SETS) % 256, 1);
        submit(frames[4].copy(1031 + ENC_SETS), (base + ENC_SETS + 1) % 256);
      end
    join_none
    seq += ENC_SETS + 2;
    repeat (2000) @(posedge clk);
    #1;
    stall_writes = 1'b0;
    while (result_order.size() > 0 || jobs_accepted - first < ENC_SETS + 2) @(posedge clk);
    #1;
  endtask

  // Reset while three jobs run, then three more jobs. The jobs in flight are
  // dropped, and the port rules hold in reset and in the cycle after it.
  task automatic reset_in_traffic(ref int unsigned seq);
    int unsigned wait_cycles = $urandom_range(20, 150);
    for (int unsigned i = 0; i < 3; i++) begin
      submit(frames[4*i].copy(1000 + i), seq % 256);
      seq++;
    end
    repeat (wait_cycles) @(posedge clk);
    #1;
    in_reset = 1'b1;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    if (result_order.size() == 0) fail("no job in flight at the reset");
    $display("tb_enc: reset after %0d cycles with %0d jobs in flight", wait_cycles,
             result_order.size());
    results_due -= result_order.size();
    in_flight.delete();
    read_order.delete();
    result_order.delete();
    read_cmds.delete();
    ct_due.delete();
    ct_answer.delete();
    rsp_due.delete();
    rsp_err.delete();
    rsp_taken = 1'b0;
    while (write_order.size() > write_frame) void'(write_order.pop_back());
    write_cmds = write_frame;
    write_beat = 0;
    all_cmds   = 0;
    rsp_given  = 0;
    stray_word = 0;
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    in_reset = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      submit(frames[4*i+1].copy(1010 + i), seq % 256);
      seq++;
    end
    while (result_order.size() > 0) @(posedge clk);
    #1;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    vector_file  file;
    int unsigned code_count;
    int unsigned frame_count;
    int unsigned seq;
    int unsigned first_rate;
    int unsigned rate_groups;
    enc_code     rate_code;

    // Reset falls after time 0, so that the design sees an edge from any
    // initial state
    cycle       = 0;
    rst_n       = 1'b1;
    in_reset    = 1'b1;
    job_valid   = 1'b0;
    job_aborted = 1'b0;
    job         = '0;
    #2;
    rst_n   = 1'b0;
    started = 1'b1;
    if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "build/enc/vectors/enc.vec";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;

    // vectors
    file = new(vector_path);
    if (!file.read_header(code_count, frame_count)) begin
      $display("FAIL tb_enc: cannot read %s or wrong format version", vector_path);
      $fatal(1, "vectors");
    end
    for (int unsigned i = 0; i < code_count; i++) begin
      automatic enc_code code = new();
      code.read(file);
      codes.push_back(code);
    end
    for (int unsigned i = 0; i < frame_count; i++) begin
      automatic enc_frame frame = new();
      frame.id = i;
      frame.read(file, codes);
      frames.push_back(frame);
    end
    if (file.broken || frames.size() == 0) begin
      $display("FAIL tb_enc: %s ends early", vector_path);
      $fatal(1, "vectors");
    end
    $display("tb_enc: %0d codes, %0d frames from %s", codes.size(), frames.size(), vector_path);

    // the model's solve constants against the rules of the specification
    foreach (codes[i]) begin
      enc_solve_t constants;
      if (!codes[i].spec_solve(constants)) begin
        fail($sformatf("code %0d: not encodable by the rules of the specification", i));
      end else if (constants != codes[i].parity) begin
        fail($sformatf(
             "code %0d: solve constants %p, the model gives %p", i, constants, codes[i].parity));
      end
    end

    // reset
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    in_reset = 1'b0;

    // frames with back-pressure everywhere
    seq = 200;
    foreach (frames[i]) begin
      if (frames[i].kind == KIND_RATE) continue;
      repeat ($urandom_range(0, 3)) @(posedge clk);
      #1;
      if (frames[i].kind == KIND_ABORT_ENCODING) abort_while_encoding(frames[i], seq % 256);
      else submit(frames[i], seq % 256);
      seq++;
    end
    while (result_order.size() > 0) @(posedge clk);
    #1;
    fill_sets(seq);
    abort_offered(seq);
    reset_in_traffic(seq);

    // back to back without back-pressure, one group of frames per code
    @(posedge clk);
    #1;
    fast = 1;
    foreach (frames[i]) begin
      if (frames[i].kind != KIND_RATE) continue;
      if (rate_groups == 0 || frames[i].code_index != frames[i-1].code_index ||
          frames[i-1].kind != KIND_RATE) begin
        while (result_order.size() > 0) @(posedge clk);
        #1;
        measure_rate(first_rate, rate_code);
        first_rate = last_beat_cycle.size();
        rate_code  = frames[i].code;
        rate_groups++;
      end
      submit(frames[i], seq % 256);
      seq++;
    end
    while (result_order.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    measure_rate(first_rate, rate_code);
    if (rate_groups == 0) fail("no rate frames");

    // every codeword the model wrote must satisfy its own code too
    foreach (frames[i]) begin
      if (frames[i].code.syndrome_weight(frames[i].expected) != 0) begin
        fail($sformatf("%s: model codeword fails its checks", frames[i].name()));
      end
    end
    if (write_frame != write_order.size() || write_cmds != write_order.size()) begin
      fail($sformatf(
           "%0d codewords and %0d commands written, %0d due",
           write_frame,
           write_cmds,
           write_order.size()
           ));
    end
    if (results_seen != results_due) begin
      fail($sformatf("%0d results for %0d jobs", results_seen, results_due));
    end

    if (errors == 0) begin
      $display("PASS tb_enc: %0d codewords compared", write_frame);
    end else begin
      $display("FAIL tb_enc: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
