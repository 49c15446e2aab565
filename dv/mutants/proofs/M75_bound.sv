// ============================================================================
// M75_bound.sv : four-lane decoder core for the M75 proof
// ============================================================================

module bxb_dec_lanes_bound
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    // Four lanes as in CFG_REDUCED, with messages of up to 32 entries
    parameter  cfg_t        CFG   = CFG_REDUCED,
    localparam int unsigned LANES = CFG.lanes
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

  bxb_dec #(
      .CFG(CFG)
  ) u_dec (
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
      .sym_dma_wrsp       (sym_dma_wrsp)
  );

endmodule
