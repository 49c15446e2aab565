// ============================================================================
// bxb_top.sv : codec subsystem ports and unit connections
// ============================================================================

module bxb_top
  import bxb_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    // Only the register window bits reach the register file
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] s_axil_awaddr,
    input  logic [31:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // AXI4 master
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    output logic irq
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned RESULT_PORTS = 2;

  // DMA clients, the index is the AXI ID
  localparam int unsigned RD_CLIENTS = 4;
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_LLR = 1;
  localparam int unsigned RD_SOFT_IN = 2;
  localparam int unsigned RD_ENC = 3;
  localparam int unsigned WR_CLIENTS = 5;
  localparam int unsigned WR_SOFT_OUT = 0;
  localparam int unsigned WR_DEC = 1;
  localparam int unsigned WR_ENC = 2;
  localparam int unsigned WR_CPL = 3;
  localparam int unsigned WR_SYM = 4;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_core_n;

  bxb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_core_n)
  );

  // ==========================================================================
  // DMA client buses
  // ==========================================================================
  logic                           rd_cmd_valid     [  RD_CLIENTS];
  logic                           rd_cmd_ready     [  RD_CLIENTS];
  dma_cmd_t                       rd_cmd           [  RD_CLIENTS];
  logic                           rd_data_valid    [  RD_CLIENTS];
  logic                           rd_data_ready    [  RD_CLIENTS];
  dma_rdata_t                     rd_data          [  RD_CLIENTS];
  logic                           rd_abort         [  RD_CLIENTS];
  logic                           rd_drained       [  RD_CLIENTS];

  logic                           wr_cmd_valid     [  WR_CLIENTS];
  logic                           wr_cmd_ready     [  WR_CLIENTS];
  dma_cmd_t                       wr_cmd           [  WR_CLIENTS];
  logic                           wr_data_valid    [  WR_CLIENTS];
  logic                           wr_data_ready    [  WR_CLIENTS];
  dma_wdata_t                     wr_data          [  WR_CLIENTS];
  logic                           wr_rsp_valid     [  WR_CLIENTS];
  logic                           wr_rsp_ready     [  WR_CLIENTS];
  dma_wrsp_t                      wr_rsp           [  WR_CLIENTS];
  logic                           wr_abort         [  WR_CLIENTS];
  logic                           wr_drained       [  WR_CLIENTS];

  // ==========================================================================
  // Registers, rings and code table
  // ==========================================================================
  logic                           job_valid;
  logic                           job_ready;
  job_t                           job;
  logic        [RESULT_PORTS-1:0] result_valid;
  result_t                        result           [RESULT_PORTS];
  logic                           abort_valid;
  logic        [       SEQ_W-1:0] abort_seq;
  logic                           ct_req_valid;
  ct_req_t                        ct_req;
  logic                           ct_rsp_valid;
  ct_rsp_t                        ct_rsp;
  logic                           enc_job_valid;
  logic                           enc_job_ready;
  enc_job_t                       enc_job;
  logic                           enc_job_aborted;
  logic                           enc_result_valid;
  logic                           enc_result_ready;
  enc_result_t                    enc_result;
  logic                           enc_ct_req_valid;
  logic                           enc_ct_req_ready;
  enc_ct_req_t                    enc_ct_req;
  logic                           enc_ct_rsp_valid;
  enc_ct_rsp_t                    enc_ct_rsp;

  bxb_regs #(
      .CFG         (CFG),
      .RESULT_PORTS(RESULT_PORTS),
      .job_t       (job_t),
      .result_t    (result_t),
      .dma_cmd_t   (dma_cmd_t),
      .dma_rdata_t (dma_rdata_t),
      .dma_wdata_t (dma_wdata_t),
      .dma_wrsp_t  (dma_wrsp_t),
      .ct_req_t    (ct_req_t),
      .ct_rsp_t    (ct_rsp_t),
      .enc_job_t   (enc_job_t),
      .enc_result_t(enc_result_t),
      .enc_req_t   (enc_ct_req_t),
      .enc_rsp_t   (enc_ct_rsp_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .s_axil_awaddr   (s_axil_awaddr[AXIL_ADDR_W-1:0]),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr[AXIL_ADDR_W-1:0]),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .desc_cmd_valid  (rd_cmd_valid[RD_DESC]),
      .desc_cmd_ready  (rd_cmd_ready[RD_DESC]),
      .desc_cmd        (rd_cmd[RD_DESC]),
      .desc_data_valid (rd_data_valid[RD_DESC]),
      .desc_data_ready (rd_data_ready[RD_DESC]),
      .desc_data       (rd_data[RD_DESC]),
      .cpl_cmd_valid   (wr_cmd_valid[WR_CPL]),
      .cpl_cmd_ready   (wr_cmd_ready[WR_CPL]),
      .cpl_cmd         (wr_cmd[WR_CPL]),
      .cpl_data_valid  (wr_data_valid[WR_CPL]),
      .cpl_data_ready  (wr_data_ready[WR_CPL]),
      .cpl_data        (wr_data[WR_CPL]),
      .cpl_rsp_valid   (wr_rsp_valid[WR_CPL]),
      .cpl_rsp_ready   (wr_rsp_ready[WR_CPL]),
      .cpl_rsp         (wr_rsp[WR_CPL]),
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
      .enc_ct_req_valid(enc_ct_req_valid),
      .enc_ct_req_ready(enc_ct_req_ready),
      .enc_ct_req      (enc_ct_req),
      .enc_ct_rsp_valid(enc_ct_rsp_valid),
      .enc_ct_rsp      (enc_ct_rsp)
  );

  assign rd_abort[RD_DESC] = 1'b0;
  assign wr_abort[WR_CPL]  = 1'b0;

  // ==========================================================================
  // Load stage control
  // ==========================================================================
  logic                   rm_job_valid;
  logic                   rm_job_ready;
  job_t                   rm_job;
  logic                   rm_job_abort;
  logic                   rm_done_valid;
  logic                   rm_done_ready;
  logic    [   SEQ_W-1:0] rm_done_seq;
  logic                   rm_done_read_err;
  logic                   rm_done_aborted;
  logic                   rm_soft_valid;
  logic                   rm_soft_ready;
  logic    [   SEQ_W-1:0] rm_soft_seq;
  logic                   rm_soft_written_full;
  logic                   rm_soft_write_err;
  mode_t                  intr_mode;
  logic                   intr_idle;
  logic                   load_free;
  logic                   load_free_idle;
  logic    [  SYMIDX_W:0] load_limit;
  logic                   load_claim;
  logic                   load_release;
  logic                   load_done;
  logic                   sym_valid;
  logic                   sym_ready;
  logic    [SYMIDX_W-1:0] sym_index;
  logic                   sym_open;
  logic                   dec_job_valid;
  logic                   dec_job_ready;
  job_t                   dec_job;
  logic                   dec_abort_valid;
  logic    [   SEQ_W-1:0] dec_abort_seq;
  logic                   dec_result_valid;
  logic                   dec_result_ready;
  result_t                dec_result;

  bxb_load #(
      .CFG         (CFG),
      .RESULT_PORTS(RESULT_PORTS),
      .job_t       (job_t),
      .result_t    (result_t)
  ) u_load (
      .clk                 (clk),
      .rst_n               (rst_core_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job                 (job),
      .abort_valid         (abort_valid),
      .abort_seq           (abort_seq),
      .result_valid        (result_valid),
      .result              (result),
      .rm_job_valid        (rm_job_valid),
      .rm_job_ready        (rm_job_ready),
      .rm_job              (rm_job),
      .rm_job_abort        (rm_job_abort),
      .rm_done_valid       (rm_done_valid),
      .rm_done_ready       (rm_done_ready),
      .rm_done_seq         (rm_done_seq),
      .rm_done_read_err    (rm_done_read_err),
      .rm_done_aborted     (rm_done_aborted),
      .rm_soft_valid       (rm_soft_valid),
      .rm_soft_ready       (rm_soft_ready),
      .rm_soft_seq         (rm_soft_seq),
      .rm_soft_written_full(rm_soft_written_full),
      .rm_soft_write_err   (rm_soft_write_err),
      .intr_mode           (intr_mode),
      .intr_idle           (intr_idle),
      .sym_valid           (sym_valid),
      .sym_ready           (sym_ready),
      .sym_index           (sym_index),
      .sym_open            (sym_open),
      .load_free           (load_free),
      .load_free_idle      (load_free_idle),
      .load_limit          (load_limit),
      .load_claim          (load_claim),
      .load_release        (load_release),
      .load_done           (load_done),
      .dec_job_valid       (dec_job_valid),
      .dec_job_ready       (dec_job_ready),
      .dec_job             (dec_job),
      .dec_abort_valid     (dec_abort_valid),
      .dec_abort_seq       (dec_abort_seq),
      .dec_result_valid    (dec_result_valid),
      .dec_result_ready    (dec_result_ready),
      .dec_result          (dec_result)
  );

  // ==========================================================================
  // Rate matcher
  // ==========================================================================
  logic                 rm_dma_abort;
  logic                 rm_sym_valid;
  logic                 rm_sym_ready;
  logic  [SYMIDX_W-1:0] rm_sym_index;
  chan_t                rm_sym_chan;

  bxb_ratemat #(
      .CFG      (CFG),
      .SOFT_JOBS(CFG.jobs_max),
      .JOB_T    (job_t),
      .CHAN_T   (chan_t),
      .CMD_T    (dma_cmd_t),
      .RDATA_T  (dma_rdata_t),
      .WDATA_T  (dma_wdata_t),
      .WRSP_T   (dma_wrsp_t)
  ) u_ratemat (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .job_valid          (rm_job_valid),
      .job_ready          (rm_job_ready),
      .job                (rm_job),
      .job_abort          (rm_job_abort),
      .llr_cmd_valid      (rd_cmd_valid[RD_LLR]),
      .llr_cmd_ready      (rd_cmd_ready[RD_LLR]),
      .llr_cmd            (rd_cmd[RD_LLR]),
      .llr_data_valid     (rd_data_valid[RD_LLR]),
      .llr_data_ready     (rd_data_ready[RD_LLR]),
      .llr_data           (rd_data[RD_LLR]),
      .soft_in_cmd_valid  (rd_cmd_valid[RD_SOFT_IN]),
      .soft_in_cmd_ready  (rd_cmd_ready[RD_SOFT_IN]),
      .soft_in_cmd        (rd_cmd[RD_SOFT_IN]),
      .soft_in_data_valid (rd_data_valid[RD_SOFT_IN]),
      .soft_in_data_ready (rd_data_ready[RD_SOFT_IN]),
      .soft_in_data       (rd_data[RD_SOFT_IN]),
      .soft_out_cmd_valid (wr_cmd_valid[WR_SOFT_OUT]),
      .soft_out_cmd_ready (wr_cmd_ready[WR_SOFT_OUT]),
      .soft_out_cmd       (wr_cmd[WR_SOFT_OUT]),
      .soft_out_data_valid(wr_data_valid[WR_SOFT_OUT]),
      .soft_out_data_ready(wr_data_ready[WR_SOFT_OUT]),
      .soft_out_data      (wr_data[WR_SOFT_OUT]),
      .soft_out_rsp_valid (wr_rsp_valid[WR_SOFT_OUT]),
      .soft_out_rsp_ready (wr_rsp_ready[WR_SOFT_OUT]),
      .soft_out_rsp       (wr_rsp[WR_SOFT_OUT]),
      .dma_abort          (rm_dma_abort),
      .llr_drained        (rd_drained[RD_LLR]),
      .soft_in_drained    (rd_drained[RD_SOFT_IN]),
      .soft_out_drained   (wr_drained[WR_SOFT_OUT]),
      .sym_valid          (rm_sym_valid),
      .sym_ready          (rm_sym_ready),
      .sym_index          (rm_sym_index),
      .sym_chan           (rm_sym_chan),
      .done_valid         (rm_done_valid),
      .done_ready         (rm_done_ready),
      .done_seq           (rm_done_seq),
      .done_read_err      (rm_done_read_err),
      .done_aborted       (rm_done_aborted),
      .soft_valid         (rm_soft_valid),
      .soft_ready         (rm_soft_ready),
      .soft_seq           (rm_soft_seq),
      .soft_written_full  (rm_soft_written_full),
      .soft_write_err     (rm_soft_write_err)
  );

  assign rd_abort[RD_LLR]      = rm_dma_abort;
  assign rd_abort[RD_SOFT_IN]  = rm_dma_abort;
  assign wr_abort[WR_SOFT_OUT] = rm_dma_abort;

  // ==========================================================================
  // Intrinsic lists into the load half
  // ==========================================================================
  logic       load_valid[LANES];
  load_beat_t load_beat [LANES];

  bxb_intrinsic #(
      .CFG        (CFG),
      .chan_t     (chan_t),
      .load_beat_t(load_beat_t)
  ) u_intrinsic (
      .clk       (clk),
      .rst_n     (rst_core_n),
      .mode      (intr_mode),
      .sym_valid (rm_sym_valid),
      .sym_ready (rm_sym_ready),
      .sym_index (rm_sym_index),
      .sym_chan  (rm_sym_chan),
      .sym_open  (sym_open),
      .gate_valid(sym_valid),
      .gate_ready(sym_ready),
      .gate_index(sym_index),
      .load_valid(load_valid),
      .load_beat (load_beat),
      .idle      (intr_idle)
  );

  // ==========================================================================
  // Decoder
  // ==========================================================================
  bxb_dec #(
      .CFG        (CFG),
      .job_t      (job_t),
      .result_t   (result_t),
      .ct_req_t   (ct_req_t),
      .ct_rsp_t   (ct_rsp_t),
      .load_beat_t(load_beat_t),
      .dma_cmd_t  (dma_cmd_t),
      .dma_wdata_t(dma_wdata_t),
      .dma_wrsp_t (dma_wrsp_t)
  ) u_dec (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .job_valid          (dec_job_valid),
      .job_ready          (dec_job_ready),
      .job                (dec_job),
      .result_valid       (dec_result_valid),
      .result_ready       (dec_result_ready),
      .result             (dec_result),
      .abort_valid        (dec_abort_valid),
      .abort_seq          (dec_abort_seq),
      .load_valid         (load_valid),
      .load_beat          (load_beat),
      .load_done          (load_done),
      .load_free          (load_free),
      .load_free_idle     (load_free_idle),
      .load_claim         (load_claim),
      .load_release       (load_release),
      .load_limit         (load_limit),
      .ct_req_valid       (ct_req_valid),
      .ct_req             (ct_req),
      .ct_rsp_valid       (ct_rsp_valid),
      .ct_rsp             (ct_rsp),
      .dma_cmd_valid      (wr_cmd_valid[WR_DEC]),
      .dma_cmd_ready      (wr_cmd_ready[WR_DEC]),
      .dma_cmd            (wr_cmd[WR_DEC]),
      .dma_wdata_valid    (wr_data_valid[WR_DEC]),
      .dma_wdata_ready    (wr_data_ready[WR_DEC]),
      .dma_wdata          (wr_data[WR_DEC]),
      .dma_wrsp_valid     (wr_rsp_valid[WR_DEC]),
      .dma_wrsp_ready     (wr_rsp_ready[WR_DEC]),
      .dma_wrsp           (wr_rsp[WR_DEC]),
      .sym_dma_cmd_valid  (wr_cmd_valid[WR_SYM]),
      .sym_dma_cmd_ready  (wr_cmd_ready[WR_SYM]),
      .sym_dma_cmd        (wr_cmd[WR_SYM]),
      .sym_dma_wdata_valid(wr_data_valid[WR_SYM]),
      .sym_dma_wdata_ready(wr_data_ready[WR_SYM]),
      .sym_dma_wdata      (wr_data[WR_SYM]),
      .sym_dma_wrsp_valid (wr_rsp_valid[WR_SYM]),
      .sym_dma_wrsp_ready (wr_rsp_ready[WR_SYM]),
      .sym_dma_wrsp       (wr_rsp[WR_SYM])
  );

  // The decoder streams every beat of its writes, so neither client is aborted
  assign wr_abort[WR_DEC] = 1'b0;
  assign wr_abort[WR_SYM] = 1'b0;

  // ==========================================================================
  // Encoder
  // ==========================================================================
  bxb_enc #(
      .CFG        (CFG),
      .job_t      (enc_job_t),
      .result_t   (enc_result_t),
      .ct_req_t   (enc_ct_req_t),
      .ct_rsp_t   (enc_ct_rsp_t),
      .dma_cmd_t  (dma_cmd_t),
      .dma_rdata_t(dma_rdata_t),
      .dma_wdata_t(dma_wdata_t),
      .dma_wrsp_t (dma_wrsp_t)
  ) u_enc (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .job_valid    (enc_job_valid),
      .job_ready    (enc_job_ready),
      .job          (enc_job),
      .job_aborted  (enc_job_aborted),
      .abort_valid  (abort_valid),
      .abort_seq    (abort_seq),
      .ct_req_valid (enc_ct_req_valid),
      .ct_req_ready (enc_ct_req_ready),
      .ct_req       (enc_ct_req),
      .ct_rsp_valid (enc_ct_rsp_valid),
      .ct_rsp       (enc_ct_rsp),
      .rd_cmd_valid (rd_cmd_valid[RD_ENC]),
      .rd_cmd_ready (rd_cmd_ready[RD_ENC]),
      .rd_cmd       (rd_cmd[RD_ENC]),
      .rd_data_valid(rd_data_valid[RD_ENC]),
      .rd_data_ready(rd_data_ready[RD_ENC]),
      .rd_data      (rd_data[RD_ENC]),
      .wr_cmd_valid (wr_cmd_valid[WR_ENC]),
      .wr_cmd_ready (wr_cmd_ready[WR_ENC]),
      .wr_cmd       (wr_cmd[WR_ENC]),
      .wr_data_valid(wr_data_valid[WR_ENC]),
      .wr_data_ready(wr_data_ready[WR_ENC]),
      .wr_data      (wr_data[WR_ENC]),
      .wr_rsp_valid (wr_rsp_valid[WR_ENC]),
      .wr_rsp_ready (wr_rsp_ready[WR_ENC]),
      .wr_rsp       (wr_rsp[WR_ENC]),
      .result_valid (enc_result_valid),
      .result_ready (enc_result_ready),
      .result       (enc_result)
  );

  // The encoder finishes its own reads, so its clients are never aborted
  assign rd_abort[RD_ENC] = 1'b0;
  assign wr_abort[WR_ENC] = 1'b0;

  // ==========================================================================
  // AXI4 master
  // ==========================================================================
  bxb_dma #(
      .CFG           (CFG),
      .RD_CLIENTS    (RD_CLIENTS),
      .WR_CLIENTS    (WR_CLIENTS),
      .SOFT_RD_CLIENT(RD_SOFT_IN),
      .SOFT_WR_CLIENT(WR_SOFT_OUT),
      .CMD_T         (dma_cmd_t),
      .RDATA_T       (dma_rdata_t),
      .WDATA_T       (dma_wdata_t),
      .WRSP_T        (dma_wrsp_t)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_core_n),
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

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_core_n |->
      !(s_axil_awready || s_axil_wready || s_axil_arready ||
        m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || irq))
  else $error("bxb_top: port active in reset");

  a_load_limit :
  assert property (@(posedge clk) disable iff (!rst_core_n)
                   (sym_valid && sym_open && sym_ready) |-> ((SYMIDX_W + 1)'(sym_index) < load_limit))
  else $error("bxb_top: symbol entered the load half at or above the load limit");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
