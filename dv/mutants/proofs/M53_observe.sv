// ============================================================================
// M53_observe.sv : conflict seen by bxb_sched_issue for the M53 proof
// ============================================================================

// Issue decision with the conflict input seen only on ready cycles. On every
// other cycle the gold design (GATE = 0) and the mutant (GATE = 1) take
// separate free inputs, so the proof holds whatever the hazard tracker
// answers there.
module bxb_sched_issue_observe
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_DEFAULT,
    parameter  bit          GATE   = 1'b0,
    localparam int unsigned LANES  = CFG.lanes,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     frame_start,
    input  logic                     run,
    input  logic                     stop,
    input  frame_cfg_t               cfg,
    input  row_info_t                row_table         [CFG.mb_max],
    input  logic                     cnp_credit,
    input  logic                     conflict,
    input  logic                     conflict_gold_idle,
    input  logic                     conflict_gate_idle,
    output logic                     issue,
    output logic                     all_issued,
    output port_addr_t               need_addr         [ CFG.ports],
    output logic        [  DC_W-1:0] need_dc,
    output logic                     mem_rd_valid,
    output mem_rd_req_t              mem_rd_req        [     LANES],
    output logic                     rd_valid,
    output logic        [LANE_W-1:0] rd_rot,
    output rd_ctl_t                  rd_ctl,
    output dec_tag_t                 rd_tag
);

  logic ready;
  logic conflict_seen;
  logic need_load;

  // Stage CAND_READY of the candidate
  assign ready         = (2'(u_issue.cand_stage) == 2'd3);
  assign conflict_seen = ready ? conflict : (GATE ? conflict_gate_idle : conflict_gold_idle);

  bxb_sched_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame_start (frame_start),
      .run         (run),
      .stop        (stop),
      .cfg         (cfg),
      .row_table   (row_table),
      .cnp_credit  (cnp_credit),
      .issue       (issue),
      .all_issued  (all_issued),
      .need_load   (need_load),
      .need_addr   (need_addr),
      .need_dc     (need_dc),
      .conflict    (conflict_seen),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_req  (mem_rd_req),
      .rd_valid    (rd_valid),
      .rd_rot      (rd_rot),
      .rd_ctl      (rd_ctl),
      .rd_tag      (rd_tag)
  );

endmodule
