// ============================================================================
// tb_ratemat.sv : rate matcher testbench with a reference of its own
// ============================================================================

module tb_ratemat;

  import bxb_pkg::*;

  localparam int unsigned CYCLES_MAX = 400000;
  localparam int unsigned LANES = AXI_DATA_W / 8;

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // Test settings of one job; the reference values follow from them
  typedef struct {
    int unsigned seq;
    field_e      field;
    zsel_e       zsel;
    int unsigned nb;
    int unsigned mb;
    int unsigned punct_start;
    int unsigned punct_len;
    int unsigned short_start;
    int unsigned short_len;
    bit          harq_in;
    bit          harq_out;
    int          llr_err_beat;
    int          soft_err_beat;
    bit          write_err;
    int          abort_at;
    addr_t       llr_addr;
    addr_t       soft_in_addr;
    addr_t       soft_out_addr;
  } plan_t;

  typedef struct {
    int unsigned seq;
    int unsigned index;
    chan_t       chan;
  } sym_expect_t;

  // One DMA transfer the testbench expects, in job order
  typedef struct {
    int unsigned seq;
    addr_t       addr;
    int unsigned beats;
    int          err_beat;
    bit          write_err;
  } xfer_t;

  typedef struct {
    int unsigned seq;
    bit          read_err;
    bit          aborted;
    bit          harq_out;
    bit          write_err;
    addr_t       soft_out_addr;
    int unsigned soft_bytes;
  } result_t;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                      clk;
  logic                      rst_n;
  logic                      job_valid;
  logic                      job_ready;
  job_t                      job;
  logic                      job_abort;
  logic                      llr_cmd_valid;
  logic                      llr_cmd_ready;
  dma_cmd_t                  llr_cmd;
  logic                      llr_data_valid;
  logic                      llr_data_ready;
  dma_rdata_t                llr_data;
  logic                      soft_in_cmd_valid;
  logic                      soft_in_cmd_ready;
  dma_cmd_t                  soft_in_cmd;
  logic                      soft_in_data_valid;
  logic                      soft_in_data_ready;
  dma_rdata_t                soft_in_data;
  logic                      soft_out_cmd_valid;
  logic                      soft_out_cmd_ready;
  dma_cmd_t                  soft_out_cmd;
  logic                      soft_out_data_valid;
  logic                      soft_out_data_ready;
  dma_wdata_t                soft_out_data;
  logic                      soft_out_rsp_valid;
  logic                      soft_out_rsp_ready;
  dma_wrsp_t                 soft_out_rsp;
  logic                      dma_abort;
  logic                      llr_drained;
  logic                      soft_in_drained;
  logic                      soft_out_drained;
  logic                      sym_valid;
  logic                      sym_ready;
  logic       [SYMIDX_W-1:0] sym_index;
  chan_t                     sym_chan;
  logic                      done_valid;
  logic                      done_ready;
  logic       [   SEQ_W-1:0] done_seq;
  logic                      done_read_err;
  logic                      done_aborted;
  logic                      soft_valid;
  logic                      soft_ready;
  logic       [   SEQ_W-1:0] soft_seq;
  logic                      soft_written_full;
  logic                      soft_write_err;

  bxb_ratemat dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job                (job),
      .job_abort          (job_abort),
      .llr_cmd_valid      (llr_cmd_valid),
      .llr_cmd_ready      (llr_cmd_ready),
      .llr_cmd            (llr_cmd),
      .llr_data_valid     (llr_data_valid),
      .llr_data_ready     (llr_data_ready),
      .llr_data           (llr_data),
      .soft_in_cmd_valid  (soft_in_cmd_valid),
      .soft_in_cmd_ready  (soft_in_cmd_ready),
      .soft_in_cmd        (soft_in_cmd),
      .soft_in_data_valid (soft_in_data_valid),
      .soft_in_data_ready (soft_in_data_ready),
      .soft_in_data       (soft_in_data),
      .soft_out_cmd_valid (soft_out_cmd_valid),
      .soft_out_cmd_ready (soft_out_cmd_ready),
      .soft_out_cmd       (soft_out_cmd),
      .soft_out_data_valid(soft_out_data_valid),
      .soft_out_data_ready(soft_out_data_ready),
      .soft_out_data      (soft_out_data),
      .soft_out_rsp_valid (soft_out_rsp_valid),
      .soft_out_rsp_ready (soft_out_rsp_ready),
      .soft_out_rsp       (soft_out_rsp),
      .dma_abort          (dma_abort),
      .llr_drained        (llr_drained),
      .soft_in_drained    (soft_in_drained),
      .soft_out_drained   (soft_out_drained),
      .sym_valid          (sym_valid),
      .sym_ready          (sym_ready),
      .sym_index          (sym_index),
      .sym_chan           (sym_chan),
      .done_valid         (done_valid),
      .done_ready         (done_ready),
      .done_seq           (done_seq),
      .done_read_err      (done_read_err),
      .done_aborted       (done_aborted),
      .soft_valid         (soft_valid),
      .soft_ready         (soft_ready),
      .soft_seq           (soft_seq),
      .soft_written_full  (soft_written_full),
      .soft_write_err     (soft_write_err)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int unsigned        errors;
  int unsigned        cycle;
  logic        [31:0] rng;

  // Backpressure and gaps, percent
  int unsigned        data_pct;
  int unsigned        cmd_pct;
  int unsigned        sym_pct;
  int unsigned        out_pct;
  int unsigned        result_pct;

  // Host memory, one byte per address
  logic        [ 7:0] memory            [addr_t];
  logic        [ 7:0] expect_soft       [addr_t];

  plan_t              plans             [     $];
  xfer_t              llr_xfers         [     $];
  xfer_t              soft_in_xfers     [     $];
  xfer_t              soft_out_xfers    [     $];
  sym_expect_t        sym_expect        [     $];
  result_t            done_expect       [     $];
  result_t            soft_expect       [     $];

  // Stream state of the DMA stand-ins
  bit                 llr_active;
  xfer_t              llr_now;
  int unsigned        llr_beat;
  bit                 soft_in_active;
  xfer_t              soft_in_now;
  int unsigned        soft_in_beat;
  bit                 soft_out_active;
  xfer_t              soft_out_now;
  int unsigned        soft_out_beat;
  bit                 rsp_queue         [     $];
  int unsigned        rsp_delay;
  int unsigned        rsp_delay_max;
  int unsigned        drain_delay;
  int unsigned        abort_seq;
  bit                 abort_armed;
  int                 abort_after;
  int unsigned        abort_count;

  // Measurements
  int unsigned        jobs_done;
  int unsigned        symbols_seen;
  int unsigned        first_sym_cycle;
  int unsigned        last_sym_cycle;
  int unsigned        read_errors_seen;
  int unsigned        write_errors_seen;
  int unsigned        saturations;
  int unsigned        forced_seen;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic fail(input string what);
    errors++;
    $error("ratemat: %s", what);
  endtask

  function automatic logic [31:0] next_random();
    logic [31:0] value;
    value = rng;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    rng = value;
    return value;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + (next_random() % (high - low + 1));
  endfunction

  // Bytes never written read as a fixed function of the address
  function automatic logic [7:0] read_byte(addr_t addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return 8'(addr[7:0] * 8'd37 + addr[15:8]);
  endfunction

  function automatic int unsigned field_m(field_e field);
    case (field)
      GF16:    return 4;
      GF64:    return 6;
      default: return 8;
    endcase
  endfunction

  // ==========================================================================
  // Reference, from the fixed-point algorithm section 2
  // ==========================================================================
  function automatic int llr_value(logic [5:0] raw);
    int value;
    value = int'($signed(raw));
    return (value == -32) ? -31 : value;
  endfunction

  function automatic int sat127(int value);
    return (value > 127) ? 127 : ((value < -127) ? -127 : value);
  endfunction

  function automatic void plan_job(ref plan_t plan);
    int unsigned m;
    int unsigned z;
    int unsigned n;
    int unsigned llr_len;
    int unsigned llr_byte;
    m = field_m(plan.field);
    z = 16 * (int'(plan.zsel) + 1);
    n = plan.nb * z;
    llr_byte = 0;
    llr_len = (n - plan.punct_len - plan.short_len) * m;

    // Input buffers: LLR bits [7:6] and the pad past the end are noise
    for (int unsigned index = 0; index < llr_len + LANES; index++) begin
      logic [7:0] raw;
      raw = 8'(next_random());
      if (chance(6)) begin
        raw[5:0] = 6'b10_0000;
      end
      memory[plan.llr_addr+addr_t'(index)] = raw;
    end
    if (plan.harq_in) begin
      for (int unsigned index = 0; index < n * m; index++) begin
        logic [7:0] value;
        value = 8'(next_random());
        if (chance(15)) begin
          value = chance(50) ? 8'h80 : 8'h7F;
        end else if (chance(15)) begin
          value = chance(50) ? 8'h90 : 8'h70;
        end
        memory[plan.soft_in_addr+addr_t'(index)] = value;
      end
    end

    // Channel record and combined value of every symbol
    for (int unsigned symbol = 0; symbol < n; symbol++) begin
      sym_expect_t entry;
      bit          punctured;
      bit          shortened;
      punctured = (symbol >= plan.punct_start) && (symbol < plan.punct_start + plan.punct_len);
      shortened = (symbol >= plan.short_start) && (symbol < plan.short_start + plan.short_len);
      entry.seq = plan.seq;
      entry.index = symbol;
      entry.chan = '0;
      entry.chan.forced = shortened;
      for (int unsigned bit_index = 0; bit_index < m; bit_index++) begin
        int          llr;
        int          stored;
        int          combined;
        int          decided;
        addr_t       where;
        int unsigned offset;
        offset = symbol * m + bit_index;
        where = addr_t'(offset);
        llr = 0;
        if (!punctured && !shortened) begin
          llr = llr_value(memory[plan.llr_addr+addr_t'(llr_byte)][5:0]);
          llr_byte++;
        end
        stored   = plan.harq_in ? int'($signed(memory[plan.soft_in_addr+where])) : 0;
        combined = sat127(stored + llr);
        if (combined != stored + llr) begin
          saturations++;
        end
        decided = plan.harq_in ? combined : llr;
        if (plan.harq_out) begin
          expect_soft[plan.soft_out_addr+where] = 8'(combined);
        end
        if (shortened) begin
          entry.chan.mag[bit_index] = 5'd31;
        end else begin
          entry.chan.hard[bit_index] = (decided < 0);
          entry.chan.mag[bit_index] = 5'((decided < 0 ? -decided : decided) > 31 ? 31 :
                                         (decided < 0 ? -decided : decided));
        end
      end
      sym_expect.push_back(entry);
    end
  endfunction

  function automatic job_t make_job(plan_t plan);
    job_t value;
    value                = '0;
    value.seq            = SEQ_W'(plan.seq);
    value.info.valid     = 1'b1;
    value.info.field     = plan.field;
    value.info.zsel      = plan.zsel;
    value.info.mb        = 5'(plan.mb);
    value.info.nb        = 7'(plan.nb);
    value.nm             = 6'd16;
    value.iters          = 6'd10;
    value.flags.harq_in  = plan.harq_in;
    value.flags.harq_out = plan.harq_out;
    value.llr_addr       = plan.llr_addr;
    value.soft_in_addr   = plan.soft_in_addr;
    value.soft_out_addr  = plan.soft_out_addr;
    value.dec_addr       = 64'hdead_0000;
    value.punct_start    = SYMIDX_W'(plan.punct_start);
    value.punct_len      = SYMIDX_W'(plan.punct_len);
    value.short_start    = SYMIDX_W'(plan.short_start);
    value.short_len      = SYMIDX_W'(plan.short_len);
    return value;
  endfunction

  // Expected commands and results, queued when the job is handed over
  function automatic void expect_job(plan_t plan);
    int unsigned m;
    int unsigned n;
    int unsigned llr_len;
    xfer_t       xfer;
    result_t     result;
    m = field_m(plan.field);
    n = plan.nb * 16 * (int'(plan.zsel) + 1);
    llr_len = (n - plan.punct_len - plan.short_len) * m;
    xfer.seq = plan.seq;
    xfer.write_err = plan.write_err;
    if (llr_len != 0) begin
      xfer.addr = plan.llr_addr;
      xfer.beats = (llr_len + LANES - 1) / LANES;
      xfer.err_beat = plan.llr_err_beat;
      llr_xfers.push_back(xfer);
    end
    if (plan.harq_in) begin
      xfer.addr = plan.soft_in_addr;
      xfer.beats = n * m / LANES;
      xfer.err_beat = plan.soft_err_beat;
      soft_in_xfers.push_back(xfer);
    end
    if (plan.harq_out) begin
      xfer.addr = plan.soft_out_addr;
      xfer.beats = n * m / LANES;
      xfer.err_beat = -1;
      soft_out_xfers.push_back(xfer);
    end
    result.seq = plan.seq;
    result.aborted = (plan.abort_at >= 0);
    result.read_err = !result.aborted && (plan.llr_err_beat >= 0 || plan.soft_err_beat >= 0);
    result.harq_out = plan.harq_out;
    result.write_err = plan.harq_out && plan.write_err && !result.aborted;
    result.soft_out_addr = plan.soft_out_addr;
    result.soft_bytes = n * m;
    done_expect.push_back(result);
    soft_expect.push_back(result);
  endfunction

  function automatic plan_t new_plan(field_e field, zsel_e zsel, int unsigned nb, int unsigned mb);
    plan_t       plan;
    int unsigned base;
    base               = plans.size();
    plan.seq           = base % 256;
    plan.field         = field;
    plan.zsel          = zsel;
    plan.nb            = nb;
    plan.mb            = mb;
    plan.punct_start   = 0;
    plan.punct_len     = 0;
    plan.short_start   = 0;
    plan.short_len     = 0;
    plan.harq_in       = 1'b0;
    plan.harq_out      = 1'b0;
    plan.llr_err_beat  = -1;
    plan.soft_err_beat = -1;
    plan.write_err     = 1'b0;
    plan.abort_at      = -1;
    plan.llr_addr      = 64'h0001_0000_0000 + (addr_t'(base) << 16);
    plan.soft_in_addr  = 64'h0002_0000_0000 + (addr_t'(base) << 16);
    plan.soft_out_addr = 64'h0003_0000_0000 + (addr_t'(base) << 16);
    return plan;
  endfunction

  // Random ranges that follow the descriptor rules
  function automatic void random_ranges(ref plan_t plan);
    int unsigned z;
    int unsigned n;
    int unsigned k;
    z = 16 * (int'(plan.zsel) + 1);
    n = plan.nb * z;
    k = n - plan.mb * z;
    if (chance(70)) begin
      plan.short_len   = pick(1, k / 2);
      plan.short_start = pick(0, k - plan.short_len);
    end
    if (chance(70)) begin
      int unsigned low;
      low = plan.short_start + plan.short_len;
      if (plan.short_len == 0) begin
        low = 0;
      end
      if (low + 1 < n) begin
        plan.punct_len   = pick(1, (n - low) / 3 + 1);
        plan.punct_start = pick(low, n - plan.punct_len);
      end
    end
    plan.harq_in  = chance(60);
    plan.harq_out = chance(60);
  endfunction

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES_MAX) begin
      $display("FAIL ratemat: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Job driver
  // ==========================================================================
  int unsigned job_next;

  // An armed job is aborted once enough of its symbols have been taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_abort <= 1'b0;
    end else begin
      job_abort <= 1'b0;
      if (sym_valid && sym_ready && abort_armed) begin
        abort_count++;
      end
      if (abort_armed && abort_count >= 32'(abort_after)) begin
        job_abort <= 1'b1;
        abort_armed = 1'b0;
      end
      if (job_valid && job_ready) begin
        expect_job(plans[job_next-1]);
        abort_seq   = plans[job_next-1].seq;
        abort_armed = (plans[job_next-1].abort_at >= 0);
        abort_after = plans[job_next-1].abort_at;
        abort_count = 0;
        job_valid <= 1'b0;
      end
      if ((!job_valid || job_ready) && job_next < plans.size() && chance(cmd_pct)) begin
        job       <= make_job(plans[job_next]);
        job_valid <= 1'b1;
        job_next++;
      end
    end
  end

  // ==========================================================================
  // DMA stand-ins
  // ==========================================================================
  function automatic dma_rdata_t read_beat(xfer_t xfer, int unsigned beat);
    dma_rdata_t value;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      int unsigned offset;
      offset = beat * LANES + lane;
      value.data[lane*8+:8] = read_byte(xfer.addr + addr_t'(offset));
    end
    value.last = (beat + 1 == xfer.beats);
    value.err  = (int'(beat) == xfer.err_beat);
    return value;
  endfunction

  task automatic check_cmd(input string name, ref xfer_t queue[$], input dma_cmd_t command,
                           output xfer_t xfer, output bit found);
    found = 1'b0;
    if (queue.size() == 0) begin
      fail($sformatf("%s command with none expected", name));
      return;
    end
    xfer  = queue.pop_front();
    found = 1'b1;
    if (command.addr !== xfer.addr || 32'(command.beats) != xfer.beats) begin
      fail($sformatf(
           "%s command %h x %0d, expected %h x %0d",
           name,
           command.addr,
           command.beats,
           xfer.addr,
           xfer.beats
           ));
    end
  endtask

  // Drop what an aborted job still has queued
  function automatic void drop_job(ref xfer_t queue[$], input int unsigned seq);
    while (queue.size() != 0 && queue[queue.size()-1].seq == seq) begin
      void'(queue.pop_back());
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_cmd_ready       <= 1'b0;
      llr_data_valid      <= 1'b0;
      soft_in_cmd_ready   <= 1'b0;
      soft_in_data_valid  <= 1'b0;
      soft_out_cmd_ready  <= 1'b0;
      soft_out_data_ready <= 1'b0;
      soft_out_rsp_valid  <= 1'b0;
      llr_drained         <= 1'b0;
      soft_in_drained     <= 1'b0;
      soft_out_drained    <= 1'b0;
      llr_active      = 1'b0;
      soft_in_active  = 1'b0;
      soft_out_active = 1'b0;
      rsp_delay       = 0;
      drain_delay     = 0;
    end else begin
      bit found;

      // Commands
      if (llr_cmd_valid && llr_cmd_ready) begin
        if (dma_abort) begin
          fail("LLR command during an abort");
        end
        check_cmd("LLR", llr_xfers, llr_cmd, llr_now, found);
        llr_active = found;
        llr_beat   = 0;
      end
      if (soft_in_cmd_valid && soft_in_cmd_ready) begin
        check_cmd("soft input", soft_in_xfers, soft_in_cmd, soft_in_now, found);
        soft_in_active = found;
        soft_in_beat   = 0;
      end
      if (soft_out_cmd_valid && soft_out_cmd_ready) begin
        check_cmd("soft output", soft_out_xfers, soft_out_cmd, soft_out_now, found);
        soft_out_active = found;
        soft_out_beat   = 0;
      end
      llr_cmd_ready      <= !llr_active && chance(cmd_pct);
      soft_in_cmd_ready  <= !soft_in_active && chance(cmd_pct);
      soft_out_cmd_ready <= !soft_out_active && chance(cmd_pct);

      // Read data
      if (llr_data_valid && llr_data_ready) begin
        llr_data_valid <= 1'b0;
        llr_beat++;
        if (llr_beat == llr_now.beats) begin
          llr_active = 1'b0;
        end
      end
      if (soft_in_data_valid && soft_in_data_ready) begin
        soft_in_data_valid <= 1'b0;
        soft_in_beat++;
        if (soft_in_beat == soft_in_now.beats) begin
          soft_in_active = 1'b0;
        end
      end
      if (llr_active && !dma_abort && (!llr_data_valid || llr_data_ready) && chance(data_pct)) begin
        llr_data       <= read_beat(llr_now, llr_beat);
        llr_data_valid <= 1'b1;
      end
      if (soft_in_active && !dma_abort && (!soft_in_data_valid || soft_in_data_ready) && chance(
              data_pct
          )) begin
        soft_in_data       <= read_beat(soft_in_now, soft_in_beat);
        soft_in_data_valid <= 1'b1;
      end

      // Write data, then one response per command
      if (soft_out_data_valid && soft_out_data_ready) begin
        if (!soft_out_active) begin
          fail("soft output beat with no command");
        end else begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            int unsigned offset;
            offset = soft_out_beat * LANES + lane;
            memory[soft_out_now.addr+addr_t'(offset)] = soft_out_data.data[lane*8+:8];
          end
          if (soft_out_data.last !== (soft_out_beat + 1 == soft_out_now.beats)) begin
            fail($sformatf(
                 "soft output last %b at beat %0d of %0d",
                 soft_out_data.last,
                 soft_out_beat,
                 soft_out_now.beats
                 ));
          end
          soft_out_beat++;
          if (soft_out_beat == soft_out_now.beats) begin
            soft_out_active = 1'b0;
            if (rsp_queue.size() == 0) begin
              rsp_delay = pick(0, rsp_delay_max);
            end
            rsp_queue.push_back(soft_out_now.write_err);
          end
        end
      end
      soft_out_data_ready <= chance(out_pct);

      if (soft_out_rsp_valid && soft_out_rsp_ready) begin
        soft_out_rsp_valid <= 1'b0;
        void'(rsp_queue.pop_front());
        rsp_delay = pick(0, rsp_delay_max);
      end else if (!soft_out_rsp_valid && rsp_queue.size() != 0) begin
        if (rsp_delay != 0) begin
          rsp_delay--;
        end else begin
          soft_out_rsp.err   <= rsp_queue[0];
          soft_out_rsp_valid <= 1'b1;
        end
      end

      // Abort: nothing outstanding is kept, drained after a short wait
      if (dma_abort) begin
        if (soft_out_rsp_valid || rsp_queue.size() != 0) begin
          fail("client abort with an earlier soft output response outstanding");
        end
        llr_active = 1'b0;
        soft_in_active = 1'b0;
        soft_out_active = 1'b0;
        llr_data_valid <= 1'b0;
        soft_in_data_valid <= 1'b0;
        drop_job(llr_xfers, abort_seq);
        drop_job(soft_in_xfers, abort_seq);
        drop_job(soft_out_xfers, abort_seq);
        if (drain_delay == 0) begin
          drain_delay = pick(1, 12);
        end else begin
          drain_delay--;
        end
        llr_drained      <= (drain_delay == 1);
        soft_in_drained  <= (drain_delay == 1) || chance(50);
        soft_out_drained <= (drain_delay == 1) || chance(50);
      end else begin
        drain_delay = 0;
        llr_drained      <= 1'b0;
        soft_in_drained  <= 1'b0;
        soft_out_drained <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Symbol and result checks
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_ready  <= 1'b0;
      done_ready <= 1'b0;
      soft_ready <= 1'b0;
    end else begin
      if (sym_valid && sym_ready) begin
        if (sym_expect.size() == 0) begin
          fail($sformatf("symbol %0d with none expected", sym_index));
        end else begin
          sym_expect_t expected;
          expected = sym_expect.pop_front();
          if (32'(sym_index) != expected.index || sym_chan !== expected.chan) begin
            fail($sformatf(
                 "job %0d symbol %0d: got %0d %p, expected %p",
                 expected.seq,
                 expected.index,
                 sym_index,
                 sym_chan,
                 expected.chan
                 ));
          end
          if (sym_chan.forced) begin
            forced_seen++;
          end
        end
        if (symbols_seen == 0) begin
          first_sym_cycle = cycle;
        end
        last_sym_cycle = cycle;
        symbols_seen++;
      end
      sym_ready <= chance(sym_pct);

      if (done_valid && done_ready) begin
        if (done_expect.size() == 0) begin
          fail("load result with none expected");
        end else begin
          result_t expected;
          expected = done_expect.pop_front();
          if (32'(done_seq) != expected.seq % 256 || done_read_err !== expected.read_err ||
              done_aborted !== expected.aborted) begin
            fail($sformatf(
                 "load result %0d err %b aborted %b, expected %0d err %b aborted %b",
                 done_seq,
                 done_read_err,
                 done_aborted,
                 expected.seq,
                 expected.read_err,
                 expected.aborted
                 ));
          end
          if (expected.aborted) begin
            while (sym_expect.size() != 0 && sym_expect[0].seq == expected.seq) begin
              void'(sym_expect.pop_front());
            end
          end
          if (expected.read_err) begin
            read_errors_seen++;
          end
        end
      end
      done_ready <= chance(result_pct);

      // Written soft output compared with the reference when reported full
      if (soft_valid && soft_ready) begin
        if (soft_expect.size() == 0) begin
          fail("soft result with none expected");
        end else begin
          result_t expected;
          bit      full;
          expected = soft_expect.pop_front();
          full = expected.harq_out && !expected.aborted && !expected.read_err &&
              !expected.write_err;
          if (32'(soft_seq) != expected.seq % 256 || soft_written_full !== full ||
              soft_write_err !== expected.write_err) begin
            fail($sformatf(
                 "soft result %0d full %b err %b, expected %0d full %b err %b",
                 soft_seq,
                 soft_written_full,
                 soft_write_err,
                 expected.seq,
                 full,
                 expected.write_err
                 ));
          end
          if (expected.harq_out && !expected.aborted) begin
            for (int unsigned index = 0; index < expected.soft_bytes; index++) begin
              addr_t where;
              where = expected.soft_out_addr + addr_t'(index);
              if (read_byte(where) !== expect_soft[where]) begin
                fail($sformatf(
                     "job %0d soft output byte %0d: %h, expected %h",
                     expected.seq,
                     index,
                     read_byte(
                         where
                     ),
                     expect_soft[where]
                     ));
                break;
              end
            end
          end
          if (expected.write_err) begin
            write_errors_seen++;
          end
          jobs_done++;
        end
      end
      soft_ready <= chance(result_pct);
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic run_plans(input string phase);
    int unsigned waited;
    waited = 0;
    while (job_next < plans.size() || job_valid || soft_expect.size() != 0 ||
           done_expect.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 150000) begin
        $display("FAIL ratemat: phase %s did not finish", phase);
        $fatal(1, "phase timeout");
      end
    end
    repeat (4) @(posedge clk);
    if (sym_expect.size() != 0) begin
      fail($sformatf("%s: %0d symbols never came", phase, sym_expect.size()));
      sym_expect.delete();
    end
    $display("ratemat: %s done, %0d jobs, %0d symbols", phase, jobs_done, symbols_seen);
  endtask

  task automatic add(input plan_t plan);
    plan_job(plan);
    plans.push_back(plan);
  endtask

  task automatic set_rates(input int unsigned low, input int unsigned high);
    data_pct   = pick(low, high);
    cmd_pct    = pick(low, high);
    sym_pct    = pick(low, high);
    out_pct    = pick(low, high);
    result_pct = pick(low, high);
  endtask

  // Every field, HARQ combination and range kind, without backpressure
  task automatic phase_directed();
    plan_t plan;
    set_rates(100, 100);

    plan = new_plan(GF64, Z64, 6, 3);
    add(plan);

    plan = new_plan(GF16, Z16, 12, 4);
    plan.punct_start = 160;
    plan.punct_len = 32;
    plan.short_start = 3;
    plan.short_len = 40;
    plan.harq_out = 1'b1;
    add(plan);

    // A fully shortened block column and a punctured one
    plan = new_plan(GF256, Z48, 8, 4);
    plan.short_start = 48;
    plan.short_len = 48;
    plan.punct_start = 336;
    plan.punct_len = 48;
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    add(plan);

    plan = new_plan(GF64, Z32, 18, 6);
    plan.harq_in = 1'b1;
    plan.punct_start = 0;
    plan.punct_len = 64;
    add(plan);

    // Largest code, every symbol shortened or punctured, so no LLR read
    plan = new_plan(GF256, Z64, 9, 4);
    plan.short_start = 0;
    plan.short_len = 320;
    plan.punct_start = 320;
    plan.punct_len = 256;
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    add(plan);

    plan = new_plan(GF16, Z64, 9, 4);
    plan.short_start = 0;
    plan.short_len = 319;
    plan.punct_start = 575;
    plan.punct_len = 1;
    add(plan);

    run_plans("directed");
  endtask

  task automatic phase_throughput();
    plan_t       plan;
    int unsigned span;
    set_rates(100, 100);
    symbols_seen = 0;
    plan = new_plan(GF256, Z64, 9, 4);
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    add(plan);
    run_plans("throughput");
    span = last_sym_cycle - first_sym_cycle + 1;
    $display("ratemat: %0d symbols of GF(256) with HARQ in %0d cycles", symbols_seen, span);
    if (symbols_seen != 576 || span != 576) begin
      fail($sformatf("throughput %0d symbols in %0d cycles", symbols_seen, span));
    end
  endtask

  task automatic phase_random();
    for (int unsigned round = 0; round < 6; round++) begin
      set_rates(25, 100);
      for (int unsigned count = 0; count < 5; count++) begin
        plan_t       plan;
        field_e      field;
        zsel_e       zsel;
        int unsigned nb;
        field = field_e'(pick(0, 2));
        zsel = zsel_e'(pick(0, 3));
        nb = pick(5, 36 / (int'(zsel) + 1));
        plan = new_plan(field, zsel, nb, pick(1, nb - 2 < 12 ? nb - 2 : 12));
        random_ranges(plan);
        add(plan);
      end
      run_plans("random");
    end
  endtask

  task automatic phase_errors();
    plan_t plan;
    set_rates(40, 100);

    plan = new_plan(GF64, Z64, 6, 3);
    plan.harq_out = 1'b1;
    plan.llr_err_beat = 7;
    add(plan);

    plan = new_plan(GF256, Z32, 8, 3);
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    plan.soft_err_beat = 0;
    add(plan);

    plan = new_plan(GF16, Z48, 10, 5);
    plan.harq_out = 1'b1;
    plan.write_err = 1'b1;
    add(plan);

    plan = new_plan(GF64, Z16, 20, 10);
    plan.harq_in = 1'b1;
    plan.llr_err_beat = 29;
    add(plan);

    run_plans("errors");
    if (read_errors_seen != 3 || write_errors_seen != 1) begin
      fail($sformatf("%0d read and %0d write errors reported", read_errors_seen, write_errors_seen
           ));
    end
  endtask

  // Aborts before any symbol, in mid-load and right behind a finished job
  task automatic phase_abort();
    plan_t plan;
    set_rates(40, 100);

    plan = new_plan(GF64, Z64, 6, 3);
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    add(plan);

    plan = new_plan(GF256, Z48, 8, 4);
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    plan.abort_at = 100;
    add(plan);

    plan = new_plan(GF16, Z32, 10, 4);
    plan.harq_out = 1'b1;
    plan.abort_at = 0;
    add(plan);

    plan = new_plan(GF64, Z16, 24, 8);
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    add(plan);

    plan = new_plan(GF64, Z64, 6, 3);
    plan.harq_out = 1'b1;
    plan.abort_at = 370;
    add(plan);

    plan = new_plan(GF16, Z16, 8, 2);
    add(plan);
    run_plans("abort");

    // The abort waits for the response of the job before it
    rsp_delay_max = 300;
    plan = new_plan(GF16, Z16, 8, 2);
    plan.harq_out = 1'b1;
    add(plan);
    plan = new_plan(GF64, Z16, 8, 2);
    plan.harq_in = 1'b1;
    plan.harq_out = 1'b1;
    plan.abort_at = 0;
    add(plan);
    plan = new_plan(GF256, Z16, 8, 2);
    plan.harq_out = 1'b1;
    add(plan);
    run_plans("abort behind a response");
    rsp_delay_max = 30;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int unsigned seed;
    errors = 0;
    cycle = 0;
    job_next = 0;
    jobs_done = 0;
    symbols_seen = 0;
    read_errors_seen = 0;
    write_errors_seen = 0;
    saturations = 0;
    forced_seen = 0;
    abort_armed = 1'b0;
    abort_after = 0;
    abort_count = 0;
    abort_seq = 0;
    seed = $urandom;
    rng = 32'h6C8E_9CF5 ^ seed;
    if (rng == 0) begin
      rng = 32'h1;
    end
    set_rates(100, 100);
    rsp_delay_max = 30;
    job = '0;
    llr_data = '0;
    soft_in_data = '0;
    soft_out_rsp = '0;
    $display("ratemat: seed %0d", seed);

    // A falling edge at the start, so the asynchronous reset acts at once
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    phase_directed();
    phase_throughput();
    phase_random();
    phase_errors();
    phase_abort();

    if (saturations == 0 || forced_seen == 0) begin
      fail("saturation or forced symbols never exercised");
    end
    if (errors == 0) begin
      $display("PASS ratemat (%0d jobs, %0d symbols, %0d saturated bits, %0d cycles)", jobs_done,
               symbols_seen, saturations, cycle);
      $finish;
    end else begin
      $display("FAIL ratemat: %0d errors", errors);
      $fatal(1, "ratemat failed");
    end
  end

endmodule
