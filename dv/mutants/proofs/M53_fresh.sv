// ============================================================================
// M53_fresh.sv : hazard mask of bxb_sched_issue on ready cycles
// ============================================================================

// Node mask of the hazard tracker, kept as the placement it was loaded from,
// which must be the held placement on every ready cycle
module bxb_sched_issue_fresh
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_DEFAULT,
    localparam int unsigned LANES   = CFG.lanes,
    localparam int unsigned LANE_W  = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int unsigned PLACE_W = CFG.ports * $bits(port_addr_t) + DC_W
) (
    input logic       clk,
    input logic       rst_n,
    input logic       frame_start,
    input logic       run,
    input logic       stop,
    input frame_cfg_t cfg,
    input row_info_t  row_table  [CFG.mb_max],
    input logic       cnp_credit,
    input logic       conflict
);

  logic                     issue;
  logic                     all_issued;
  logic                     need_load;
  port_addr_t               need_addr    [CFG.ports];
  logic        [  DC_W-1:0] need_dc;
  logic                     mem_rd_valid;
  mem_rd_req_t              mem_rd_req   [    LANES];
  logic                     rd_valid;
  logic        [LANE_W-1:0] rd_rot;
  rd_ctl_t                  rd_ctl;
  dec_tag_t                 rd_tag;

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
      .conflict    (conflict),
      .mem_rd_valid(mem_rd_valid),
      .mem_rd_req  (mem_rd_req),
      .rd_valid    (rd_valid),
      .rd_rot      (rd_rot),
      .rd_ctl      (rd_ctl),
      .rd_tag      (rd_tag)
  );

  // Placement and the mask loaded from it
  logic [PLACE_W-1:0] placement;
  logic [PLACE_W-1:0] mask;

  always_comb begin
    placement = PLACE_W'(need_dc);
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      placement[DC_W+p*$bits(port_addr_t)+:$bits(port_addr_t)] = need_addr[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '0;
    end else if (need_load) begin
      mask <= placement;
    end
  end

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume_reset : assume (started || !rst_n);
  end

  // The view of the hazard tracker
  always_comb begin
    if (rst_n && started && (2'(u_issue.cand_stage) == 2'd3)) begin
      assert_fresh : assert (mask == placement);
    end
  end

endmodule
