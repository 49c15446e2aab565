// ============================================================================
// bxb_dma.sv : AXI4 master DMA for read and write clients
// ============================================================================

module bxb_dma #(
    parameter  bxb_pkg::cfg_t CFG              = bxb_pkg::CFG_DEFAULT,
    parameter  int unsigned   RD_CLIENTS       = 4,
    parameter  int unsigned   WR_CLIENTS       = 4,
    parameter  int unsigned   SOFT_RD_CLIENT   = 2,
    parameter  int unsigned   SOFT_WR_CLIENT   = 0,
    parameter  int unsigned   RD_SLOTS         = 8,
    parameter  int unsigned   RD_CLIENT_BURSTS = 4,
    parameter  int unsigned   WR_CLIENT_BURSTS = 8,
    parameter  type           CMD_T            = bxb_pkg::dma_cmd_t,
    parameter  type           RDATA_T          = bxb_pkg::dma_rdata_t,
    parameter  type           WDATA_T          = bxb_pkg::dma_wdata_t,
    parameter  type           WRSP_T           = bxb_pkg::dma_wrsp_t,
    localparam int unsigned   ID_W             = bxb_pkg::AXI_ID_W,
    localparam int unsigned   ADDR_W           = bxb_pkg::AXI_ADDR_W,
    localparam int unsigned   DATA_W           = bxb_pkg::AXI_DATA_W,
    localparam int unsigned   STRB_W           = DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic   rd_cmd_valid [RD_CLIENTS],
    output logic   rd_cmd_ready [RD_CLIENTS],
    input  CMD_T   rd_cmd       [RD_CLIENTS],
    output logic   rd_data_valid[RD_CLIENTS],
    input  logic   rd_data_ready[RD_CLIENTS],
    output RDATA_T rd_data      [RD_CLIENTS],
    input  logic   rd_abort     [RD_CLIENTS],
    output logic   rd_drained   [RD_CLIENTS],

    // Write clients
    input  logic   wr_cmd_valid [WR_CLIENTS],
    output logic   wr_cmd_ready [WR_CLIENTS],
    input  CMD_T   wr_cmd       [WR_CLIENTS],
    input  logic   wr_data_valid[WR_CLIENTS],
    output logic   wr_data_ready[WR_CLIENTS],
    input  WDATA_T wr_data      [WR_CLIENTS],
    output logic   wr_rsp_valid [WR_CLIENTS],
    input  logic   wr_rsp_ready [WR_CLIENTS],
    output WRSP_T  wr_rsp       [WR_CLIENTS],
    input  logic   wr_abort     [WR_CLIENTS],
    output logic   wr_drained   [WR_CLIENTS],

    // AXI4 master
    output logic [  ID_W-1:0] m_axi_awid,
    output logic [ADDR_W-1:0] m_axi_awaddr,
    output logic [       7:0] m_axi_awlen,
    output logic [       2:0] m_axi_awsize,
    output logic [       1:0] m_axi_awburst,
    output logic [       3:0] m_axi_awcache,
    output logic [       2:0] m_axi_awprot,
    output logic              m_axi_awvalid,
    input  logic              m_axi_awready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [STRB_W-1:0] m_axi_wstrb,
    output logic              m_axi_wlast,
    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    input  logic [  ID_W-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    output logic [  ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  logic [  ID_W-1:0] m_axi_rid,
    input  logic [DATA_W-1:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready
);

  localparam logic [2:0] AXI_SIZE = 3'($clog2(bxb_pkg::DMA_BEAT_BYTES));
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  logic live;
  logic rd_hold          [RD_CLIENTS];
  logic wr_busy          [WR_CLIENTS];
  logic rd_abort_q       [RD_CLIENTS];
  logic wr_abort_q       [WR_CLIENTS];
  logic rd_engine_drained[RD_CLIENTS];
  logic wr_engine_drained[WR_CLIENTS];

  // ==========================================================================
  // Start-up
  // ==========================================================================
  // Every ready and request stays low in the cycle reset is released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // ==========================================================================
  // Aborts
  // ==========================================================================
  // The abort inputs are registered because they fan out into the issue
  // arbiters. An abort therefore acts one cycle after it is raised, and
  // drained also needs the abort input still high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < RD_CLIENTS; client++) begin
        rd_abort_q[client] <= 1'b0;
      end
      for (int client = 0; client < WR_CLIENTS; client++) begin
        wr_abort_q[client] <= 1'b0;
      end
    end else begin
      rd_abort_q <= rd_abort;
      wr_abort_q <= wr_abort;
    end
  end

  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_rd_drained
    assign rd_drained[client] = rd_engine_drained[client] && rd_abort[client];
  end

  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_wr_drained
    assign wr_drained[client] = wr_engine_drained[client] && wr_abort[client];
  end

  // ==========================================================================
  // Soft buffer ordering
  // ==========================================================================
  // A soft-in read command waits while a soft-out write command is still in
  // the splitter or has a burst without its B response. Earlier jobs' combined
  // buffers are then in memory before a later job reads them back.
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_hold
    if (client == SOFT_RD_CLIENT && SOFT_WR_CLIENT < WR_CLIENTS) begin : g_soft
      assign rd_hold[client] = wr_busy[SOFT_WR_CLIENT];
    end else begin : g_free
      assign rd_hold[client] = 1'b0;
    end
  end

  // ==========================================================================
  // Engines
  // ==========================================================================
  bxb_dma_rd #(
      .CLIENTS      (RD_CLIENTS),
      .SLOTS        (RD_SLOTS),
      .CLIENT_BURSTS(RD_CLIENT_BURSTS),
      .CMD_T        (CMD_T),
      .RDATA_T      (RDATA_T)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .cmd_valid    (rd_cmd_valid),
      .cmd_ready    (rd_cmd_ready),
      .cmd          (rd_cmd),
      .hold         (rd_hold),
      .data_valid   (rd_data_valid),
      .data_ready   (rd_data_ready),
      .data         (rd_data),
      .abort        (rd_abort_q),
      .drained      (rd_engine_drained),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  bxb_dma_wr #(
      .CLIENTS      (WR_CLIENTS),
      .CLIENT_BURSTS(WR_CLIENT_BURSTS),
      .CMD_T        (CMD_T),
      .WDATA_T      (WDATA_T),
      .WRSP_T       (WRSP_T)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .cmd_valid    (wr_cmd_valid),
      .cmd_ready    (wr_cmd_ready),
      .cmd          (wr_cmd),
      .data_valid   (wr_data_valid),
      .data_ready   (wr_data_ready),
      .data         (wr_data),
      .rsp_valid    (wr_rsp_valid),
      .rsp_ready    (wr_rsp_ready),
      .rsp          (wr_rsp),
      .abort        (wr_abort_q),
      .drained      (wr_engine_drained),
      .busy         (wr_busy),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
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
      .m_axi_bready (m_axi_bready)
  );

  assign m_axi_arsize  = AXI_SIZE;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;
  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================
  initial begin
    assert (RD_CLIENTS >= 1 && RD_CLIENTS <= 2 ** ID_W && WR_CLIENTS >= 1 &&
            WR_CLIENTS <= 2 ** ID_W)
    else $fatal(1, "bxb_dma: client count does not fit the AXI ID");
    assert (RD_SLOTS >= 2 && 2 ** $clog2(RD_SLOTS) == RD_SLOTS)
    else $fatal(1, "bxb_dma: read slots must be a power of two");
    assert (RD_CLIENT_BURSTS < RD_SLOTS)
    else $fatal(1, "bxb_dma: one read client could take every slot");
    assert (CFG.jobs_max >= 1)
    else $fatal(1, "bxb_dma: configuration without jobs");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // The AR and AW channels are held stable by bxb_dma_issue, which checks them
`ifndef SYNTHESIS
  // Reset is sampled here to check the outputs it must keep quiet
  /* verilator lint_off SYNCASYNCNET */
  a_quiet_after_reset :
  assert property (@(posedge clk) !live |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
  else $error("bxb_dma: AXI request or ready in reset or in the cycle after it");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("bxb_dma: W changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
