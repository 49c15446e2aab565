// ============================================================================
// bxb_dec_path.sv : decoder schedule, memories and permutation
// ============================================================================

module bxb_dec_path
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG         = CFG_DEFAULT,
    parameter  type         job_t       = bxb_pkg::job_t,
    parameter  type         result_t    = bxb_pkg::result_t,
    parameter  type         ct_req_t    = bxb_pkg::ct_req_t,
    parameter  type         ct_rsp_t    = bxb_pkg::ct_rsp_t,
    parameter  type         load_beat_t = bxb_pkg::load_beat_t,
    parameter  type         dma_cmd_t   = bxb_pkg::dma_cmd_t,
    parameter  type         dma_wdata_t = bxb_pkg::dma_wdata_t,
    parameter  type         dma_wrsp_t  = bxb_pkg::dma_wrsp_t,
    localparam int unsigned LANES       = CFG.lanes
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Jobs, results and abort
    input  logic                    job_valid,
    output logic                    job_ready,
    input  job_t                    job,
    output logic                    result_valid,
    input  logic                    result_ready,
    output result_t                 result,
    input  logic                    abort_valid,
    input  logic       [ SEQ_W-1:0] abort_seq,
    // Load half
    input  logic                    load_valid         [LANES],
    input  load_beat_t              load_beat          [LANES],
    input  logic                    load_done,
    output logic                    load_free,
    input  logic                    load_claim,
    input  logic                    load_release,
    output logic       [SYMIDX_W:0] load_limit,
    output logic                    load_free_idle,
    // Code table
    output logic                    ct_req_valid,
    output ct_req_t                 ct_req,
    input  logic                    ct_rsp_valid,
    input  ct_rsp_t                 ct_rsp,
    // Decision writes
    output logic                    dma_cmd_valid,
    input  logic                    dma_cmd_ready,
    output dma_cmd_t                dma_cmd,
    output logic                    dma_wdata_valid,
    input  logic                    dma_wdata_ready,
    output dma_wdata_t              dma_wdata,
    input  logic                    dma_wrsp_valid,
    output logic                    dma_wrsp_ready,
    input  dma_wrsp_t               dma_wrsp,
    // Symbol output writes
    output logic                    sym_dma_cmd_valid,
    input  logic                    sym_dma_cmd_ready,
    output dma_cmd_t                sym_dma_cmd,
    output logic                    sym_dma_wdata_valid,
    input  logic                    sym_dma_wdata_ready,
    output dma_wdata_t              sym_dma_wdata,
    input  logic                    sym_dma_wrsp_valid,
    output logic                    sym_dma_wrsp_ready,
    input  dma_wrsp_t               sym_dma_wrsp,
    // Processors
    output mode_t                   mode,
    output logic                    vnu_in_valid,
    output dec_tag_t                vnu_in_tag,
    output vnu_req_t                vnu_in_req         [LANES],
    input  logic                    vnu_out_valid,
    input  dec_tag_t                vnu_out_tag,
    input  msg_beat_t               vnu_out_msg        [LANES],
    input  ldr_t                    vnu_out_gamma      [LANES],
    output logic                    cnp_in_valid,
    output check_ctl_t              cnp_in_ctl,
    output dec_tag_t                cnp_in_tag,
    output msg_beat_t               cnp_in_msg         [LANES],
    input  logic                    cnp_credit,
    input  logic                    cnp_out_valid,
    output logic                    cnp_out_ready,
    input  logic       [PORT_W-1:0] cnp_out_port,
    input  dec_tag_t                cnp_out_tag,
    input  cnp_beat_t               cnp_out_msg        [LANES]
);

  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned OUT_SYMS = BEAT_ENTRIES;
  localparam int unsigned OUT_WORD_W = $clog2(CFG.n_max / OUT_SYMS);

  typedef dec_tag_t tag_t;

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  logic                          half;
  logic                          out_half;
  logic                          dec_clear;
  logic                          mem_rd_valid;
  mem_rd_req_t                   mem_rd_req     [   LANES];
  logic                          rd_valid;
  logic         [    LANE_W-1:0] rd_rot;
  rd_ctl_t                       rd_ctl;
  tag_t                          rd_tag;
  logic                          div_valid;
  sym_t                          div_h;
  logic         [    LANE_W-1:0] div_rot;
  logic                          mem_wr_valid;
  mem_wr_req_t                   mem_wr_req     [   LANES];
  logic                          delta_valid;
  sym_t                          delta          [   LANES];
  logic                          out_rd_valid;
  logic         [OUT_WORD_W-1:0] out_rd_word;
  sym_t                          out_rd_sym     [OUT_SYMS];
  logic                          soft_busy;
  logic                          soft_wr_valid;
  soft_wr_req_t                  soft_wr_req;
  logic                          sym_rd_valid;
  sym_rd_req_t                   sym_rd_req;
  beat_t                         sym_rd_entries;
  soft_rec_t                     sym_rd_rec;

  bxb_sched #(
      .CFG          (CFG),
      .job_t        (job_t),
      .result_t     (result_t),
      .ct_req_t     (ct_req_t),
      .ct_rsp_t     (ct_rsp_t),
      .dma_cmd_t    (dma_cmd_t),
      .dma_wdata_t  (dma_wdata_t),
      .dma_wrsp_t   (dma_wrsp_t),
      .rd_req_t     (mem_rd_req_t),
      .wr_req_t     (mem_wr_req_t),
      .soft_wr_req_t(soft_wr_req_t),
      .sym_rd_req_t (sym_rd_req_t),
      .tag_t        (tag_t)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job                (job),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .abort_valid        (abort_valid),
      .abort_seq          (abort_seq),
      .load_done          (load_done),
      .load_free          (load_free),
      .load_claim         (load_claim),
      .load_release       (load_release),
      .load_limit         (load_limit),
      .load_free_idle     (load_free_idle),
      .ct_req_valid       (ct_req_valid),
      .ct_req             (ct_req),
      .ct_rsp_valid       (ct_rsp_valid),
      .ct_rsp             (ct_rsp),
      .mode               (mode),
      .half               (half),
      .out_half           (out_half),
      .dec_clear          (dec_clear),
      .mem_rd_valid       (mem_rd_valid),
      .mem_rd_req         (mem_rd_req),
      .rd_valid           (rd_valid),
      .rd_rot             (rd_rot),
      .rd_ctl             (rd_ctl),
      .rd_tag             (rd_tag),
      .soft_busy          (soft_busy),
      .soft_wr_valid      (soft_wr_valid),
      .soft_wr_req        (soft_wr_req),
      .cnp_credit         (cnp_credit),
      .cnp_out_valid      (cnp_out_valid),
      .cnp_out_ready      (cnp_out_ready),
      .cnp_out_port       (cnp_out_port),
      .cnp_out_tag        (cnp_out_tag),
      .cnp_out_first      (cnp_out_msg[0].first),
      .cnp_out_last       (cnp_out_msg[0].last),
      .div_valid          (div_valid),
      .div_h              (div_h),
      .div_rot            (div_rot),
      .mem_wr_valid       (mem_wr_valid),
      .mem_wr_req         (mem_wr_req),
      .delta_valid        (delta_valid),
      .delta              (delta),
      .out_rd_valid       (out_rd_valid),
      .out_rd_word        (out_rd_word),
      .out_rd_sym         (out_rd_sym),
      .dma_cmd_valid      (dma_cmd_valid),
      .dma_cmd_ready      (dma_cmd_ready),
      .dma_cmd            (dma_cmd),
      .dma_wdata_valid    (dma_wdata_valid),
      .dma_wdata_ready    (dma_wdata_ready),
      .dma_wdata          (dma_wdata),
      .dma_wrsp_valid     (dma_wrsp_valid),
      .dma_wrsp_ready     (dma_wrsp_ready),
      .dma_wrsp           (dma_wrsp),
      .sym_rd_valid       (sym_rd_valid),
      .sym_rd_req         (sym_rd_req),
      .sym_rd_entries     (sym_rd_entries),
      .sym_rd_rec         (sym_rd_rec),
      .sym_dma_cmd_valid  (sym_dma_cmd_valid),
      .sym_dma_cmd_ready  (sym_dma_cmd_ready),
      .sym_dma_cmd        (sym_dma_cmd),
      .sym_dma_wdata_valid(sym_dma_wdata_valid),
      .sym_dma_wdata_ready(sym_dma_wdata_ready),
      .sym_dma_wdata      (sym_dma_wdata),
      .sym_dma_wrsp_valid (sym_dma_wrsp_valid),
      .sym_dma_wrsp_ready (sym_dma_wrsp_ready),
      .sym_dma_wrsp       (sym_dma_wrsp)
  );

  // ==========================================================================
  // Message memory
  // ==========================================================================
  beat_t     rd_v1         [LANES];
  beat_t     rd_v2         [LANES];
  count_t    rd_count1     [LANES];
  count_t    rd_count2     [LANES];
  beat_t     rd_intr       [LANES];
  chan_t     rd_chan       [LANES];
  logic      div_out_valid;
  tag_t      div_out_tag;
  cnp_beat_t div_out_msg   [LANES];

  bxb_msgmem #(
      .CFG          (CFG),
      .rd_req_t     (mem_rd_req_t),
      .wr_req_t     (mem_wr_req_t),
      .soft_wr_req_t(soft_wr_req_t),
      .sym_rd_req_t (sym_rd_req_t),
      .cnp_beat_t   (cnp_beat_t),
      .load_beat_t  (load_beat_t)
  ) u_msgmem (
      .clk           (clk),
      .rst_n         (rst_n),
      .half          (half),
      .out_half      (out_half),
      .dec_clear     (dec_clear),
      .rd_valid      (mem_rd_valid),
      .rd_req        (mem_rd_req),
      .rd_v1         (rd_v1),
      .rd_v2         (rd_v2),
      .rd_count1     (rd_count1),
      .rd_count2     (rd_count2),
      .rd_intr       (rd_intr),
      .rd_chan       (rd_chan),
      .wr_valid      (mem_wr_valid),
      .wr_req        (mem_wr_req),
      .wr_msg        (div_out_msg),
      .delta_valid   (delta_valid),
      .delta         (delta),
      .load_valid    (load_valid),
      .load_beat     (load_beat),
      .out_rd_valid  (out_rd_valid),
      .out_rd_word   (out_rd_word),
      .out_rd_sym    (out_rd_sym),
      .soft_busy     (soft_busy),
      .vnu_valid     (vnu_out_valid),
      .vnu_msg       (vnu_out_msg),
      .vnu_gamma     (vnu_out_gamma),
      .soft_wr_valid (soft_wr_valid),
      .soft_wr_req   (soft_wr_req),
      .sym_rd_valid  (sym_rd_valid),
      .sym_rd_req    (sym_rd_req),
      .sym_rd_entries(sym_rd_entries),
      .sym_rd_rec    (sym_rd_rec)
  );

  // ==========================================================================
  // Permutation
  // ==========================================================================
  tag_t div_in_tag;

  // The CNP returns one tag per check, so the port of the accepted beat and
  // its coefficient are put into the tag here to name the message written.
  always_comb begin
    div_in_tag      = cnp_out_tag;
    div_in_tag.port = cnp_out_port;
    div_in_tag.h    = div_h;
  end

  bxb_perm #(
      .CFG       (CFG),
      .vnu_req_t (vnu_req_t),
      .msg_beat_t(msg_beat_t),
      .cnp_beat_t(cnp_beat_t),
      .rd_tag_t  (tag_t),
      .mul_tag_t (tag_t),
      .div_tag_t (tag_t)
  ) u_perm (
      .clk          (clk),
      .rst_n        (rst_n),
      .field        (mode.field),
      .rd_in_valid  (rd_valid),
      .rd_in_rot    (rd_rot),
      .rd_in_tag    (rd_tag),
      .rd_in_ctl    (rd_ctl),
      .rd_in_v1     (rd_v1),
      .rd_in_v2     (rd_v2),
      .rd_in_count1 (rd_count1),
      .rd_in_count2 (rd_count2),
      .rd_in_intr   (rd_intr),
      .rd_in_chan   (rd_chan),
      .rd_out_valid (vnu_in_valid),
      .rd_out_tag   (vnu_in_tag),
      .rd_out_req   (vnu_in_req),
      .soft_busy    (soft_busy),
      .mul_in_valid (vnu_out_valid),
      .mul_in_h     (vnu_out_tag.h),
      .mul_in_tag   (vnu_out_tag),
      .mul_in_msg   (vnu_out_msg),
      .mul_out_valid(cnp_in_valid),
      .mul_out_tag  (cnp_in_tag),
      .mul_out_msg  (cnp_in_msg),
      .div_in_valid (div_valid),
      .div_in_h     (div_h),
      .div_in_rot   (div_rot),
      .div_in_tag   (div_in_tag),
      .div_in_msg   (cnp_out_msg),
      .div_out_valid(div_out_valid),
      .div_out_tag  (div_out_tag),
      .div_out_msg  (div_out_msg)
  );

  always_comb begin
    cnp_in_ctl.port = cnp_in_tag.port;
    cnp_in_ctl.dc   = cnp_in_tag.dc;
    cnp_in_ctl.mode = mode;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_write_meets_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wr_valid |-> (div_out_valid && div_out_msg[0].first == !mem_wr_req[0].beat))
  else $error("bxb_dec_path: write slot without its divided beat");

  a_write_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) div_out_valid |-> (!$isunknown(
      div_out_tag
  ) && div_out_tag.dc != '0))
  else $error("bxb_dec_path: divided beat without a group tag");

  a_write_port_in_check :
  assert property (@(posedge clk) disable iff (!rst_n)
                   div_out_valid |-> ({1'b0, div_out_tag.port} < div_out_tag.dc))
  else $error("bxb_dec_path: divided beat names a port outside its check");

  // The soft beat and its write a cycle later, as the message memory holds it
  a_soft_apart_from_cnp :
  assert property (@(posedge clk) disable iff (!rst_n) ((vnu_out_valid && soft_busy) || $past(
      vnu_out_valid && soft_busy
  )) |-> !(cnp_in_valid || cnp_out_valid || div_out_valid))
  else $error("bxb_dec_path: soft beat in the cycle of a CNP beat");

  a_read_meets_vnu :
  assert property (@(posedge clk) disable iff (!rst_n) vnu_in_valid |-> (vnu_in_tag.h != '0))
  else $error("bxb_dec_path: VNU beat without a coefficient");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
