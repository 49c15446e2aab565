// ============================================================================
// bxb_lay_perm.sv : permutation unit at the layout configuration
// ============================================================================

module bxb_lay_perm
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    localparam cfg_t        CFG    = CFG_LAYOUT,
    localparam int unsigned LANES  = CFG.lanes,
    localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  field_e                 field,
    input  logic                   rd_in_valid,
    input  logic      [LANE_W-1:0] rd_in_rot,
    input  logic                   rd_in_tag,
    input  rd_ctl_t                rd_in_ctl,
    input  beat_t                  rd_in_v1     [LANES],
    input  beat_t                  rd_in_v2     [LANES],
    input  count_t                 rd_in_count1 [LANES],
    input  count_t                 rd_in_count2 [LANES],
    input  beat_t                  rd_in_intr   [LANES],
    input  chan_t                  rd_in_chan   [LANES],
    output logic                   rd_out_valid,
    output logic                   rd_out_tag,
    output vnu_req_t               rd_out_req   [LANES],
    input  logic                   soft_busy,
    input  logic                   mul_in_valid,
    input  sym_t                   mul_in_h,
    input  logic                   mul_in_tag,
    input  msg_beat_t              mul_in_msg   [LANES],
    output logic                   mul_out_valid,
    output logic                   mul_out_tag,
    output msg_beat_t              mul_out_msg  [LANES],
    input  logic                   div_in_valid,
    input  sym_t                   div_in_h,
    input  logic      [LANE_W-1:0] div_in_rot,
    input  logic                   div_in_tag,
    input  cnp_beat_t              div_in_msg   [LANES],
    output logic                   div_out_valid,
    output logic                   div_out_tag,
    output cnp_beat_t              div_out_msg  [LANES]
);

  bxb_perm #(
      .CFG(CFG)
  ) u_perm (
      .clk          (clk),
      .rst_n        (rst_n),
      .field        (field),
      .rd_in_valid  (rd_in_valid),
      .rd_in_rot    (rd_in_rot),
      .rd_in_tag    (rd_in_tag),
      .rd_in_ctl    (rd_in_ctl),
      .rd_in_v1     (rd_in_v1),
      .rd_in_v2     (rd_in_v2),
      .rd_in_count1 (rd_in_count1),
      .rd_in_count2 (rd_in_count2),
      .rd_in_intr   (rd_in_intr),
      .rd_in_chan   (rd_in_chan),
      .rd_out_valid (rd_out_valid),
      .rd_out_tag   (rd_out_tag),
      .rd_out_req   (rd_out_req),
      .soft_busy    (soft_busy),
      .mul_in_valid (mul_in_valid),
      .mul_in_h     (mul_in_h),
      .mul_in_tag   (mul_in_tag),
      .mul_in_msg   (mul_in_msg),
      .mul_out_valid(mul_out_valid),
      .mul_out_tag  (mul_out_tag),
      .mul_out_msg  (mul_out_msg),
      .div_in_valid (div_in_valid),
      .div_in_h     (div_in_h),
      .div_in_rot   (div_in_rot),
      .div_in_tag   (div_in_tag),
      .div_in_msg   (div_in_msg),
      .div_out_valid(div_out_valid),
      .div_out_tag  (div_out_tag),
      .div_out_msg  (div_out_msg)
  );

endmodule
