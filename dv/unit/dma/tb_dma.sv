// ============================================================================
// tb_dma.sv : DMA testbench against the AXI memory model
// ============================================================================

module tb_dma;

  import bxb_pkg::*;

  localparam int unsigned RD = 4;
  localparam int unsigned WR = 5;  // write clients of bxb_top
  localparam int unsigned SOFT_RD = 2;
  localparam int unsigned SOFT_WR = 0;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned CYCLES_MAX = 600000;
  localparam int unsigned PHASE_CYCLES_MAX = 100000;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned STRB_W = AXI_DATA_W / 8;
  localparam int unsigned THROUGHPUT_BEATS = 1024;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] data_t;

  typedef struct {
    addr_t addr;
    bit    last;
  } beat_expect_t;

  typedef struct {
    addr_t       addr;
    int unsigned len;
    bit          cmd_last;
  } burst_expect_t;

  typedef struct {
    addr_t addr;
    data_t data;
    bit    last;
  } write_beat_t;

  // ==========================================================================
  // DUT and memory
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;

  logic                        rd_cmd_valid  [RD];
  logic                        rd_cmd_ready  [RD];
  dma_cmd_t                    rd_cmd        [RD];
  logic                        rd_data_valid [RD];
  logic                        rd_data_ready [RD];
  dma_rdata_t                  rd_data       [RD];
  logic                        rd_abort      [RD];
  logic                        rd_drained    [RD];
  logic                        wr_cmd_valid  [WR];
  logic                        wr_cmd_ready  [WR];
  dma_cmd_t                    wr_cmd        [WR];
  logic                        wr_data_valid [WR];
  logic                        wr_data_ready [WR];
  dma_wdata_t                  wr_data       [WR];
  logic                        wr_rsp_valid  [WR];
  logic                        wr_rsp_ready  [WR];
  dma_wrsp_t                   wr_rsp        [WR];
  logic                        wr_abort      [WR];
  logic                        wr_drained    [WR];

  logic       [  AXI_ID_W-1:0] m_axi_awid;
  logic       [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic       [           7:0] m_axi_awlen;
  logic       [           2:0] m_axi_awsize;
  logic       [           1:0] m_axi_awburst;
  logic       [           3:0] m_axi_awcache;
  logic       [           2:0] m_axi_awprot;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic       [AXI_DATA_W-1:0] m_axi_wdata;
  logic       [    STRB_W-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic       [  AXI_ID_W-1:0] m_axi_bid;
  logic       [           1:0] m_axi_bresp;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic       [  AXI_ID_W-1:0] m_axi_arid;
  logic       [AXI_ADDR_W-1:0] m_axi_araddr;
  logic       [           7:0] m_axi_arlen;
  logic       [           2:0] m_axi_arsize;
  logic       [           1:0] m_axi_arburst;
  logic       [           3:0] m_axi_arcache;
  logic       [           2:0] m_axi_arprot;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic       [  AXI_ID_W-1:0] m_axi_rid;
  logic       [AXI_DATA_W-1:0] m_axi_rdata;
  logic       [           1:0] m_axi_rresp;
  logic                        m_axi_rlast;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;

  bxb_dma #(
      .RD_CLIENTS    (RD),
      .WR_CLIENTS    (WR),
      .SOFT_RD_CLIENT(SOFT_RD),
      .SOFT_WR_CLIENT(SOFT_WR),
      .RD_SLOTS      (SLOTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd       (rd_cmd),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .rd_abort     (rd_abort),
      .rd_drained   (rd_drained),
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd       (wr_cmd),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .wr_rsp       (wr_rsp),
      .wr_abort     (wr_abort),
      .wr_drained   (wr_drained),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  bxb_axi_mem #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int unsigned          errors;
  int unsigned          cycle;
  logic          [31:0] rng;
  logic                 live_q;

  // Stimulus settings per client, percent
  int unsigned          rd_cmd_pct       [    RD];
  int unsigned          rd_ready_pct     [    RD];
  int unsigned          wr_cmd_pct       [    WR];
  int unsigned          wr_data_pct      [    WR];
  int unsigned          wr_rsp_pct       [    WR];

  // Work and expectations
  dma_cmd_t             rd_todo          [    RD] [$];
  dma_cmd_t             wr_todo          [    WR] [$];
  beat_expect_t         rd_expect        [    RD] [$];
  burst_expect_t        ar_expect        [    RD] [$];
  burst_expect_t        aw_expect        [    WR] [$];
  burst_expect_t        b_expect         [    WR] [$];
  write_beat_t          wr_beats         [    WR] [$];
  bit                   rsp_expect       [    WR] [$];
  bit                   err_sum          [    WR];
  // Written by the clients, consumed by the B monitor
  /* verilator lint_off MULTIDRIVENPROC */
  data_t                sent             [addr_t];
  /* verilator lint_on MULTIDRIVENPROC */
  data_t                image            [addr_t];
  addr_t                wr_current       [    WR];

  // Abort requests, and the aborts as the DMA sees them a cycle later
  bit                   rd_abort_req     [    RD];
  bit                   wr_abort_req     [    WR];
  logic                 rd_abort_q       [    RD];
  logic                 wr_abort_q       [    WR];

  // Measurements
  int unsigned          rd_beats         [    RD];
  int unsigned          rd_err_beats;
  int unsigned          wr_responses     [    WR];
  int unsigned          wr_err_responses;
  int unsigned          rd_first_cycle   [    RD];
  int unsigned          rd_last_cycle    [    RD];
  int unsigned          ar_first_cycle   [    RD];
  int unsigned          b_last_cycle     [    WR];
  int unsigned          rd_cmd_cycle     [    RD];
  int unsigned          wr_cmd_taken     [    WR];
  int unsigned          quiet_checks;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Client numbers are plain integers, wider than the arrays they select
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic fail(input string what);
    errors++;
    $error("dma: %s", what);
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

  function automatic data_t random_data();
    data_t value;
    for (int unsigned part = 0; part < AXI_DATA_W / 32; part++) begin
      value[part*32+:32] = next_random();
    end
    return value;
  endfunction

  // Bursts of at most 16 beats that stay inside one 4 KB page
  function automatic int unsigned burst_beats(logic [11:0] offset, int unsigned beats);
    int unsigned room;
    room = (4096 - int'(offset)) / BEAT_BYTES;
    return (beats < 16) ? ((beats < room) ? beats : room) : ((16 < room) ? 16 : room);
  endfunction

  function automatic void expect_read(int unsigned client, dma_cmd_t command);
    addr_t       addr;
    int unsigned left;
    for (int unsigned beat = 0; beat < 32'(command.beats); beat++) begin
      beat_expect_t entry;
      entry.addr = command.addr + addr_t'(beat * BEAT_BYTES);
      entry.last = (beat + 1 == 32'(command.beats));
      rd_expect[client].push_back(entry);
    end
    addr = command.addr;
    left = 32'(command.beats);
    while (left != 0) begin
      burst_expect_t burst;
      int unsigned   run;
      run            = burst_beats(addr[11:0], left);
      burst.addr     = addr;
      burst.len      = run - 1;
      burst.cmd_last = (run == left);
      ar_expect[client].push_back(burst);
      addr += addr_t'(run * BEAT_BYTES);
      left -= run;
    end
  endfunction

  function automatic void expect_write(int unsigned client, dma_cmd_t command);
    addr_t       addr;
    int unsigned left;
    for (int unsigned beat = 0; beat < 32'(command.beats); beat++) begin
      write_beat_t entry;
      entry.addr = command.addr + addr_t'(beat * BEAT_BYTES);
      entry.data = random_data();
      entry.last = (beat + 1 == 32'(command.beats));
      wr_beats[client].push_back(entry);
    end
    addr = command.addr;
    left = 32'(command.beats);
    while (left != 0) begin
      burst_expect_t burst;
      int unsigned   run;
      run            = burst_beats(addr[11:0], left);
      burst.addr     = addr;
      burst.len      = run - 1;
      burst.cmd_last = (run == left);
      aw_expect[client].push_back(burst);
      addr += addr_t'(run * BEAT_BYTES);
      left -= run;
    end
  endfunction

  function automatic void queue_read(int unsigned client, addr_t addr, int unsigned beats);
    dma_cmd_t command;
    command.addr  = addr;
    command.beats = DMA_BEATS_W'(beats);
    rd_todo[client].push_back(command);
  endfunction

  // The image holds the memory before the write; it changes only on OKAY
  function automatic void queue_write(int unsigned client, addr_t addr, int unsigned beats);
    dma_cmd_t command;
    command.addr  = addr;
    command.beats = DMA_BEATS_W'(beats);
    wr_todo[client].push_back(command);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      addr_t where;
      where = addr + addr_t'(beat * BEAT_BYTES);
      if (!image.exists(where)) begin
        image[where] = u_mem.peek(where);
      end
    end
  endfunction

  // Read and write areas of each client never overlap
  function automatic addr_t read_area(int unsigned client);
    return 64'h0000_0010_0000_0000 + (addr_t'(client) << 28);
  endfunction

  function automatic addr_t write_area(int unsigned client);
    return 64'h0000_0020_0000_0000 + (addr_t'(client) << 28);
  endfunction

  // One megabyte per command so that commands of a client never overlap,
  // and often just below a 4 KB boundary
  function automatic addr_t random_offset(int unsigned index);
    addr_t page;
    page = (addr_t'(index) << 20) + (addr_t'(pick(0, 200)) << 12);
    if (chance(50)) begin
      return page + addr_t'(4096 - BEAT_BYTES * pick(1, 20));
    end
    return page + addr_t'(BEAT_BYTES * pick(0, 255));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Clock, watchdog and reset checks
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES_MAX) begin
      $display("FAIL dma: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned client = 0; client < RD; client++) begin
        rd_abort_q[client] <= 1'b0;
      end
      for (int unsigned client = 0; client < WR; client++) begin
        wr_abort_q[client] <= 1'b0;
      end
    end else begin
      rd_abort_q <= rd_abort;
      wr_abort_q <= wr_abort;
    end
  end

  // No AXI request or ready in reset and in the cycle it is released
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!live_q) begin
      quiet_checks++;
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
          m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0) begin
        fail($sformatf(
             "AXI valid or ready in reset or in the release cycle (%b%b%b%b%b)",
             m_axi_arvalid,
             m_axi_awvalid,
             m_axi_wvalid,
             m_axi_rready,
             m_axi_bready
             ));
      end
      for (int unsigned client = 0; client < RD; client++) begin
        if (rd_cmd_ready[client] !== 1'b0) begin
          fail("read command ready in reset or in the release cycle");
        end
      end
    end
  end

  // ==========================================================================
  // Read clients
  // ==========================================================================
  for (genvar client = 0; client < RD; client++) begin : g_rd
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_cmd_valid[client]  <= 1'b0;
        rd_data_ready[client] <= 1'b0;
        rd_abort[client]      <= 1'b0;
        rd_expect[client].delete();
        ar_expect[client].delete();
        rd_abort_req[client] = 1'b0;
      end else begin
        // Command
        if (rd_cmd_valid[client] && rd_cmd_ready[client]) begin
          if (!rd_abort_q[client]) begin
            expect_read(client, rd_cmd[client]);
          end
          rd_cmd_cycle[client] = cycle;
          rd_cmd_valid[client] <= 1'b0;
        end
        if ((!rd_cmd_valid[client] || rd_cmd_ready[client]) && !rd_abort[client] &&
            !rd_abort_q[client] &&
            rd_todo[client].size() != 0 && chance(
                rd_cmd_pct[client]
            )) begin
          rd_cmd[client]       <= rd_todo[client].pop_front();
          rd_cmd_valid[client] <= 1'b1;
        end

        // Data
        if (rd_data_valid[client] && rd_data_ready[client]) begin
          if (rd_expect[client].size() == 0) begin
            fail($sformatf("read client %0d: beat with none expected", client));
          end else if (u_mem.r_size(AXI_ID_W'(client)) == 0) begin
            fail($sformatf("read client %0d: beat the memory never sent", client));
          end else begin
            beat_expect_t          expected;
            addr_t                 sent_addr;
            logic            [1:0] sent_resp;
            int unsigned           sent_len;
            longint unsigned       sent_cycle;
            expected = rd_expect[client].pop_front();
            u_mem.pop_r(AXI_ID_W'(client), sent_addr, sent_len, sent_resp, sent_cycle);
            if (sent_len > 15 || sent_cycle > longint'(cycle)) begin
              fail($sformatf(
                   "read client %0d: log entry of length %0d at cycle %0d",
                   client,
                   sent_len + 1,
                   sent_cycle
                   ));
            end
            if (sent_addr !== expected.addr) begin
              fail($sformatf(
                   "read client %0d: got the beat of %h, expected %h",
                   client,
                   sent_addr,
                   expected.addr
                   ));
            end
            if (rd_data[client].err !== sent_resp[1]) begin
              fail($sformatf(
                   "read client %0d: err %b at %h, response %0d",
                   client,
                   rd_data[client].err,
                   expected.addr,
                   sent_resp
                   ));
            end
            if (!sent_resp[1] && rd_data[client].data !== u_mem.peek(expected.addr)) begin
              fail($sformatf("read client %0d: data at %h", client, expected.addr));
            end
            if (rd_data[client].last !== expected.last) begin
              fail($sformatf(
                   "read client %0d: last %b at %h", client, rd_data[client].last, expected.addr));
            end
            if (rd_beats[client] == 0) begin
              rd_first_cycle[client] = cycle;
            end
            rd_last_cycle[client] = cycle;
            rd_beats[client]++;
            if (sent_resp[1]) begin
              rd_err_beats++;
            end
          end
        end
        rd_data_ready[client] <= chance(rd_ready_pct[client]);

        // Abort and drain
        if (rd_drained[client] && !rd_abort[client]) begin
          fail($sformatf("read client %0d: drained without an abort", client));
        end
        if (rd_abort[client] && rd_drained[client]) begin
          if (u_mem.rd_outstanding_id[client] != 0) begin
            fail($sformatf(
                 "read client %0d: drained with %0d bursts in memory",
                 client,
                 u_mem.rd_outstanding_id[client]
                 ));
          end
          if (m_axi_arvalid && 32'(m_axi_arid) == client) begin
            fail($sformatf("read client %0d: drained with a read address pending", client));
          end
          rd_expect[client].delete();
          ar_expect[client].delete();
          u_mem.drop_logs(AXI_ID_W'(client));
          rd_abort[client] <= 1'b0;
          rd_abort_req[client] = 1'b0;
        end else if (rd_abort_req[client] && !rd_abort[client]) begin
          rd_abort[client] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Write clients
  // ==========================================================================
  for (genvar client = 0; client < WR; client++) begin : g_wr
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_cmd_valid[client]  <= 1'b0;
        wr_data_valid[client] <= 1'b0;
        wr_rsp_ready[client]  <= 1'b0;
        wr_abort[client]      <= 1'b0;
        wr_beats[client].delete();
        aw_expect[client].delete();
        rsp_expect[client].delete();
        wr_abort_req[client] = 1'b0;
      end else begin
        // Command
        if (wr_cmd_valid[client] && wr_cmd_ready[client]) begin
          if (!wr_abort_q[client]) begin
            expect_write(client, wr_cmd[client]);
          end
          wr_cmd_taken[client]++;
          wr_cmd_valid[client] <= 1'b0;
        end
        if ((!wr_cmd_valid[client] || wr_cmd_ready[client]) && !wr_abort[client] &&
            !wr_abort_q[client] &&
            wr_todo[client].size() != 0 && chance(
                wr_cmd_pct[client]
            )) begin
          wr_cmd[client]       <= wr_todo[client].pop_front();
          wr_cmd_valid[client] <= 1'b1;
        end

        // Data, remembered once handed over outside an abort
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          if (!wr_abort_q[client]) begin
            sent[wr_current[client]] = wr_data[client].data;
          end
          wr_data_valid[client] <= 1'b0;
        end
        if ((!wr_data_valid[client] || wr_data_ready[client]) &&
            wr_beats[client].size() != 0 && chance(
                wr_data_pct[client]
            )) begin
          write_beat_t beat;
          beat = wr_beats[client].pop_front();
          wr_data[client].data  <= beat.data;
          wr_data[client].last  <= beat.last;
          wr_current[client]    <= beat.addr;
          wr_data_valid[client] <= 1'b1;
        end

        // Responses
        if (wr_rsp_valid[client] && wr_rsp_ready[client]) begin
          if (rsp_expect[client].size() == 0) begin
            fail($sformatf("write client %0d: response with none expected", client));
          end else begin
            bit expected;
            expected = rsp_expect[client].pop_front();
            if (wr_rsp[client].err !== expected) begin
              fail($sformatf(
                   "write client %0d: response err %b, expected %b",
                   client,
                   wr_rsp[client].err,
                   expected
                   ));
            end
            wr_responses[client]++;
            if (expected) begin
              wr_err_responses++;
            end
          end
        end
        wr_rsp_ready[client] <= chance(wr_rsp_pct[client]);

        // Abort and drain
        if (wr_drained[client] && !wr_abort[client]) begin
          fail($sformatf("write client %0d: drained without an abort", client));
        end
        if (wr_abort[client] && wr_drained[client]) begin
          if (u_mem.wr_outstanding_id[client] != 0) begin
            fail($sformatf(
                 "write client %0d: drained with %0d responses owed",
                 client,
                 u_mem.wr_outstanding_id[client]
                 ));
          end
          if (m_axi_awvalid && 32'(m_axi_awid) == client) begin
            fail($sformatf("write client %0d: drained with a write address pending", client));
          end
          wr_beats[client].delete();
          aw_expect[client].delete();
          rsp_expect[client].delete();
          err_sum[client] = 1'b0;
          wr_data_valid[client] <= 1'b0;
          wr_abort[client]      <= 1'b0;
          wr_abort_req[client] = 1'b0;
        end else if (wr_abort_req[client] && !wr_abort[client]) begin
          wr_abort[client] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Bus monitors
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned client = 0; client < WR; client++) begin
        b_expect[client].delete();
        err_sum[client] = 1'b0;
      end
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        int unsigned client;
        client = 32'(m_axi_arid);
        if (client >= RD) begin
          fail($sformatf("AR with ID %0d", client));
        end else if (ar_expect[client].size() == 0) begin
          fail($sformatf("AR of client %0d with none expected", client));
        end else begin
          burst_expect_t burst;
          burst = ar_expect[client].pop_front();
          if (m_axi_araddr !== burst.addr || 32'(m_axi_arlen) != burst.len) begin
            fail($sformatf(
                 "AR of client %0d: %h len %0d, expected %h len %0d",
                 client,
                 m_axi_araddr,
                 m_axi_arlen,
                 burst.addr,
                 burst.len
                 ));
          end
          if (ar_first_cycle[client] == 0) begin
            ar_first_cycle[client] = cycle;
          end
        end
        if (m_axi_arcache !== 4'b0011 || m_axi_arprot !== 3'b000) begin
          fail("AR cache or protection");
        end
      end

      if (m_axi_awvalid && m_axi_awready) begin
        int unsigned client;
        client = 32'(m_axi_awid);
        if (client >= WR) begin
          fail($sformatf("AW with ID %0d", client));
        end else if (aw_expect[client].size() == 0) begin
          fail($sformatf("AW of client %0d with none expected", client));
        end else begin
          burst_expect_t burst;
          burst = aw_expect[client].pop_front();
          if (m_axi_awaddr !== burst.addr || 32'(m_axi_awlen) != burst.len) begin
            fail($sformatf(
                 "AW of client %0d: %h len %0d, expected %h len %0d",
                 client,
                 m_axi_awaddr,
                 m_axi_awlen,
                 burst.addr,
                 burst.len
                 ));
          end
          b_expect[client].push_back(burst);
        end
        if (m_axi_awcache !== 4'b0011 || m_axi_awprot !== 3'b000) begin
          fail("AW cache or protection");
        end
      end

      if (m_axi_wvalid && m_axi_wready && m_axi_wstrb !== '1 && m_axi_wstrb !== '0) begin
        fail($sformatf("partial strobes %h", m_axi_wstrb));
      end

      // Memory changes only where the burst got OKAY and the beat was handed over
      if (m_axi_bvalid && m_axi_bready) begin
        int unsigned client;
        client = 32'(m_axi_bid);
        if (client >= WR || b_expect[client].size() == 0) begin
          fail($sformatf("B with ID %0d and no burst outstanding", client));
        end else begin
          burst_expect_t burst;
          burst = b_expect[client].pop_front();
          for (int unsigned beat = 0; beat <= burst.len; beat++) begin
            addr_t where;
            where = burst.addr + addr_t'(beat * BEAT_BYTES);
            if (sent.exists(where)) begin
              if (!m_axi_bresp[1]) begin
                image[where] = sent[where];
              end
              sent.delete(where);
            end
          end
          err_sum[client] = err_sum[client] || m_axi_bresp[1];
          if (burst.cmd_last) begin
            if (!wr_abort_q[client]) begin
              rsp_expect[client].push_back(err_sum[client]);
            end
            err_sum[client] = 1'b0;
          end
          b_last_cycle[client] = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  function automatic bit idle();
    for (int unsigned client = 0; client < RD; client++) begin
      if (rd_todo[client].size() != 0 || rd_expect[client].size() != 0 ||
          ar_expect[client].size() != 0 || rd_cmd_valid[client] || rd_abort[client] ||
          rd_abort_q[client]) begin
        return 1'b0;
      end
    end
    for (int unsigned client = 0; client < WR; client++) begin
      if (wr_todo[client].size() != 0 || wr_beats[client].size() != 0 ||
          aw_expect[client].size() != 0 || b_expect[client].size() != 0 ||
          rsp_expect[client].size() != 0 || wr_cmd_valid[client] || wr_data_valid[client] ||
          wr_abort[client] || wr_abort_q[client]) begin
        return 1'b0;
      end
    end
    return (u_mem.rd_outstanding == 0);
  endfunction

  task automatic wait_idle(input string phase);
    int unsigned waited;
    waited = 0;
    while (!idle()) begin
      @(posedge clk);
      waited++;
      if (waited > PHASE_CYCLES_MAX) begin
        $display("FAIL dma: phase %s did not finish", phase);
        $fatal(1, "phase timeout");
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_image(input string phase);
    int unsigned checked;
    checked = 0;
    foreach (image[where]) begin
      if (u_mem.peek(where) !== image[where]) begin
        fail($sformatf("%s: memory at %h differs from the expected image", phase, where));
      end
      checked++;
    end
    if (sent.size() != 0) begin
      fail($sformatf("%s: %0d written beats never got a response", phase, sent.size()));
    end
    $display("dma: %s done, %0d beats of memory checked", phase, checked);
    image.delete();
  endtask

  task automatic set_rates(input int unsigned low, input int unsigned high);
    for (int unsigned client = 0; client < RD; client++) begin
      rd_cmd_pct[client]   = pick(low, high);
      rd_ready_pct[client] = pick(low, high);
    end
    for (int unsigned client = 0; client < WR; client++) begin
      wr_cmd_pct[client]  = pick(low, high);
      wr_data_pct[client] = pick(low, high);
      wr_rsp_pct[client]  = pick(low, high);
    end
  endtask

  task automatic set_memory(input int unsigned ready_pct, input int unsigned latency_min,
                            input int unsigned latency_max, input bit interleave);
    u_mem.ar_ready_pct   = ready_pct;
    u_mem.aw_ready_pct   = ready_pct;
    u_mem.w_ready_pct    = ready_pct;
    u_mem.r_valid_pct    = ready_pct;
    u_mem.b_valid_pct    = ready_pct;
    u_mem.rd_latency_min = latency_min;
    u_mem.rd_latency_max = latency_max;
    u_mem.wr_latency_min = latency_min;
    u_mem.wr_latency_max = latency_max;
    u_mem.interleave     = interleave;
  endtask

  task automatic random_traffic(input int unsigned commands, input int unsigned beats_max);
    for (int unsigned client = 0; client < RD; client++) begin
      for (int unsigned index = 0; index < commands; index++) begin
        queue_read(client, read_area(client) + random_offset(index), pick(1, beats_max));
      end
    end
    for (int unsigned client = 0; client < WR; client++) begin
      for (int unsigned index = 0; index < commands; index++) begin
        queue_write(client, write_area(client) + random_offset(index), pick(1, beats_max));
      end
    end
  endtask

  task automatic reset_stats();
    for (int unsigned client = 0; client < RD; client++) begin
      rd_beats[client]       = 0;
      ar_first_cycle[client] = 0;
    end
  endtask

  // Directed bursts around page ends and at the longest command
  task automatic phase_basic();
    set_rates(100, 100);
    set_memory(100, 0, 2, 1'b0);
    queue_read(0, read_area(0), 1);
    queue_read(0, read_area(0) + 64'h0ff0, 2);
    queue_read(1, read_area(1) + 64'h1f00, 48);
    queue_read(2, read_area(2) + 64'h2fe0, 17);
    queue_read(3, read_area(3), 4095);
    queue_write(0, write_area(0) + 64'h0ff0, 3);
    queue_write(1, write_area(1), 16);
    queue_write(2, write_area(2) + 64'h3f10, 40);
    queue_write(3, write_area(3) + 64'h1000, 300);
    wait_idle("basic");
    check_image("basic");
  endtask

  task automatic phase_random();
    set_rates(20, 100);
    set_memory(60, 0, 40, 1'b1);
    u_mem.ar_ready_pct = pick(30, 90);
    u_mem.aw_ready_pct = pick(30, 90);
    u_mem.w_ready_pct  = pick(30, 90);
    u_mem.r_valid_pct  = pick(30, 90);
    u_mem.b_valid_pct  = pick(30, 90);
    u_mem.rd_err_pct   = 2;
    u_mem.wr_err_pct   = 3;
    u_mem.add_error_region(read_area(1) + 64'h0010_0000, read_area(1) + 64'h0018_0000, 2'b10);
    u_mem.add_error_region(read_area(3) + 64'h0020_0000, read_area(3) + 64'h0028_0000, 2'b11);
    u_mem.add_error_region(write_area(2) + 64'h0040_0000, write_area(2) + 64'h0050_0000, 2'b10);
    queue_read(1, read_area(1) + 64'h0010_0000 - 64'h100, 40);
    queue_read(3, read_area(3) + 64'h0020_0000 + 64'h200, 20);
    queue_write(2, write_area(2) + 64'h0040_0000 + 64'h80, 33);
    random_traffic(10, 300);
    wait_idle("random");
    check_image("random");
    if (u_mem.interleaves == 0) begin
      fail("R beats of different IDs were never interleaved");
    end
    if (rd_err_beats == 0 || wr_err_responses == 0) begin
      fail("no read or write error was injected");
    end
    $display("dma: %0d interleaved R beats, %0d error beats, %0d error responses",
             u_mem.interleaves, rd_err_beats, wr_err_responses);
    u_mem.rd_err_pct = 0;
    u_mem.wr_err_pct = 0;
    u_mem.clear_error_regions();
  endtask

  // One client against a memory without latency or backpressure
  task automatic phase_throughput();
    int unsigned span;
    set_rates(100, 100);
    set_memory(100, 0, 0, 1'b0);
    reset_stats();
    queue_read(1, read_area(1) + 64'h0004_0000, THROUGHPUT_BEATS);
    wait_idle("throughput");
    span = rd_last_cycle[1] - rd_first_cycle[1] + 1;
    $display(
        "dma: read throughput %0d beats in %0d cycles, first beat %0d cycles after the command",
        rd_beats[1], span, rd_first_cycle[1] - rd_cmd_cycle[1]);
    if (rd_beats[1] != THROUGHPUT_BEATS || span != THROUGHPUT_BEATS) begin
      fail($sformatf("read throughput %0d beats in %0d cycles", rd_beats[1], span));
    end
  endtask

  task automatic phase_outstanding();
    set_rates(100, 100);
    set_memory(100, 150, 150, 1'b0);
    u_mem.rd_outstanding_max = 0;
    for (int unsigned client = 0; client < RD; client++) begin
      queue_read(client, read_area(client) + 64'h0008_0000, 256);
    end
    wait_idle("outstanding");
    $display("dma: %0d read bursts outstanding at most", u_mem.rd_outstanding_max);
    if (u_mem.rd_outstanding_max != SLOTS) begin
      fail($sformatf("%0d read bursts outstanding, expected %0d", u_mem.rd_outstanding_max, SLOTS));
    end
  endtask

  task automatic phase_abort();
    int unsigned waited;
    set_rates(100, 100);
    set_memory(80, 60, 100, 1'b1);
    rd_ready_pct[1] = 50;

    // Read abort with bursts outstanding, another client running beside it
    queue_read(0, read_area(0) + 64'h000c_0000, 400);
    queue_read(1, read_area(1) + 64'h000c_0000, 600);
    waited = 0;
    while (u_mem.rd_outstanding_id[1] < 3 || rd_beats[1] == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        fail("read abort: bursts never outstanding");
        break;
      end
    end
    rd_abort_req[1] = 1'b1;
    queue_read(1, read_area(1) + 64'h000c_4000, 5);
    while (rd_abort_req[1]) begin
      @(posedge clk);
    end
    queue_read(1, read_area(1) + 64'h000d_0000, 70);
    wait_idle("read abort");

    // Write abort with bursts awaiting B and beats still to send
    wr_data_pct[1] = 70;
    queue_write(1, write_area(1) + 64'h000c_0000, 500);
    queue_write(2, write_area(2) + 64'h000c_0000, 200);
    waited = 0;
    while (u_mem.wr_outstanding_id[1] < 2) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        fail("write abort: bursts never outstanding");
        break;
      end
    end
    wr_abort_req[1] = 1'b1;
    while (wr_abort_req[1]) begin
      @(posedge clk);
    end
    queue_write(1, write_area(1) + 64'h000d_0000, 40);
    wait_idle("write abort");
    check_image("abort");
  endtask

  // Soft-in read waits for the soft-out B responses
  task automatic phase_soft_order();
    addr_t       buffer;
    int unsigned taken;
    set_rates(100, 100);
    set_memory(100, 200, 200, 1'b0);
    buffer = write_area(SOFT_WR) + 64'h0010_0000;
    reset_stats();
    taken = wr_cmd_taken[SOFT_WR];
    queue_write(SOFT_WR, buffer, 48);
    while (wr_cmd_taken[SOFT_WR] == taken) begin
      @(posedge clk);
    end
    queue_read(SOFT_RD, buffer, 48);
    wait_idle("soft order");
    $display("dma: soft-in AR at cycle %0d, last soft-out B at cycle %0d", ar_first_cycle[SOFT_RD],
             b_last_cycle[SOFT_WR]);
    if (ar_first_cycle[SOFT_RD] <= b_last_cycle[SOFT_WR]) begin
      fail("soft-in read issued before the soft-out write responses");
    end
    check_image("soft order");

    // Without a soft-out write the read goes at once
    set_memory(100, 0, 0, 1'b0);
    reset_stats();
    queue_read(SOFT_RD, buffer, 4);
    wait_idle("soft free");
    if (ar_first_cycle[SOFT_RD] - rd_cmd_cycle[SOFT_RD] > 4) begin
      fail("soft-in read held with no soft-out write outstanding");
    end
  endtask

  // Reset in mid-traffic, then a command offered in the first cycle after it
  task automatic phase_reset();
    int unsigned quiet_before;
    set_rates(30, 100);
    set_memory(70, 0, 30, 1'b1);
    random_traffic(6, 200);
    repeat (pick(200, 400)) @(posedge clk);
    quiet_before = quiet_checks;
    #3;
    rst_n = 1'b0;
    for (int unsigned client = 0; client < RD; client++) begin
      rd_todo[client].delete();
    end
    for (int unsigned client = 0; client < WR; client++) begin
      wr_todo[client].delete();
    end
    repeat (3) @(posedge clk);
    image.delete();
    sent.delete();
    u_mem.clear_logs();
    set_rates(100, 100);
    set_memory(100, 0, 4, 1'b0);
    reset_stats();
    queue_read(1, read_area(1) + 64'h0030_0000, 20);
    queue_write(3, write_area(3) + 64'h0030_0000, 20);
    #1;
    rst_n = 1'b1;
    wait_idle("after reset");
    check_image("after reset");
    if (rd_beats[1] != 20) begin
      fail($sformatf("after reset: %0d beats read", rd_beats[1]));
    end
    if (quiet_checks - quiet_before < 4) begin
      fail("reset quiet check did not run");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int unsigned seed;
    errors = 0;
    cycle = 0;
    quiet_checks = 0;
    rd_err_beats = 0;
    wr_err_responses = 0;
    seed = $urandom;
    rng = 32'h2545_F491 ^ seed;
    if (rng == 0) begin
      rng = 32'h1;
    end
    u_mem.set_seed(seed + 7);
    for (int unsigned client = 0; client < RD; client++) begin
      rd_cmd[client]       = '0;
      rd_beats[client]     = 0;
      rd_abort_req[client] = 1'b0;
    end
    for (int unsigned client = 0; client < WR; client++) begin
      wr_cmd[client]       = '0;
      wr_data[client]      = '0;
      wr_responses[client] = 0;
      wr_cmd_taken[client] = 0;
      wr_abort_req[client] = 1'b0;
      err_sum[client]      = 1'b0;
      b_last_cycle[client] = 0;
    end
    $display("dma: seed %0d", seed);

    // A falling edge at the start, so the asynchronous reset acts at once
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    phase_basic();
    phase_random();
    phase_throughput();
    phase_outstanding();
    phase_abort();
    phase_soft_order();
    phase_reset();

    if (u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors", u_mem.protocol_errors));
    end
    if (errors == 0) begin
      $display("PASS dma (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL dma: %0d errors", errors);
      $fatal(1, "dma failed");
    end
  end

endmodule
