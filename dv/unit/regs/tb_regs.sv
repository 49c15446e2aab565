// ============================================================================
// tb_regs.sv : register port, offset tables, rings, completions and window
// ============================================================================

module tb_regs;

  import bxb_pkg::*;
  import bxb_host_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned CYCLES_MAX = 300000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Memory layout of the test
  localparam logic [63:0] RING_BASE[2] = '{64'h1_0000_1000, 64'h2_0000_2000};
  localparam logic [63:0] CQ_BASE = 64'h3_0000_0400;
  localparam logic [63:0] BAD_BASE = 64'hDEAD_0000;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                          clk;
  logic                          rst_n;
  logic        [AXIL_ADDR_W-1:0] awaddr;
  logic                          awvalid;
  logic                          awready;
  logic        [           31:0] wdata;
  logic        [            3:0] wstrb;
  logic                          wvalid;
  logic                          wready;
  logic        [            1:0] bresp;
  logic                          bvalid;
  logic                          bready;
  logic        [AXIL_ADDR_W-1:0] araddr;
  logic                          arvalid;
  logic                          arready;
  logic        [           31:0] rdata;
  logic        [            1:0] rresp;
  logic                          rvalid;
  logic                          rready;
  logic                          irq;
  logic                          desc_cmd_valid;
  logic                          desc_cmd_ready;
  dma_cmd_t                      desc_cmd;
  logic                          desc_data_valid;
  logic                          desc_data_ready;
  dma_rdata_t                    desc_data;
  logic                          cpl_cmd_valid;
  logic                          cpl_cmd_ready;
  dma_cmd_t                      cpl_cmd;
  logic                          cpl_data_valid;
  logic                          cpl_data_ready;
  dma_wdata_t                    cpl_data;
  logic                          cpl_rsp_valid;
  logic                          cpl_rsp_ready;
  dma_wrsp_t                     cpl_rsp;
  logic                          job_valid;
  logic                          job_ready;
  job_t                          job;
  logic        [            1:0] result_valid;
  result_t                       result           [2];
  logic                          abort_valid;
  logic        [      SEQ_W-1:0] abort_seq;
  logic                          ct_req_valid;
  ct_req_t                       ct_req;
  logic                          ct_rsp_valid;
  ct_rsp_t                       ct_rsp;
  logic                          enc_job_valid;
  logic                          enc_job_ready;
  enc_job_t                      enc_job;
  logic                          enc_job_aborted;
  logic                          enc_result_valid;
  logic                          enc_result_ready;
  enc_result_t                   enc_result;
  logic                          enc_ct_req_ready;
  logic                          enc_ct_rsp_valid;
  enc_ct_rsp_t                   enc_ct_rsp;

  bxb_regs #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (awaddr),
      .s_axil_awprot   (3'b000),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_bresp    (bresp),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_araddr   (araddr),
      .s_axil_arprot   (3'b000),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .irq             (irq),
      .desc_cmd_valid  (desc_cmd_valid),
      .desc_cmd_ready  (desc_cmd_ready),
      .desc_cmd        (desc_cmd),
      .desc_data_valid (desc_data_valid),
      .desc_data_ready (desc_data_ready),
      .desc_data       (desc_data),
      .cpl_cmd_valid   (cpl_cmd_valid),
      .cpl_cmd_ready   (cpl_cmd_ready),
      .cpl_cmd         (cpl_cmd),
      .cpl_data_valid  (cpl_data_valid),
      .cpl_data_ready  (cpl_data_ready),
      .cpl_data        (cpl_data),
      .cpl_rsp_valid   (cpl_rsp_valid),
      .cpl_rsp_ready   (cpl_rsp_ready),
      .cpl_rsp         (cpl_rsp),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .result_valid    (result_valid),
      .result          (result),
      .abort_valid     (abort_valid),
      .abort_seq       (abort_seq),
      .ct_req_valid    (ct_req_valid),
      .ct_req          (ct_req),
      .ct_rsp_valid    (ct_rsp_valid),
      .ct_rsp          (ct_rsp),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job         (enc_job),
      .enc_job_aborted (enc_job_aborted),
      .enc_result_valid(enc_result_valid),
      .enc_result_ready(enc_result_ready),
      .enc_result      (enc_result),
      .enc_ct_req_valid(1'b0),
      .enc_ct_req_ready(enc_ct_req_ready),
      .enc_ct_req      ('0),
      .enc_ct_rsp_valid(enc_ct_rsp_valid),
      .enc_ct_rsp      (enc_ct_rsp)
  );

  // ==========================================================================
  // Clock, watchdog, checks
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL regs: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("regs: %s", what);
    end
  endtask

  // No channel ready in reset or in the cycle it is released
  logic rst_q;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n || !rst_q) begin
      check(!awready && !wready && !arready, "AXI4-Lite ready in or just after reset");
      check(!desc_cmd_valid && !cpl_cmd_valid && !cpl_data_valid, "DMA request in reset");
    end
  end

  // ==========================================================================
  // AXI4-Lite master with random delays and backpressure
  // ==========================================================================
  int unsigned backpressure;

  task automatic random_wait();
    int n;
    n = ($urandom_range(0, 99) < backpressure) ? $urandom_range(1, 4) : 0;
    repeat (n) @(posedge clk);
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    fork
      begin
        random_wait();
        awaddr  <= AXIL_ADDR_W'(addr);
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        random_wait();
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    random_wait();
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    random_wait();
    araddr  <= AXIL_ADDR_W'(addr);
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    random_wait();
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [1:0] want = OKAY);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    check(resp == want, $sformatf("write %03h resp %0d want %0d", addr, resp, want));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read %03h resp %0d", addr, resp));
  endtask

  // Write and read offered in the same cycle, each channel released on its
  // own handshake
  task automatic write_and_read(input logic [11:0] waddr, input logic [31:0] value,
                                input logic [11:0] raddr, output logic [31:0] data);
    @(posedge clk);
    awaddr  <= AXIL_ADDR_W'(waddr);
    awvalid <= 1'b1;
    wdata   <= value;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= AXIL_ADDR_W'(raddr);
    arvalid <= 1'b1;
    bready  <= 1'b1;
    rready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!arready);
        arvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!bvalid);
        bready <= 1'b0;
      end
      begin
        do @(posedge clk); while (!rvalid);
        data = rdata;
        rready <= 1'b0;
      end
    join
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == want, $sformatf("%s: %03h read %08h want %08h", what, addr, data, want));
  endtask

  // ==========================================================================
  // Offset tables as the host wrote them
  // ==========================================================================
  localparam int BANKS = 2;
  localparam int FIELDS = 3;
  localparam int WORDS = 5;
  localparam int NM_MIN = 4;
  localparam int NM_MAX = 32;
  localparam int TABLE_BITS = BANKS * FIELDS * (NM_MAX + 1) * 4;
  localparam logic [11:0] BANK_BASE[BANKS] = '{12'h100, 12'h180};

  typedef logic [TABLE_BITS-1:0] tables_t;

  function automatic int nibble_at(input int bank, input int field, input int nm);
    return ((bank * FIELDS + field) * (NM_MAX + 1) + nm) * 4;
  endfunction

  function automatic tables_t reset_tables();
    tables_t tables;
    tables = '0;
    for (int field = 0; field < FIELDS; field++) begin
      for (int nm = NM_MIN; nm <= NM_MAX; nm++) begin
        tables[nibble_at(0, field, nm)+:4] = bxb_offset_table_pkg::OFFSET_RESET[field][nm];
        tables[nibble_at(1, field, nm)+:4] = bxb_offset_table_pkg::OFFSET_MM_RESET[field][nm];
      end
    end
    return tables;
  endfunction

  function automatic logic [11:0] table_addr(input int bank, input int field, input int word);
    return BANK_BASE[bank] + 12'(field * 32 + word * 4);
  endfunction

  // Bank, field and word of a table register, or 0 for any other address
  function automatic bit table_word(input logic [11:0] addr, output int bank, output int field,
                                    output int word);
    bank  = (addr >= BANK_BASE[1]) ? 1 : 0;
    field = int'(addr - BANK_BASE[bank]) / 32;
    word  = (int'(addr - BANK_BASE[bank]) % 32) / 4;
    return (addr >= BANK_BASE[0]) && (addr < BANK_BASE[1] + 12'h80) && (field < FIELDS)
        && (word < WORDS);
  endfunction

  function automatic logic [31:0] table_read(input tables_t tables, input int bank, input int field,
                                             input int word);
    logic [31:0] value;
    value = '0;
    for (int n = 0; n < 8; n++) begin
      if (word * 8 + n >= NM_MIN && word * 8 + n <= NM_MAX) begin
        value[n*4+:4] = tables[nibble_at(bank, field, word*8+n)+:4];
      end
    end
    return value;
  endfunction

  // The model takes a write in the first cycle of its OKAY response. It is
  // kept for every descriptor as it stood in the cycle of validation step 2
  // and in the cycles just before and after it.
  tables_t             tables;
  tables_t             tables_at_step2    [logic [SEQ_W-1:0]];
  tables_t             tables_before_step2[logic [SEQ_W-1:0]];
  tables_t             tables_after_step2 [logic [SEQ_W-1:0]];
  logic    [     11:0] aw_queue           [$];
  logic    [     31:0] w_queue            [$];
  logic                bvalid_q;
  logic                bready_q;
  logic                step2_q;
  logic    [SEQ_W-1:0] step2_seq_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      tables   = reset_tables();
      bvalid_q = 1'b0;
      bready_q = 1'b0;
      step2_q  = 1'b0;
      aw_queue.delete();
      w_queue.delete();
    end else begin
      tables_t previous;
      previous = tables;
      if (awvalid && awready) aw_queue.push_back(awaddr[11:0]);
      if (wvalid && wready) w_queue.push_back(wdata);
      if (bvalid && !(bvalid_q && !bready_q)) begin
        logic [11:0] addr;
        logic [31:0] data;
        int          bank;
        int          field;
        int          word;
        check(aw_queue.size() != 0 && w_queue.size() != 0, "write response with no write");
        addr = aw_queue.pop_front();
        data = w_queue.pop_front();
        if (bresp == OKAY && table_word(addr, bank, field, word)) begin
          for (int n = 0; n < 8; n++) begin
            if (word * 8 + n >= NM_MIN && word * 8 + n <= NM_MAX) begin
              tables[nibble_at(bank, field, word*8+n)+:4] = data[n*4+:4];
            end
          end
        end
      end
      if (step2_q) tables_after_step2[step2_seq_q] = tables;
      if (dut.u_jobs.u_check.in_valid) begin
        tables_at_step2[dut.u_jobs.u_check.in_seq]     = tables;
        tables_before_step2[dut.u_jobs.u_check.in_seq] = previous;
      end
      step2_q     = dut.u_jobs.u_check.in_valid;
      step2_seq_q = dut.u_jobs.u_check.in_seq;
      bvalid_q    = bvalid;
      bready_q    = bready;
    end
  end

  // The model is read once the read has returned, so that a write just
  // answered has reached it
  task automatic expect_table(input int bank, input int field, input int word, input string what);
    logic [31:0] data;
    logic [31:0] want;
    rd(table_addr(bank, field, word), data);
    want = table_read(tables, bank, field, word);
    check(data == want, $sformatf(
          "%s: %03h read %08h want %08h", what, table_addr(bank, field, word), data, want));
  endtask

  task automatic check_tables(input string what);
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int field = 0; field < FIELDS; field++) begin
        for (int word = 0; word < WORDS; word++) expect_table(bank, field, word, what);
      end
    end
  endtask

  // ==========================================================================
  // Host memory: descriptors and completion records
  // ==========================================================================
  logic [7:0] memory[logic [63:0]];

  function automatic logic [127:0] mem_beat(input logic [63:0] addr);
    logic [127:0] beat;
    for (int b = 0; b < 16; b++) beat[b*8+:8] = memory.exists(addr + b) ? memory[addr+b] : 8'h00;
    return beat;
  endfunction

  // Descriptor reads: command queue, beats with gaps, SLVERR from BAD_BASE
  logic [63:0] desc_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_cmd_ready <= 1'b0;
      desc_queue.delete();
    end else begin
      if (desc_cmd_valid && desc_cmd_ready) begin
        check(desc_cmd.beats == 12'd4, "descriptor read is four beats");
        desc_queue.push_back(desc_cmd.addr);
      end
      desc_cmd_ready <= ($urandom_range(0, 99) >= backpressure);
    end
  end

  logic [63:0] desc_addr;
  int          desc_beat;
  int          desc_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_data_valid <= 1'b0;
      desc_data       <= '0;
      desc_beat       <= -1;
      desc_gap        <= 0;
    end else begin
      desc_data_valid <= 1'b0;
      if (desc_data_valid) check(desc_data_ready, "descriptor data refused");
      if (desc_gap > 0) begin
        desc_gap <= desc_gap - 1;
      end else if (desc_beat < 0) begin
        if (desc_queue.size() != 0) begin
          desc_addr <= desc_queue.pop_front();
          desc_beat <= 0;
        end
      end else begin
        desc_data_valid <= 1'b1;
        desc_data.data  <= mem_beat(desc_addr + 64'(16 * desc_beat));
        desc_data.last  <= (desc_beat == 3);
        desc_data.err   <= (desc_addr[63:16] == BAD_BASE[63:16]);
        desc_beat       <= (desc_beat == 3) ? -1 : desc_beat + 1;
        desc_gap        <= ($urandom_range(0, 99) < backpressure) ? $urandom_range(1, 3) : 0;
      end
    end
  end

  // Completion writes with an optional injected error
  cpl_t        records          [$];
  bit          fail_next_record;
  logic [63:0] cpl_addr_q       [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_cmd_ready  <= 1'b0;
      cpl_data_ready <= 1'b0;
      cpl_addr_q.delete();
    end else begin
      cpl_cmd_ready  <= ($urandom_range(0, 99) >= backpressure);
      cpl_data_ready <= ($urandom_range(0, 99) >= backpressure);
      if (cpl_cmd_valid && cpl_cmd_ready) begin
        check(cpl_cmd.beats == 12'd1, "record write is one beat");
        cpl_addr_q.push_back(cpl_cmd.addr);
      end
    end
  end

  initial begin
    cpl_rsp_valid <= 1'b0;
    cpl_rsp       <= '0;
    forever begin
      @(posedge clk);
      if (rst_n && cpl_data_valid && cpl_data_ready) begin
        logic [127:0] data;
        data = cpl_data.data;
        while (cpl_addr_q.size() == 0) @(posedge clk);
        begin
          logic [63:0] addr;
          addr = cpl_addr_q.pop_front();
          if (!fail_next_record) begin
            for (int b = 0; b < 16; b++) memory[addr+64'(b)] = data[b*8+:8];
            records.push_back(cpl_t'(data));
          end
          random_wait();
          cpl_rsp_valid <= 1'b1;
          cpl_rsp.err   <= fail_next_record;
          fail_next_record = 0;
          @(posedge clk);
          cpl_rsp_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Engine model: random order, two result ports, honours aborts
  // ==========================================================================
  typedef struct {
    logic [SEQ_W-1:0] seq;
    int               due;
    status_e          status;
    int               iters;
    bit               crc_ok;
    bit               soft_full;
  } pending_t;

  pending_t engine       [$];
  job_t     jobs_seen    [$];
  status_e  engine_status[logic [SEQ_W-1:0]];
  int       engine_iters [logic [SEQ_W-1:0]];
  bit       engine_hold;
  bit       dec_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready    <= 1'b0;
      result_valid <= '0;
      engine.delete();
    end else begin
      result_valid <= '0;
      job_ready    <= ($urandom_range(0, 99) >= backpressure) && (engine.size() < 3) && !dec_hold;
      if (job_valid && job_ready) begin
        pending_t p;
        p.seq       = job.seq;
        p.due       = cycles + $urandom_range(5, 60);
        p.iters     = $urandom_range(1, 32);
        p.crc_ok    = $urandom_range(0, 1);
        p.soft_full = job.flags.harq_out;
        case ($urandom_range(
            0, 5
        ))
          0:       p.status = ST_DECODE_FAIL;
          1:       p.status = ST_CRC_FAIL;
          2:       p.status = ST_BUS_ERR;
          default: p.status = ST_OK;
        endcase
        engine.push_back(p);
        jobs_seen.push_back(job);
      end
      if (abort_valid) begin
        foreach (engine[i]) begin
          if (engine[i].seq == abort_seq) engine[i].status = ST_ABORTED;
        end
      end
      if (!engine_hold) begin
        int port;
        port = 0;
        for (int i = 0; i < engine.size() && port < 2; i++) begin
          if (engine[i].due <= int'(cycles)) begin
            result_valid[port]        <= 1'b1;
            result[port].seq          <= engine[i].seq;
            result[port].status       <= engine[i].status;
            result[port].iters        <= ITER_W'(engine[i].iters);
            result[port].crc_ok       <= engine[i].crc_ok;
            result[port].soft_written <= engine[i].soft_full;
            engine_status[engine[i].seq] = engine[i].status;
            engine_iters[engine[i].seq]  = engine[i].iters;
            engine.delete(i);
            i--;
            port++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Encoder model: results in job order, one at a time, honours aborts
  // ==========================================================================
  pending_t             enc_engine  [$];
  enc_job_t             enc_seen    [$];
  logic     [SEQ_W-1:0] enc_aborted [$];
  logic     [SEQ_W-1:0] aborts_seen [$];
  bit                   enc_hold;
  int                   enc_due_min;
  int                   enc_due_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_job_ready    <= 1'b0;
      enc_result_valid <= 1'b0;
      enc_engine.delete();
    end else begin
      enc_result_valid <= 1'b0;
      enc_job_ready <= ($urandom_range(
          0, 99
      ) >= backpressure) && (enc_engine.size() < 3) && !enc_hold;
      if (enc_job_valid && enc_job_ready) begin
        pending_t p;
        p.seq       = enc_job.seq;
        p.due       = cycles + $urandom_range(enc_due_min, enc_due_max);
        p.iters     = 0;
        p.crc_ok    = 0;
        p.soft_full = 0;
        p.status    = ($urandom_range(0, 4) == 0) ? ST_BUS_ERR : ST_OK;
        if (enc_job_aborted) begin
          p.status = ST_ABORTED;
          enc_aborted.push_back(enc_job.seq);
        end
        enc_engine.push_back(p);
        enc_seen.push_back(enc_job);
      end
      if (abort_valid) begin
        aborts_seen.push_back(abort_seq);
        foreach (enc_engine[i]) begin
          if (enc_engine[i].seq == abort_seq) enc_engine[i].status = ST_ABORTED;
        end
      end
      if (enc_result_valid) check(enc_result_ready, "encoder result refused");
      if (!engine_hold && enc_engine.size() != 0 && enc_engine[0].due <= int'(cycles)) begin
        enc_result_valid  <= 1'b1;
        enc_result.seq    <= enc_engine[0].seq;
        enc_result.status <= enc_engine[0].status;
        engine_status[enc_engine[0].seq] = enc_engine[0].status;
        engine_iters[enc_engine[0].seq]  = 0;
        void'(enc_engine.pop_front());
      end
    end
  end

  // ==========================================================================
  // Descriptor and code helpers
  // ==========================================================================
  function automatic void put_desc(input logic [63:0] addr, input desc_t desc);
    for (int b = 0; b < 64; b++) memory[addr+64'(b)] = desc[b*8+:8];
  endfunction

  // Reference-style code: GF(64), Z = 64, 3 rows of 4 blocks, 6 columns of weight 2
  localparam int CODE_ROWS[12] = '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2};
  localparam int CODE_COLS[12] = '{0, 1, 2, 3, 0, 2, 4, 5, 1, 3, 4, 5};

  int code_field[int];

  task automatic load_code(input int code, input logic [1:0] want = OKAY, input int field = 1);
    wr(REG_CT_SEL, 32'(code));
    wr(REG_CT_DATA, {8'd0, 1'b0, 7'd12, 2'b00, 6'd6, 4'd3, 2'd3, 2'(field)}, want);
    if (want == OKAY) code_field[code] = field;
    for (int b = 0; b < 12; b++) begin
      wr(REG_CT_DATA, {8'd0, 8'(b + 1), 6'(b * 5), 6'(CODE_COLS[b]), 4'(CODE_ROWS[b])}, want);
    end
  endtask

  // Dual-diagonal code: GF(64), Z = 16, 2 rows of 6 blocks. Both blocks of the
  // first parity column have shift 3 and w_1 = 1, so C = (1 + h)·P^3 with h the
  // coefficient of row 1: h = 2 gives one term, h = 1 gives C = 0.
  task automatic load_enc_code(input int code, input int h);
    wr(REG_CT_SEL, 32'(code));
    wr(REG_CT_DATA, {8'd0, 1'b0, 7'd12, 2'b00, 6'd6, 4'd2, 2'd0, 2'd1});
    for (int b = 0; b < 12; b++) begin
      int col;
      int shift;
      int coef;
      col   = b % 6;
      shift = (col < 4) ? (b * 3) % 16 : (col == 4) ? 3 : 0;
      coef  = (col == 4 && b >= 6) ? h : (col >= 4) ? 1 : b + 5;
      wr(REG_CT_DATA, {8'(coef), 6'(shift), 6'(col), 4'(b / 6)});
    end
  endtask

  // Valid encode descriptor for the dual-diagonal code: K = 64
  function automatic desc_t enc_desc(input int tag, input int code);
    desc_t desc;
    desc              = '0;
    desc.job_type     = DESC_TYPE_ENCODE;
    desc.code         = 8'(code);
    // Decode fields that an encode descriptor ignores
    desc.nm           = 8'($urandom_range(0, 255));
    desc.iter_max     = 8'($urandom_range(0, 255));
    desc.early_stop   = $urandom_range(0, 1);
    desc.crc_en       = $urandom_range(0, 1);
    desc.harq_in      = $urandom_range(0, 1);
    desc.harq_out     = $urandom_range(0, 1);
    desc.min_max      = $urandom_range(0, 1);
    desc.sym_out      = $urandom_range(0, 1);
    desc.sym_k        = 8'($urandom_range(0, 255));
    desc.sym_addr     = {$urandom(), $urandom()};
    desc.soft_in_addr = 64'($urandom());
    desc.punct_len    = 16'($urandom_range(0, 1000));
    desc.tag          = 32'(tag) ^ 32'h5E5E_0000;
    desc.llr_len      = 32'd64;
    desc.llr_addr     = 64'h9_0000_0000 + 64'(tag * 64);
    desc.dec_addr     = 64'hA_0000_0000 + 64'(tag * 256);
    return desc;
  endfunction

  task automatic wait_not_busy(input int code);
    logic [31:0] data;
    int          polls;
    polls = 0;
    do begin
      rd(REG_CT_BUSY, data);
      polls++;
    end while (data[code] && polls < 200);
    check(!data[code], $sformatf("code %0d stays busy", code));
  endtask

  function automatic int symbol_bits(input int code);
    return (code_field[code] == 0) ? 4 : (code_field[code] == 1) ? 6 : 8;
  endfunction

  // Valid decode descriptor for the test code: N = 384, K = 192
  function automatic desc_t good_desc(input int tag, input int code);
    desc_t desc;
    desc               = '0;
    desc.job_type      = DESC_TYPE_DECODE;
    desc.code          = 8'(code);
    desc.nm            = 8'($urandom_range(4, (code_field[code] == 0) ? 16 : 32));
    desc.iter_max      = 8'($urandom_range(1, 32));
    desc.early_stop    = $urandom_range(0, 1);
    desc.crc_en        = $urandom_range(0, 1);
    desc.harq_in       = $urandom_range(0, 1);
    desc.harq_out      = $urandom_range(0, 1);
    desc.min_max       = $urandom_range(0, 1);
    desc.tag           = 32'(tag) ^ 32'hA5A5_0000;
    desc.punct_start   = 16'd0;
    desc.punct_len     = 16'($urandom_range(0, 2) * 16);
    desc.short_start   = 16'd64;
    desc.short_len     = 16'($urandom_range(0, 3) * 8);
    desc.llr_len       = 32'((384 - desc.punct_len - desc.short_len) * symbol_bits(code));
    desc.llr_addr      = 64'h5_0000_0000 + 64'(tag * 4096);
    desc.soft_in_addr  = 64'h6_0000_0000 + 64'(tag * 4096);
    desc.soft_out_addr = 64'h7_0000_0000 + 64'(tag * 4096);
    desc.dec_addr      = 64'h8_0000_0000 + 64'(tag * 1024);
    desc.sym_out       = $urandom_range(0, 1);
    if (desc.sym_out) begin
      desc.sym_k    = 8'($urandom_range(1, int'(desc.nm)));
      desc.sym_addr = 64'hB_0000_0000 + 64'(tag * 32768);
    end else begin
      desc.sym_k    = 8'($urandom_range(0, 255));
      desc.sym_addr = {$urandom(), $urandom()};
    end
    return desc;
  endfunction

  // Status of a decode descriptor that is valid apart from its symbol output
  // fields and perhaps its code, by the descriptor validation table: step 1
  // checks the fields alone, step 2 the code and step 3 sym_k against nm.
  function automatic status_e sym_model_status(input desc_t desc, input bit code_valid);
    bit step1;
    step1 = !desc.sym_out || ((desc.sym_addr % 16 == 0) && (desc.sym_k >= 1) && (desc.sym_k <= 32));
    if (!step1) return ST_INVALID;
    if (!code_valid) return ST_BAD_CODE;
    if (desc.sym_out && (desc.sym_k > desc.nm)) return ST_INVALID;
    return ST_OK;
  endfunction

  // One symbol output variant of a valid descriptor
  function automatic desc_t sym_variant(input desc_t desc, input int pick);
    desc.sym_out  = 1'b1;
    desc.sym_k    = 8'($urandom_range(1, int'(desc.nm)));
    desc.sym_addr = {$urandom(), $urandom()} & ~64'hF;
    case (pick)
      1: desc.sym_addr[3:0] = 4'($urandom_range(1, 15));
      2: desc.sym_k = 8'd0;
      3: desc.sym_k = 8'($urandom_range(33, 255));
      4: begin
        desc.nm    = 8'($urandom_range(4, 31));
        desc.sym_k = 8'($urandom_range(int'(desc.nm) + 1, 32));
      end
      5: begin
        desc.sym_out  = 1'b0;
        desc.sym_k    = 8'($urandom_range(0, 255));
        desc.sym_addr = {$urandom(), $urandom()};
      end
      6: desc.sym_k = desc.nm;
      default: ;
    endcase
    return desc;
  endfunction

  // ==========================================================================
  // Expected records
  // ==========================================================================
  typedef struct {
    int      ring;
    int      slot;
    int      tag;
    int      kind;    // 0 engine, 1 fixed status
    status_e status;
    bit      crc_en;
    bit      encode;
    desc_t   desc;
  } expect_t;

  expect_t expected[$];

  // Status counters expected from the checked records, in register order
  localparam int COUNTERS = 6;
  localparam logic [11:0] COUNTER_REGS[COUNTERS] = '{
      REG_CNT_DONE,
      REG_CNT_DEC_FAIL,
      REG_CNT_CRC_FAIL,
      REG_CNT_BUS_ERR,
      REG_CNT_ABORTED,
      REG_CNT_INVALID
  };
  int unsigned counts_expected[COUNTERS];

  function automatic void count_status(input status_e status);
    counts_expected[0]++;
    case (status)
      ST_DECODE_FAIL:                            counts_expected[1]++;
      ST_CRC_FAIL:                               counts_expected[2]++;
      ST_DESC_ERR, ST_BUS_ERR:                   counts_expected[3]++;
      ST_ABORTED:                                counts_expected[4]++;
      ST_INVALID, ST_BAD_CODE, ST_NOT_ENCODABLE: counts_expected[5]++;
      default:                                   ;
    endcase
  endfunction

  task automatic check_counters(input string what);
    for (int c = 0; c < COUNTERS; c++) begin
      expect_reg(COUNTER_REGS[c], 32'(counts_expected[c]), what);
    end
  endtask

  int unsigned encode_min_max;

  task automatic submit(input int ring, input int slot, input desc_t desc, input int kind,
                        input status_e status);
    expect_t e;
    put_desc(RING_BASE[ring] + 64'(slot * 64), desc);
    if (desc.job_type == DESC_TYPE_ENCODE && desc.min_max) encode_min_max++;
    e.ring   = ring;
    e.slot   = slot;
    e.tag    = int'(desc.tag);
    e.kind   = kind;
    e.status = status;
    e.crc_en = desc.crc_en && (desc.job_type == DESC_TYPE_DECODE);
    e.encode = (desc.job_type == DESC_TYPE_ENCODE);
    e.desc   = desc;
    expected.push_back(e);
  endtask

  // The encoder got the job that the descriptor names, and no decode job did
  task automatic check_enc_job(input logic [SEQ_W-1:0] seq, input expect_t e);
    bit found;
    found = 0;
    foreach (enc_seen[i]) begin
      if (enc_seen[i].seq == seq) begin
        found = 1;
        check(
            enc_seen[i].code == CODE_W'(e.desc.code) && enc_seen[i].slot == 1'b1
              && enc_seen[i].info.valid && enc_seen[i].info.encodable
              && enc_seen[i].info.field == GF64 && enc_seen[i].info.zsel == Z16
              && enc_seen[i].info.mb == 2 && enc_seen[i].info.nb == 6,
            $sformatf("encode job %0d code fields", seq));
        check(enc_seen[i].info_addr == e.desc.llr_addr && enc_seen[i].cw_addr == e.desc.dec_addr,
              $sformatf("encode job %0d addresses", seq));
      end
    end
    check(found, $sformatf("encode job %0d never reached the encoder", seq));
    foreach (jobs_seen[i]) begin
      check(jobs_seen[i].seq != seq, $sformatf("encode job %0d reached the decoder", seq));
    end
  endtask

  // The decoder got the job with the nm and mode of its descriptor, and the
  // offset of that mode's table as it stood at validation step 2. A job whose
  // entry was written in the cycle of step 2 or the cycle after it is counted.
  int unsigned written_at_step2;
  int unsigned written_after_step2;
  int unsigned sym_jobs_checked;

  task automatic check_dec_job(input logic [SEQ_W-1:0] seq, input expect_t e);
    job_t       job_found;
    bit         found;
    int         entry;
    logic [3:0] want;
    found = 0;
    for (int i = jobs_seen.size() - 1; i >= 0 && !found; i--) begin
      if (jobs_seen[i].seq == seq) begin
        job_found = jobs_seen[i];
        found     = 1;
      end
    end
    check(found, $sformatf("decode job %0d never reached the decoder", seq));
    check(tables_at_step2.exists(seq), $sformatf("decode job %0d never reached step 2", seq));
    if (!found || !tables_at_step2.exists(seq)) return;
    entry = nibble_at(e.desc.min_max, code_field[int'(e.desc.code)], int'(e.desc.nm));
    want  = tables_at_step2[seq][entry+:4];
    if (tables_before_step2[seq][entry+:4] != want) written_at_step2++;
    if (tables_after_step2.exists(seq) && tables_after_step2[seq][entry+:4] != want) begin
      written_after_step2++;
    end
    check(job_found.nm == NM_W'(e.desc.nm), $sformatf("decode job %0d nm", seq));
    check(job_found.minmax == e.desc.min_max, $sformatf(
          "decode job %0d minmax %0b want %0b", seq, job_found.minmax, e.desc.min_max));
    check(job_found.flags.sym_out == e.desc.sym_out, $sformatf(
          "decode job %0d sym_out %0b want %0b", seq, job_found.flags.sym_out, e.desc.sym_out));
    if (e.desc.sym_out) begin
      check(int'(job_found.sym_k) == int'(e.desc.sym_k), $sformatf(
            "decode job %0d sym_k %0d want %0d", seq, job_found.sym_k, e.desc.sym_k));
      check(job_found.sym_addr == e.desc.sym_addr, $sformatf(
            "decode job %0d sym_addr %h want %h", seq, job_found.sym_addr, e.desc.sym_addr));
      sym_jobs_checked++;
    end
    check(job_found.offset == want, $sformatf(
          "decode job %0d offset %0d want %0d (min-max %0b)",
          seq,
          job_found.offset,
          want,
          e.desc.min_max
          ));
  endtask

  // An encode job leaves validation with minmax 0 whatever its flags. Its
  // job_t is not on the ports, so it is read at the check's output.
  int unsigned encode_checked;

  always @(posedge clk) begin
    if (rst_n && dut.u_jobs.u_check.out_valid && dut.u_jobs.u_check.out_encode) begin
      encode_checked++;
      check(!dut.u_jobs.u_check.out_job.minmax, "encode job leaves validation with minmax set");
    end
  end

  // Records in dispatch order; per ring the order of submission
  task automatic check_records(input int count);
    int      next_seq;
    expect_t by_ring  [2][$];
    foreach (expected[i]) by_ring[expected[i].ring].push_back(expected[i]);
    check(records.size() == count, $sformatf("%0d records, want %0d", records.size(), count));
    next_seq = -1;
    foreach (records[i]) begin
      cpl_t    r;
      expect_t e;
      status_e want;
      r = records[i];
      check(r.ring < 2, "record ring");
      if (r.ring >= 2 || by_ring[r.ring].size() == 0) begin
        check(0, "record with no job");
        continue;
      end
      e = by_ring[r.ring].pop_front();
      if (next_seq >= 0) check(int'(r.seq) == ((next_seq + 1) % 256), "sequence order");
      next_seq = int'(r.seq);
      check(int'(r.slot) == e.slot, $sformatf("record slot %0d want %0d", r.slot, e.slot));
      want = (e.kind == 0) ? engine_status[r.seq[SEQ_W-1:0]] : e.status;
      check(status_e'(r.status[3:0]) == want, $sformatf(
            "record seq %0d status %0d want %0d", r.seq, r.status, want));
      count_status(want);
      check(r.tag == ((e.status == ST_DESC_ERR && e.kind == 1) ? 32'd0 : 32'(e.tag)), "record tag");
      if (e.kind == 0 && e.encode) begin
        check(r.iterations == 0 && !r.crc_checked && !r.crc_ok && !r.soft_out_full,
              "record flags of an encode job");
        check_enc_job(r.seq[SEQ_W-1:0], e);
      end else if (e.kind == 0) begin
        check(int'(r.iterations) == engine_iters[r.seq[SEQ_W-1:0]], "record iterations");
        check_dec_job(r.seq[SEQ_W-1:0], e);
        check(r.crc_checked == (e.crc_en && (want inside {ST_OK, ST_DECODE_FAIL, ST_CRC_FAIL})),
              "record CRC checked flag");
      end else begin
        check(r.iterations == 0 && !r.crc_checked && !r.soft_out_full, "record flags of a skip");
      end
      check(r.phase == 1'b1, "first pass phase");
    end
  endtask

  task automatic record_seq(input int slot, output int seq);
    seq = -1;
    foreach (records[i]) begin
      if (records[i].ring == 0 && int'(records[i].slot) == slot) seq = int'(records[i].seq);
    end
    check(seq >= 0, $sformatf("no record for slot %0d", slot));
  endtask

  function automatic bit enc_got(input int seq);
    foreach (enc_seen[i]) if (int'(enc_seen[i].seq) == seq) return 1;
    return 0;
  endfunction

  function automatic bit enc_got_aborted(input int seq);
    foreach (enc_aborted[i]) if (int'(enc_aborted[i]) == seq) return 1;
    return 0;
  endfunction

  function automatic bit abort_sent(input int seq);
    foreach (aborts_seen[i]) if (int'(aborts_seen[i]) == seq) return 1;
    return 0;
  endfunction

  task automatic drain_and_check(input int count, input string what);
    logic [31:0] data;
    int          polls;
    polls = 0;
    do begin
      rd(REG_STATUS, data);
      polls++;
    end while (!data[STATUS_IDLE] && polls < 2000);
    check(data[STATUS_IDLE], {what, ": jobs drain"});
    check_records(count);
    check_counters({what, ": status counters"});
  endtask

  // Ring 0 back to slot 0, completion ring consumed
  task automatic rewind();
    logic [31:0] data;
    rd(REG_CQ_PROD, data);
    wr(REG_CQ_CONS, data);
    wr(REG_CTRL, 0);
    wr(REG_R0_SIZE, 3);
    records.delete();
    expected.delete();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int          seed;
    logic [31:0] data;
    logic [ 1:0] resp;
    int          jobs_total;
    int          slot_of    [2];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors           = 0;
    checks           = 0;
    cycles           = 0;
    backpressure     = 30;
    fail_next_record = 0;
    engine_hold      = 0;
    dec_hold         = 0;
    enc_hold         = 0;
    enc_due_min      = 5;
    enc_due_max      = 60;
    enc_result       = '0;
    counts_expected  = '{default: 0};
    awvalid      <= 1'b0;
    wvalid       <= 1'b0;
    arvalid      <= 1'b0;
    bready       <= 1'b0;
    rready       <= 1'b0;
    awaddr       <= '0;
    araddr       <= '0;
    wdata        <= '0;
    wstrb        <= '0;
    ct_req_valid <= 1'b0;
    ct_req       <= '0;
    result[0]    <= '0;
    result[1]    <= '0;
    // A falling edge, so that the random start state is cleared at once
    rst_n = 1'b1;
    #1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Access in the first cycle after reset
    axil_read(REG_ID, data, resp);
    check(data == 32'h4E42_4C44 && resp == OKAY, "ID right after reset");

    // Reset values
    expect_reg(REG_VERSION, 32'h0001_0002, "version");
    expect_reg(REG_CTRL, 0, "ctrl reset");
    expect_reg(REG_STATUS, 32'h6, "status reset");
    expect_reg(REG_IRQ_COUNT, 1, "irq count reset");
    expect_reg(REG_IRQ_TIMER, 0, "irq timer reset");
    expect_reg(REG_CT_VALID, 0, "codes invalid after reset");
    expect_reg(REG_CT_ACTIVE, 0, "active bits after reset");
    check(tables == reset_tables(), "table model out of reset");
    check_tables("offset tables after reset");

    // Both tables, every nibble to both values. Each write to one bank is
    // followed by a read of the same word in the other bank.
    for (int pass = 0; pass < 2; pass++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int field = 0; field < FIELDS; field++) begin
          for (int word = 0; word < WORDS; word++) begin
            logic [31:0] value;
            value = (pass == 0) ? 32'hA5C3_5A3C ^ 32'(bank * 15 + field * 5 + word) :
                ~table_read(tables, bank, field, word);
            wr(table_addr(bank, field, word), value);
            expect_table(bank, field, word, "offset word read back");
            expect_table(1 - bank, field, word, "offset word of the other bank");
          end
        end
      end
    end
    check_tables("offset tables after every nibble was written");

    // Reserved nibbles (nm 0 to 3 and 33 to 39) read 0 after a write of ones
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int field = 0; field < FIELDS; field++) begin
        wr(table_addr(bank, field, 0), 32'hFFFF_FFFF);
        expect_reg(table_addr(bank, field, 0), 32'hFFFF_0000, "reserved nibbles of nm 0 to 3");
        wr(table_addr(bank, field, 4), 32'hFFFF_FFFF);
        expect_reg(table_addr(bank, field, 4), 32'h0000_000F, "reserved nibbles of nm 33 to 39");
      end
    end

    // Words of both tables outside the map
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int field = 0; field < 4; field++) begin
        for (int word = (field < FIELDS) ? WORDS : 0; word < 8; word++) begin
          axil_read(table_addr(bank, field, word), data, resp);
          check(resp == SLVERR && data == 0, $sformatf(
                "refused table word %03h read", table_addr(bank, field, word)));
          wr(table_addr(bank, field, word), 32'hFFFF_FFFF, SLVERR);
        end
      end
    end
    check_tables("offset tables after refused writes");

    // Read-write registers and their masks
    for (int round = 0; round < 20; round++) begin
      logic [31:0] value;
      value = $urandom();
      wr(REG_R0_BASE_LO, value);
      expect_reg(REG_R0_BASE_LO, value & 32'hFFFF_FFC0, "ring base low");
      wr(REG_R1_BASE_HI, value);
      expect_reg(REG_R1_BASE_HI, value, "ring base high");
      wr(REG_CQ_BASE_LO, value);
      expect_reg(REG_CQ_BASE_LO, value & 32'hFFFF_FFF0, "completion base low");
      wr(REG_IRQ_TIMER, value);
      expect_reg(REG_IRQ_TIMER, value & 32'h00FF_FFFF, "irq timer");
      wr(REG_IRQ_ENABLE, value);
      expect_reg(REG_IRQ_ENABLE, value & 32'h3, "irq enable");
      wr(REG_CT_SEL, value);
      expect_reg(REG_CT_SEL, value & 32'h7F0F, "code select");
      wr(REG_R0_SIZE, 32'(value[2:0]));
      expect_reg(REG_R0_SIZE, 32'(value[2:0]), "ring size");
      wr(REG_R0_PROD, value);
      expect_reg(REG_R0_PROD, value & 32'((1 << value[2:0]) - 1), "producer masked to size");
      begin
        int bank;
        int field;
        int word;
        bank  = $urandom_range(0, 1);
        field = $urandom_range(0, 2);
        word  = $urandom_range(0, 4);
        wr(table_addr(bank, field, word), value);
        expect_table(bank, field, word, "offset register");
      end
    end

    // Refused accesses
    begin
      logic [11:0] holes[8] = '{
          12'h010,
          12'h054,
          12'h05C,
          12'h0D8,
          12'h0FC,
          12'h160,
          12'h114,
          12'hFFC
      };
      foreach (holes[i]) begin
        axil_read(holes[i], data, resp);
        check(resp == SLVERR && data == 0, $sformatf("unmapped read %03h", holes[i]));
        wr(holes[i], 32'hFFFF_FFFF, SLVERR);
      end
    end
    axil_write(REG_IRQ_TIMER, 32'h1234, 4'h3, resp);
    check(resp == SLVERR, "partial strobe refused");
    wr(REG_ID, 0, SLVERR);
    wr(REG_R0_CONS, 0, SLVERR);
    wr(REG_CT_BUSY, 0, SLVERR);
    wr(REG_CNT_DONE, 0, SLVERR);
    wr(REG_R1_SIZE, 9, SLVERR);
    wr(REG_CQ_SIZE, 15, SLVERR);
    wr(REG_CT_SEL, 32'(97) << 8);
    axil_read(REG_CT_DATA, data, resp);
    check(resp == SLVERR && data == 0, "window word past 96");
    expect_reg(REG_CT_COMMIT, 0, "write-only reads 0");

    // Read and write of one register in the same cycle: the write goes first
    for (int round = 0; round < 8; round++) begin
      logic [31:0] value;
      value = $urandom() & 32'h00FF_FFFF;
      write_and_read(REG_IRQ_TIMER, value, REG_IRQ_TIMER, data);
      check(data == value, $sformatf("same-cycle read got %08h want %08h", data, value));
    end

    // Code 2 for the jobs, code 7 stays invalid
    load_code(2);
    axil_read(REG_CT_DATA, data, resp);
    check(resp == OKAY, "window read");
    wr(REG_CT_SEL, 32'(2) | (32'(1) << 8));
    expect_reg(REG_CT_DATA, {8'd0, 8'd1, 6'd0, 6'd0, 4'd0}, "window read back of block 0");

    // Two window reads with the first response held: the second read waits
    // for it, and each returns its own block
    wr(REG_CT_SEL, 32'(2) | (32'(3) << 8));
    begin
      logic [31:0] first;
      logic [31:0] second;
      @(posedge clk);
      araddr  <= AXIL_ADDR_W'(REG_CT_DATA);
      arvalid <= 1'b1;
      do @(posedge clk); while (!arready);
      do @(posedge clk); while (!arready);
      arvalid <= 1'b0;
      repeat (4) @(posedge clk);
      rready <= 1'b1;
      do @(posedge clk); while (!rvalid);
      first = rdata;
      do @(posedge clk); while (!rvalid);
      second = rdata;
      rready <= 1'b0;
      check(first == {8'd0, 8'd3, 6'd10, 6'(CODE_COLS[2]), 4'(CODE_ROWS[2])}, $sformatf(
            "held window read of block 2 got %08h", first));
      check(second == {8'd0, 8'd4, 6'd15, 6'(CODE_COLS[3]), 4'(CODE_ROWS[3])}, $sformatf(
            "queued window read of block 3 got %08h", second));
    end

    // Window select written and window read in the same cycle: the write
    // goes first, so the read returns block 4
    write_and_read(REG_CT_SEL, 32'(2) | (32'(5) << 8), REG_CT_DATA, data);
    check(data == {8'd0, 8'd5, 6'd20, 6'(CODE_COLS[4]), 4'(CODE_ROWS[4])}, $sformatf(
          "window read beside a select write got %08h", data));
    wr(REG_CT_COMMIT, 32'(1) << 2);
    wait_not_busy(2);
    expect_reg(REG_CT_VALID, 32'(1) << 2, "code 2 valid");
    expect_reg(REG_CT_ACTIVE, 32'(1) << 2, "code 2 switched");

    // Codes 5 and 6 as code 2 in GF(16) and GF(256)
    load_code(5, OKAY, 0);
    load_code(6, OKAY, 2);
    wr(REG_CT_COMMIT, (32'(1) << 5) | (32'(1) << 6));
    wait_not_busy(5);
    wait_not_busy(6);

    // Code 3 is encodable, code 4 has C = 0 and code 2 no dual diagonal
    load_enc_code(3, 2);
    load_enc_code(4, 1);
    wr(REG_CT_COMMIT, (32'(1) << 3) | (32'(1) << 4));
    wait_not_busy(3);
    wait_not_busy(4);
    expect_reg(REG_CT_VALID, 32'h7C, "codes 2 to 6 valid");
    expect_reg(REG_CT_ENCODABLE, 32'h08, "only code 3 encodable");

    // Rings and interrupts
    wr(REG_R0_BASE_LO, RING_BASE[0][31:0]);
    wr(REG_R0_BASE_HI, RING_BASE[0][63:32]);
    wr(REG_R0_SIZE, 3);
    wr(REG_R1_BASE_LO, RING_BASE[1][31:0]);
    wr(REG_R1_BASE_HI, RING_BASE[1][63:32]);
    wr(REG_R1_SIZE, 2);
    wr(REG_CQ_BASE_LO, CQ_BASE[31:0]);
    wr(REG_CQ_BASE_HI, CQ_BASE[63:32]);
    wr(REG_CQ_SIZE, 6);
    wr(REG_IRQ_COUNT, 4);
    wr(REG_IRQ_TIMER, 200);
    wr(REG_IRQ_ENABLE, 3);

    // Jobs: valid ones, invalid fields, invalid code, bus error, aborted in the ring
    jobs_total = 0;
    slot_of    = '{0, 0};
    for (int batch = 0; batch < 10; batch++) begin
      for (int k = 0; k < 5; k++) begin
        int    ring;
        int    kind;
        desc_t desc;
        ring = $urandom_range(0, 1);
        if (slot_of[ring] == ((ring == 0) ? 7 : 3)) ring = 1 - ring;
        if (slot_of[ring] == ((ring == 0) ? 7 : 3)) break;
        desc = good_desc(jobs_total, 2);
        kind = $urandom_range(0, 21);
        case (kind)
          0: begin
            desc.nm = 8'd3;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          1: begin
            desc.code = 8'd7;
            submit(ring, slot_of[ring], desc, 1, ST_BAD_CODE);
          end
          2: begin
            desc.llr_len = desc.llr_len + 1;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          3: begin
            desc.short_start = 16'd190;
            desc.short_len   = 16'd8;
            desc.llr_len     = 32'((384 - desc.punct_len - 8) * 6);
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          4: begin
            desc.job_type = DESC_TYPE_ENCODE;
            submit(ring, slot_of[ring], desc, 1, ST_NOT_ENCODABLE);
          end
          6, 7: submit(ring, slot_of[ring], enc_desc(jobs_total, 3), 0, ST_OK);
          8: begin
            desc = enc_desc(jobs_total, 3);
            desc.llr_addr[3] = 1'b1;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          9: begin
            desc = enc_desc(jobs_total, 3);
            desc.dec_addr[1] = 1'b1;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          10: submit(ring, slot_of[ring], enc_desc(jobs_total, 4), 1, ST_NOT_ENCODABLE);
          11: submit(ring, slot_of[ring], enc_desc(jobs_total, 7), 1, ST_BAD_CODE);
          12: begin
            desc = enc_desc(jobs_total, 3);
            desc.llr_len = 32'd63;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          13: begin
            desc = enc_desc(jobs_total, 3);
            desc.code = 8'h13;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          14: begin
            desc.job_type = 8'd2;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          5: begin
            desc.dec_addr[2] = 1'b1;
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          15: begin
            desc = good_desc(jobs_total, 5);
            desc.nm = 8'($urandom_range(17, 32));
            submit(ring, slot_of[ring], desc, 1, ST_INVALID);
          end
          16, 17: submit(ring, slot_of[ring], good_desc(jobs_total, 5), 0, ST_OK);
          18, 19: submit(ring, slot_of[ring], good_desc(jobs_total, 6), 0, ST_OK);
          default: submit(ring, slot_of[ring], desc, 0, ST_OK);
        endcase
        slot_of[ring]++;
        jobs_total++;
      end
      // Abort one submitted slot while its ring is still off
      if (batch == 0 && slot_of[0] > 0) begin
        foreach (expected[i]) begin
          if (expected[i].ring == 0 && expected[i].slot == slot_of[0] - 1) begin
            expected[i].kind   = 1;
            expected[i].status = ST_ABORTED;
          end
        end
      end
      wr(REG_R0_PROD, 32'(slot_of[0]));
      wr(REG_R1_PROD, 32'(slot_of[1]));
      if (batch == 0 && slot_of[0] > 0) wr(REG_ABORT, 32'(slot_of[0] - 1));
      wr(REG_CTRL, 32'h3);
      // Table writes while the batch is validated
      repeat (8) begin
        wr(table_addr($urandom_range(0, 1), $urandom_range(0, 2), $urandom_range(0, 4)),
           $urandom());
      end
      // Let the batch drain, then rewind the rings for the next one
      begin
        int polls;
        polls = 0;
        do begin
          rd(REG_STATUS, data);
          polls++;
        end while (!data[STATUS_IDLE] && polls < 2000);
        check(data[STATUS_IDLE], "jobs drain");
      end
      expect_reg(REG_R0_CONS, 32'(slot_of[0]), "ring 0 consumer after completions");
      expect_reg(REG_R1_CONS, 32'(slot_of[1]), "ring 1 consumer after completions");
      check_records(jobs_total);
      check_counters("status counter after a batch");
      rd(REG_CQ_PROD, data);
      wr(REG_CQ_CONS, data);
      wr(REG_CTRL, 0);
      write_and_read(REG_R0_SIZE, 3, REG_R0_CONS, data);
      check(data == 0, $sformatf("R0_CONS read beside its size write got %0d", data));
      write_and_read(REG_R1_SIZE, 2, REG_R1_CONS, data);
      check(data == 0, $sformatf("R1_CONS read beside its size write got %0d", data));
      expect_reg(REG_R0_CONS, 0, "ring reset by size write");
      slot_of = '{0, 0};
      // Keep the expectation list aligned with the next batch
      records.delete();
      expected.delete();
      jobs_total = 0;
    end

    // Entries written beside validation step 2: rounds of seven jobs on one
    // entry while the host rewrites it, until both edges have been met
    begin
      int rounds;
      int bank;
      int nm;
      rounds       = 0;
      backpressure = 0;
      while ((written_at_step2 == 0 || written_after_step2 == 0) && rounds < 20) begin
        rewind();
        wr(REG_CQ_SIZE, 6);
        bank = $urandom_range(0, 1);
        nm   = $urandom_range(4, 32);
        for (int slot = 0; slot < 7; slot++) begin
          desc_t desc;
          desc         = good_desc(1000 + rounds * 7 + slot, 2);
          desc.nm      = 8'(nm);
          desc.min_max = 1'(bank);
          if (desc.sym_out) desc.sym_k = 8'($urandom_range(1, nm));
          submit(0, slot, desc, 0, ST_OK);
        end
        wr(REG_R0_PROD, 7);
        wr(REG_CTRL, 32'h1);
        repeat (60) wr(table_addr(bank, 1, nm / 8), $urandom());
        drain_and_check(7, "entry written beside step 2");
        rounds++;
      end
      backpressure = 30;
      check(written_at_step2 > 0, "no job had its entry written in the cycle of step 2");
      check(written_after_step2 > 0, "no job had its entry written in the cycle after step 2");
      rewind();
      wr(REG_CQ_SIZE, 6);
    end

    // Symbol output fields: every variant in each round, with the code
    // invalid in odd rounds for the variants that separate steps 1 and 3
    begin
      int sym_step1_fail;
      int sym_step3_fail;
      int sym_code_first;
      int sym_ok;
      sym_step1_fail = 0;
      sym_step3_fail = 0;
      sym_code_first = 0;
      sym_ok         = 0;
      for (int round = 0; round < 4; round++) begin
        for (int slot = 0; slot < 7; slot++) begin
          desc_t   desc;
          status_e want;
          bit      code_valid;
          desc       = sym_variant(good_desc(1500 + round * 7 + slot, 2), slot);
          code_valid = !((round % 2 == 1) && (slot inside {3, 4}));
          if (!code_valid) desc.code = 8'd7;
          want = sym_model_status(desc, code_valid);
          if (want == ST_OK) begin
            submit(0, slot, desc, 0, ST_OK);
            if (desc.sym_out) sym_ok++;
          end else begin
            submit(0, slot, desc, 1, want);
          end
          if (want == ST_INVALID && code_valid && desc.sym_k <= 32 && desc.sym_k > desc.nm) begin
            sym_step3_fail++;
          end else if (want == ST_INVALID) begin
            sym_step1_fail++;
          end
          if (want == ST_BAD_CODE && desc.sym_k > desc.nm) sym_code_first++;
        end
        wr(REG_R0_PROD, 7);
        wr(REG_CTRL, 32'h1);
        drain_and_check(7, "symbol output fields");
        rewind();
        wr(REG_CQ_SIZE, 6);
      end
      check(sym_step1_fail > 0 && sym_step3_fail > 0 && sym_code_first > 0 && sym_ok > 0, $sformatf(
            "symbol output cases: %0d step 1, %0d step 3, %0d code first, %0d passed",
            sym_step1_fail,
            sym_step3_fail,
            sym_code_first,
            sym_ok
            ));
    end

    // Encode jobs aborted in each place
    begin
      int slot;
      int seq;
      // In the ring before its descriptor is read
      submit(0, 0, enc_desc(700, 3), 1, ST_ABORTED);
      wr(REG_R0_PROD, 1);
      wr(REG_ABORT, 0);
      wr(REG_CTRL, 32'h1);
      drain_and_check(1, "abort in the ring");
      record_seq(0, seq);
      check(!enc_got(seq), "encode job aborted in the ring reached the encoder");

      // In the queue behind a decode job that waits for its engine
      rewind();
      dec_hold = 1;
      submit(0, 0, good_desc(701, 2), 0, ST_OK);
      submit(0, 1, enc_desc(702, 3), 1, ST_ABORTED);
      wr(REG_CTRL, 32'h1);
      wr(REG_R0_PROD, 2);
      repeat (100) @(posedge clk);
      wr(REG_ABORT, 1);
      repeat (20) @(posedge clk);
      dec_hold = 0;
      drain_and_check(2, "abort in the queue");
      record_seq(1, seq);
      check(!enc_got(seq), "encode job aborted in the queue reached the encoder");
      check(!abort_sent(seq), "abort sent for a job that was never dispatched");

      // Offered to the encoder, which holds it off
      rewind();
      enc_hold = 1;
      submit(0, 0, enc_desc(703, 3), 1, ST_ABORTED);
      wr(REG_CTRL, 32'h1);
      wr(REG_R0_PROD, 1);
      repeat (60) @(posedge clk);
      wr(REG_ABORT, 0);
      repeat (20) @(posedge clk);
      enc_hold = 0;
      drain_and_check(1, "abort while offered to the encoder");
      record_seq(0, seq);
      check(enc_got(seq), "offered encode job not handed over after its abort");
      check(enc_got_aborted(seq), "offered encode job handed over without its abort");
      check(abort_sent(seq), "no abort sent to the encoder");

      // In the encoder, which holds the job long enough for the abort to meet it
      rewind();
      enc_due_min = 1000;
      enc_due_max = 3000;
      submit(0, 0, enc_desc(704, 3), 1, ST_ABORTED);
      wr(REG_CTRL, 32'h1);
      wr(REG_R0_PROD, 1);
      repeat (80) @(posedge clk);
      check(enc_engine.size() == 1, "encode job not in the encoder");
      wr(REG_ABORT, 0);
      drain_and_check(1, "abort in the encoder");
      record_seq(0, seq);
      check(abort_sent(seq), "no abort sent to the encoder");
      check(!enc_got_aborted(seq), "encode job aborted after its take was handed over aborted");

      // After its record, ignored
      rewind();
      enc_due_min = 5;
      enc_due_max = 20;
      submit(0, 0, enc_desc(705, 3), 0, ST_OK);
      wr(REG_CTRL, 32'h1);
      wr(REG_R0_PROD, 1);
      drain_and_check(1, "encode job before a late abort");
      record_seq(0, seq);
      wr(REG_ABORT, 0);
      repeat (40) @(posedge clk);
      check(!abort_sent(seq), "abort sent after the record");
      check(records.size() == 1, "late abort wrote a record");
      enc_due_max = 60;
      rewind();
      // Let the coalescing timer signal the last completions
      repeat (300) @(posedge clk);
    end

    // Interrupt and counters
    expect_reg(REG_IRQ_STATUS, 32'h1, "completion interrupt pending");
    check(irq, "irq asserted");
    wr(REG_IRQ_STATUS, 32'h1);
    rd(REG_IRQ_STATUS, data);
    check(data[0] == 1'b0, "W1C clears the completion bit");
    rd(REG_CNT_DONE, data);
    check(data > 0, "done counter");
    wr(REG_CTRL, 32'(1) << CTRL_CNT_CLEAR);
    counts_expected = '{default: 0};
    check_counters("counters cleared");

    // Size writes and lowered coalescing settings, each met by a read
    // performed in the first cycle of the write response
    wr(REG_IRQ_STATUS, 32'h1);
    wr(REG_IRQ_TIMER, 0);
    wr(REG_IRQ_COUNT, 4);
    wr(REG_CQ_SIZE, 2);
    for (int round = 0; round < 2; round++) begin
      for (int slot = 0; slot < 3; slot++) begin
        submit(0, slot, good_desc(910 + round * 3 + slot, 2), 0, ST_OK);
      end
      wr(REG_R0_PROD, 3);
      wr(REG_CTRL, 32'h1);
      drain_and_check(3, "jobs before a resize");
      expect_reg(REG_CQ_PROD, 3, "completion ring one short of a wrap");
      expect_reg(REG_R0_CONS, 3, "ring 0 consumer before its size write");
      wr(REG_CQ_CONS, 3);
      wr(REG_CTRL, 0);

      // Three completions pending, below IRQ_COUNT and with no timer
      repeat (100) @(posedge clk);
      expect_reg(REG_IRQ_STATUS, 0, "three completions below the count");
      if (round == 0) begin
        write_and_read(REG_IRQ_COUNT, 2, REG_IRQ_STATUS, data);
        check(data == 32'h1, $sformatf("IRQ_STATUS beside a lowered IRQ_COUNT got %0d", data));
        check(irq, "irq after IRQ_COUNT lowered below the pending count");
        wr(REG_IRQ_STATUS, 32'h1);
        repeat (50) @(posedge clk);
        expect_reg(REG_IRQ_STATUS, 0, "count cleared by the event of a lowered IRQ_COUNT");
        wr(REG_IRQ_COUNT, 255);
      end else begin
        write_and_read(REG_IRQ_TIMER, 20, REG_IRQ_STATUS, data);
        check(data == 32'h1, $sformatf("IRQ_STATUS beside a lowered IRQ_TIMER got %0d", data));
        wr(REG_IRQ_STATUS, 32'h1);
        wr(REG_IRQ_TIMER, 0);
        wr(REG_IRQ_COUNT, 1);
      end

      write_and_read(REG_R0_SIZE, 3, REG_R0_CONS, data);
      check(data == 0, $sformatf("R0_CONS read beside its size write got %0d", data));
      if (round == 0) begin
        write_and_read(REG_CQ_SIZE, 2, REG_STATUS, data);
        check(data == 32'h2, $sformatf("STATUS read beside a CQ_SIZE write got %08h", data));
      end else begin
        write_and_read(REG_CQ_SIZE, 2, REG_CQ_PROD, data);
        check(data == 0, $sformatf("CQ_PROD read beside a CQ_SIZE write got %0d", data));
      end
      records.delete();
      expected.delete();
    end

    // A busy slot refuses window writes and commits
    engine_hold = 1;
    put_desc(RING_BASE[0], good_desc(900, 2));
    wr(REG_R0_PROD, 1);
    wr(REG_CTRL, 32'h1);
    repeat (50) @(posedge clk);
    load_code(2);
    wr(REG_CT_COMMIT, 32'(1) << 2);
    repeat (400) @(posedge clk);
    expect_reg(REG_CT_BUSY, 32'(1) << 2, "old slot held by the job");
    wr(REG_CT_SEL, 32'(2));
    wr(REG_CT_DATA, 0, SLVERR);
    wr(REG_CT_COMMIT, 32'(1) << 2, SLVERR);
    engine_hold = 0;
    wait_not_busy(2);
    wr(REG_CT_SEL, 32'(2));
    wr(REG_CT_DATA, 0, OKAY);

    // A failed record write halts completions and raises the error interrupt
    fail_next_record = 1;
    put_desc(RING_BASE[0] + 64, good_desc(901, 2));
    wr(REG_R0_PROD, 2);
    repeat (600) @(posedge clk);
    rd(REG_STATUS, data);
    check(data[STATUS_GLOBAL_ERR], "global error after failed record");
    rd(REG_IRQ_STATUS, data);
    check(data[IRQ_ERR], "error interrupt");
    expect_reg(REG_R0_CONS, 1, "consumer index held at the failed record");

    // Reset in mid-traffic, then an access in the first cycle after it
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    axil_read(REG_STATUS, data, resp);
    check(resp == OKAY && data == 32'h6, "status after reset");
    expect_reg(REG_CT_VALID, 0, "codes invalid after reset");
    check(tables == reset_tables(), "table model after reset");
    check_tables("offset tables after a reset in mid-traffic");

    check(encode_min_max > 0, "no encode descriptor with MIN_MAX set was submitted");
    check(encode_checked > 0, "no encode job left validation");
    check(sym_jobs_checked > 0, "no decode job with SYM_OUT reached the decoder");
    $display(
        "regs: %0d encode descriptors with MIN_MAX, %0d jobs with their entry written at step 2, %0d after it",
        encode_min_max, written_at_step2, written_after_step2);

    if (errors == 0) begin
      $display("PASS regs (%0d checks)", checks);
    end else begin
      $display("FAIL regs: %0d errors", errors);
      $error("regs failed");
    end
    $finish;
  end

endmodule
