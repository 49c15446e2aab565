// ============================================================================
// bxb_dec.sv : decoder core, control, memories and processors
// ============================================================================

module bxb_dec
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
    input  dma_wrsp_t               sym_dma_wrsp
);

  typedef dec_tag_t tag_t;

  // ==========================================================================
  // Schedule, memories and permutation
  // ==========================================================================
  mode_t                   mode;
  logic                    vnu_in_valid;
  tag_t                    vnu_in_tag;
  vnu_req_t                vnu_in_req    [LANES];
  logic                    vnu_out_valid;
  tag_t                    vnu_out_tag;
  msg_beat_t               vnu_out_msg   [LANES];
  ldr_t                    vnu_out_gamma [LANES];
  logic                    cnp_in_valid;
  check_ctl_t              cnp_in_ctl;
  tag_t                    cnp_in_tag;
  msg_beat_t               cnp_in_msg    [LANES];
  logic                    cnp_credit;
  logic                    cnp_out_valid;
  logic                    cnp_out_ready;
  logic       [PORT_W-1:0] cnp_out_port;
  tag_t                    cnp_out_tag;
  cnp_beat_t               cnp_out_msg   [LANES];

  bxb_dec_path #(
      .CFG        (CFG),
      .job_t      (job_t),
      .result_t   (result_t),
      .ct_req_t   (ct_req_t),
      .ct_rsp_t   (ct_rsp_t),
      .load_beat_t(load_beat_t),
      .dma_cmd_t  (dma_cmd_t),
      .dma_wdata_t(dma_wdata_t),
      .dma_wrsp_t (dma_wrsp_t)
  ) u_path (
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
      .load_valid         (load_valid),
      .load_beat          (load_beat),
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
      .dma_cmd_valid      (dma_cmd_valid),
      .dma_cmd_ready      (dma_cmd_ready),
      .dma_cmd            (dma_cmd),
      .dma_wdata_valid    (dma_wdata_valid),
      .dma_wdata_ready    (dma_wdata_ready),
      .dma_wdata          (dma_wdata),
      .dma_wrsp_valid     (dma_wrsp_valid),
      .dma_wrsp_ready     (dma_wrsp_ready),
      .dma_wrsp           (dma_wrsp),
      .sym_dma_cmd_valid  (sym_dma_cmd_valid),
      .sym_dma_cmd_ready  (sym_dma_cmd_ready),
      .sym_dma_cmd        (sym_dma_cmd),
      .sym_dma_wdata_valid(sym_dma_wdata_valid),
      .sym_dma_wdata_ready(sym_dma_wdata_ready),
      .sym_dma_wdata      (sym_dma_wdata),
      .sym_dma_wrsp_valid (sym_dma_wrsp_valid),
      .sym_dma_wrsp_ready (sym_dma_wrsp_ready),
      .sym_dma_wrsp       (sym_dma_wrsp),
      .mode               (mode),
      .vnu_in_valid       (vnu_in_valid),
      .vnu_in_tag         (vnu_in_tag),
      .vnu_in_req         (vnu_in_req),
      .vnu_out_valid      (vnu_out_valid),
      .vnu_out_tag        (vnu_out_tag),
      .vnu_out_msg        (vnu_out_msg),
      .vnu_out_gamma      (vnu_out_gamma),
      .cnp_in_valid       (cnp_in_valid),
      .cnp_in_ctl         (cnp_in_ctl),
      .cnp_in_tag         (cnp_in_tag),
      .cnp_in_msg         (cnp_in_msg),
      .cnp_credit         (cnp_credit),
      .cnp_out_valid      (cnp_out_valid),
      .cnp_out_ready      (cnp_out_ready),
      .cnp_out_port       (cnp_out_port),
      .cnp_out_tag        (cnp_out_tag),
      .cnp_out_msg        (cnp_out_msg)
  );

  // ==========================================================================
  // Variable-node units
  // ==========================================================================
  bxb_vnu #(
      .CFG  (CFG),
      .tag_t(tag_t)
  ) u_vnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .mode     (mode),
      .in_valid (vnu_in_valid),
      .in_tag   (vnu_in_tag),
      .in_req   (vnu_in_req),
      .out_valid(vnu_out_valid),
      .out_tag  (vnu_out_tag),
      .out_msg  (vnu_out_msg),
      .out_gamma(vnu_out_gamma)
  );

  // ==========================================================================
  // Check-node processors
  // ==========================================================================
  bxb_cnp #(
      .CFG  (CFG),
      .tag_t(tag_t)
  ) u_cnp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cnp_in_valid),
      .in_ctl   (cnp_in_ctl),
      .in_tag   (cnp_in_tag),
      .in_msg   (cnp_in_msg),
      .credit   (cnp_credit),
      .out_valid(cnp_out_valid),
      .out_ready(cnp_out_ready),
      .out_port (cnp_out_port),
      .out_tag  (cnp_out_tag),
      .out_msg  (cnp_out_msg)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_cnp_port_in_check :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cnp_out_valid |-> ({1'b0, cnp_out_port} < cnp_out_tag.dc))
  else $error("bxb_dec: CNP output port outside its check");

  a_cnp_input_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cnp_in_valid |-> ({1'b0, cnp_in_ctl.port} < cnp_in_ctl.dc))
  else $error("bxb_dec: CNP input port outside its check");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
