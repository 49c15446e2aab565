// ============================================================================
// bxb_lay_cnp_ctl.sv : CNP check table and order with the decoder tag
// ============================================================================

module bxb_lay_cnp_ctl
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    localparam cfg_t        CFG        = CFG_DEFAULT,
    localparam int unsigned SLOTS      = CNP_CHECKS,
    localparam int unsigned LANES      = CFG.lanes,
    localparam int unsigned PORTS      = CFG.ports,
    localparam int unsigned NM_MAX     = CFG.nm_max,
    localparam int unsigned SLOT_W     = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned BEATS      = (NM_MAX + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Input beats
    input  logic                        in_valid,
    input  check_ctl_t                  in_ctl,
    input  dec_tag_t                    in_tag,
    input  logic                        in_first  [LANES],
    input  logic                        in_last,
    output logic                        arrive,
    output logic       [    SLOT_W-1:0] in_slot,
    output logic                        beat_valid,
    output logic       [    SLOT_W-1:0] beat_slot,
    output logic       [    PORT_W-1:0] beat_port,
    output logic       [CNP_BASE_W-1:0] beat_base,
    output logic       [CNP_ADDR_W-1:0] beat_ubase,
    output logic       [BEAT_IDX_W-1:0] lane_beat [LANES],

    // Check table
    output logic                   slot_lap    [SLOTS],
    output logic  [      DC_W-1:0] slot_dc     [SLOTS],
    output mode_t                  slot_mode   [SLOTS],
    output logic  [CNP_BASE_W-1:0] slot_base   [SLOTS],
    output logic  [CNP_ADDR_W-1:0] slot_ubase  [SLOTS],
    output logic  [CNP_BASE_W-1:0] out_progress,

    // Output order
    input  logic [     PORTS-1:0] lane_ready[LANES][SLOTS],
    output logic                  out_load,
    output logic [    SLOT_W-1:0] sel_slot,
    output logic [    PORT_W-1:0] sel_port,
    output logic [BEAT_IDX_W-1:0] sel_beat,
    output logic [CNP_ADDR_W-1:0] sel_base,

    // Output register
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic     [PORT_W-1:0] out_port,
    output dec_tag_t              out_tag,
    output logic                  out_first,
    output logic                  out_last,
    output logic                  credit
);

  bxb_cnp_ctl #(
      .CFG  (CFG),
      .tag_t(dec_tag_t),
      .SLOTS(SLOTS)
  ) u_ctl (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ctl      (in_ctl),
      .in_tag      (in_tag),
      .in_first    (in_first),
      .in_last     (in_last),
      .arrive      (arrive),
      .in_slot     (in_slot),
      .beat_valid  (beat_valid),
      .beat_slot   (beat_slot),
      .beat_port   (beat_port),
      .beat_base   (beat_base),
      .beat_ubase  (beat_ubase),
      .lane_beat   (lane_beat),
      .slot_lap    (slot_lap),
      .slot_dc     (slot_dc),
      .slot_mode   (slot_mode),
      .slot_base   (slot_base),
      .slot_ubase  (slot_ubase),
      .out_progress(out_progress),
      .lane_ready  (lane_ready),
      .out_load    (out_load),
      .sel_slot    (sel_slot),
      .sel_port    (sel_port),
      .sel_beat    (sel_beat),
      .sel_base    (sel_base),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_port    (out_port),
      .out_tag     (out_tag),
      .out_first   (out_first),
      .out_last    (out_last),
      .credit      (credit)
  );

endmodule
