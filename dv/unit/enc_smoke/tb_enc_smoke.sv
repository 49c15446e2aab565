// ============================================================================
// tb_enc_smoke.sv : encoder smoke run, codewords checked against H
// ============================================================================

module tb_enc_smoke;

  import bxb_pkg::*;
  import bxb_tb_code_pkg::*;
  import tb_enc_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned CYCLES_MAX = 200000;
  localparam longint unsigned INFO_BASE = 64'h0001_0000;
  localparam longint unsigned CW_BASE = 64'h0100_0000;
  localparam longint unsigned JOB_STRIDE = 64'h1000;

  // ==========================================================================
  // Clock, reset and run settings
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   jobs;
  int   stall_pct;
  int   fault_pct;
  int   cycle;
  int   errors;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Code, read from a code file of the project, and its solve constants by
  // the rules of the interface specification
  // ==========================================================================
  enc_code                 code;
  enc_solve_t              parity;

  // ==========================================================================
  // DUT
  // ==========================================================================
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

  // Aborts reach these jobs only after the take
  assign job_aborted = 1'b0;

  // ==========================================================================
  // Memory, code table and DMA models
  // ==========================================================================
  logic [7:0] mem           [longint unsigned];

  // Faults planned per job: a read error on one beat, a write error, an abort
  bit         job_read_err  [int];
  int         job_err_beat  [int];
  bit         job_write_err [int];
  int         job_abort_in  [int];
  bit         job_abort_sent[int];

  function automatic bit stall();
    return ($urandom_range(0, 99) < stall_pct);
  endfunction

  // Code table, responses one to three cycles after the request, in order
  enc_ct_rsp_t ct_queue[$];
  int          ct_due  [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ct_queue.delete();
      ct_due.delete();
      ct_rsp_valid <= 1'b0;
    end else begin
      ct_rsp_valid <= 1'b0;
      if (ct_queue.size() != 0 && ct_due[0] <= cycle) begin
        ct_rsp_valid <= 1'b1;
        ct_rsp <= ct_queue.pop_front();
        void'(ct_due.pop_front());
      end
      if (ct_req_valid && ct_req_ready) begin
        enc_ct_rsp_t rsp;
        rsp.code = code.info();
        rsp.row = code.row_info(int'(ct_req.row));
        rsp.parity = parity;
        ct_queue.push_back(rsp);
        ct_due.push_back(cycle + $urandom_range(0, 2));
      end
      ct_req_ready <= !stall();
    end
  end

  // Read client, beats in command order with random gaps
  dma_cmd_t rd_cmds [$];
  int       rd_beat;
  int       rd_job;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmds.delete();
      rd_beat <= 0;
      rd_job <= 0;
      rd_data_valid <= 1'b0;
      rd_cmd_ready <= 1'b0;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) rd_cmds.push_back(rd_cmd);
      rd_cmd_ready <= !stall();
      if (rd_data_valid && rd_data_ready) begin
        rd_data_valid <= 1'b0;
      end
      if ((!rd_data_valid || rd_data_ready) && rd_cmds.size() != 0 && !stall()) begin
        int beat;
        beat = rd_beat;
        rd_data_valid <= 1'b1;
        rd_data.err   <= job_read_err[rd_job] && (beat == job_err_beat[rd_job]);
        rd_data.last  <= (beat == int'(rd_cmds[0].beats) - 1);
        for (int i = 0; i < 16; i++) begin
          longint unsigned addr;
          addr = rd_cmds[0].addr + 64'(16 * beat + i);
          rd_data.data[8*i+:8] <= mem.exists(addr) ? mem[addr] : 8'hA5;
        end
        if (beat == int'(rd_cmds[0].beats) - 1) begin
          void'(rd_cmds.pop_front());
          rd_beat <= 0;
          rd_job  <= rd_job + 1;
        end else begin
          rd_beat <= beat + 1;
        end
      end
    end
  end

  // Write client, every command answered after its last beat
  dma_cmd_t wr_cmds   [$];
  int       wr_beat;
  int       wr_rsp_due[$];
  int       wr_rsp_job[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_cmds.delete();
      wr_rsp_due.delete();
      wr_rsp_job.delete();
      wr_beat <= 0;
      wr_cmd_ready <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) wr_cmds.push_back(wr_cmd);
      wr_cmd_ready <= !stall();
      if (wr_data_valid && wr_data_ready) begin
        if (wr_cmds.size() == 0) begin
          $error("tb_enc_smoke: write beat without a command");
          errors++;
        end else begin
          for (int i = 0; i < 16; i++) begin
            mem[wr_cmds[0].addr+64'(16*wr_beat+i)] = wr_data.data[8*i+:8];
          end
          if (wr_data.last != (wr_beat == int'(wr_cmds[0].beats) - 1)) begin
            $error("tb_enc_smoke: last flag on beat %0d", wr_beat);
            errors++;
          end
          if (wr_beat == int'(wr_cmds[0].beats) - 1) begin
            wr_rsp_due.push_back(cycle + $urandom_range(2, 20));
            wr_rsp_job.push_back(int'((wr_cmds[0].addr - CW_BASE) / JOB_STRIDE));
            void'(wr_cmds.pop_front());
            wr_beat <= 0;
          end else begin
            wr_beat <= wr_beat + 1;
          end
        end
      end
      // Data is taken only for a command already accepted, as the DMA does
      wr_data_ready <= !stall() && (wr_cmds.size() != 0);
      if (wr_rsp_valid && wr_rsp_ready) begin
        wr_rsp_valid <= 1'b0;
        void'(wr_rsp_due.pop_front());
        void'(wr_rsp_job.pop_front());
      end else if (!wr_rsp_valid && wr_rsp_due.size() != 0 && wr_rsp_due[0] <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp.err   <= job_write_err[wr_rsp_job[0]];
      end
    end
  end

  // ==========================================================================
  // Jobs and checks
  // ==========================================================================
  int sent;
  int done;
  int aborts_seen;
  int accept_cycle[int];

  // Aborts, one pulse per planned job, some time after it was accepted
  always @(posedge clk) begin
    abort_valid <= 1'b0;
    if (rst_n) begin
      for (int j = done; j < sent; j++) begin
        if (job_abort_in[j] >= 0 && !job_abort_sent[j] && cycle >= accept_cycle[j] + job_abort_in[j]) begin
          abort_valid <= 1'b1;
          abort_seq   <= SEQ_W'(j);
          job_abort_sent[j] = 1'b1;
          break;
        end
      end
    end
  end
  int first_done_cycle;
  int last_done_cycle;

  function automatic int cw_symbol(input int job_index, input int n);
    return int'(mem[CW_BASE+JOB_STRIDE*longint'(job_index)+longint'(n)]);
  endfunction

  function automatic bit untouched(input int job_index);
    for (int n = 0; n < int'(code.n()); n++) begin
      if (mem.exists(CW_BASE + JOB_STRIDE * longint'(job_index) + longint'(n))) return 0;
    end
    return 1;
  endfunction

  task automatic check_codeword(input int job_index);
    logic [7:0] word[];
    int mask;
    int weight;
    mask = int'(code.q) - 1;
    word = new[code.n()];
    foreach (word[n]) word[n] = 8'(cw_symbol(job_index, n));
    foreach (word[n]) begin
      if (int'(word[n]) > mask) begin
        $error("tb_enc_smoke: job %0d symbol %0d has bits above m", job_index, n);
        errors++;
        return;
      end
    end
    for (int n = 0; n < int'(code.k()); n++) begin
      if (int'(word[n]) != (int'(mem[INFO_BASE+JOB_STRIDE*longint'(job_index)+longint'(n)]) & mask)) begin
        $error("tb_enc_smoke: job %0d information symbol %0d changed", job_index, n);
        errors++;
        return;
      end
    end
    weight = code.syndrome_weight(word);
    if (weight != 0) begin
      $error("tb_enc_smoke: job %0d fails %0d checks", job_index, weight);
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      result_ready <= !stall();
      if (result_valid && result_ready) begin
        status_e expected;
        expected = job_read_err[done] ? ST_BUS_ERR : job_write_err[done] ? ST_BUS_ERR : ST_OK;
        // An abort that came after the output stage took the job is ignored
        if (job_abort_sent[done] && result.status == ST_ABORTED) expected = ST_ABORTED;
        if (int'(result.seq) != done % 256 || result.status != expected) begin
          $error("tb_enc_smoke: result seq %0d status %0d, expected seq %0d status %0d",
                 result.seq, result.status, done, expected);
          errors++;
        end else if (expected == ST_ABORTED || job_read_err[done]) begin
          if (!untouched(done)) begin
            $error("tb_enc_smoke: job %0d wrote a codeword with status %0d", done, expected);
            errors++;
          end
          if (expected == ST_ABORTED) aborts_seen++;
        end else begin
          check_codeword(done);
        end
        if (done == 0) first_done_cycle = cycle;
        last_done_cycle = cycle;
        done++;
      end
    end else begin
      result_ready <= 1'b0;
    end
  end

  initial begin
    string path;
    // Start high so that reset has an edge from any initial state
    rst_n = 1'b1;
    if (!$value$plusargs("code=%s", path)) path = "dv/tests/cases/ref_gf64_n384.code";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 12;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("faults=%d", fault_pct)) fault_pct = 0;
    code = new();
    if (!code.read_code_file(path)) $fatal(1, "tb_enc_smoke: cannot read %s", path);
    code.encodable = code.spec_solve(parity);
    if (!code.encodable) $fatal(1, "tb_enc_smoke: %s is not encodable", path);
    errors = 0;
    cycle  = 0;
    sent   = 0;
    done   = 0;
    #0.5 rst_n = 1'b0;
    job_valid = 1'b0;
    aborts_seen = 0;
    job = '0;
    for (int j = 0; j < jobs; j++) begin
      job_read_err[j]   = ($urandom_range(0, 99) < fault_pct);
      job_err_beat[j]   = $urandom_range(0, code.k() / 16 - 1);
      job_write_err[j]  = ($urandom_range(0, 99) < fault_pct);
      job_abort_in[j]   = ($urandom_range(0, 99) < fault_pct) ? $urandom_range(0, 150) : -1;
      job_abort_sent[j] = 1'b0;
      for (int n = 0; n < int'(code.k()); n++) begin
        mem[INFO_BASE+JOB_STRIDE*longint'(j)+longint'(n)] = 8'($urandom_range(0, 255));
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (sent < jobs) begin
      @(posedge clk);
      if (job_valid && job_ready) begin
        accept_cycle[sent] = cycle;
        sent++;
      end
      if (sent < jobs) begin
        job_valid <= 1'b1;
        job.seq <= SEQ_W'(sent);
        job.info <= code.info();
        job.info_addr <= INFO_BASE + JOB_STRIDE * longint'(sent);
        job.cw_addr <= CW_BASE + JOB_STRIDE * longint'(sent);
      end else begin
        job_valid <= 1'b0;
      end
    end
    while (done < jobs && cycle < CYCLES_MAX) @(posedge clk);
    if (done < jobs) begin
      $error("tb_enc_smoke: %0d of %0d jobs done", done, jobs);
      errors++;
    end
    $display("tb_enc_smoke: %0d codewords, %0d cycles from first to last result, %0d aborted",
             done, last_done_cycle - first_done_cycle, aborts_seen);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
