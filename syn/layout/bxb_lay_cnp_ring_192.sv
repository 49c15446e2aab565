// ============================================================================
// bxb_lay_cnp_ring_192.sv : CNP ring of 192 entries
// ============================================================================

module bxb_lay_cnp_ring_192
  import bxb_pkg::*;
#(
    localparam int unsigned SLOTS      = CNP_CHECKS,
    localparam int unsigned SLOT_W     = $clog2(SLOTS),
    localparam int unsigned IDX_W      = $clog2(CFG_DEFAULT.nm_max),
    localparam int unsigned BEATS      = (CFG_DEFAULT.nm_max + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1,
    localparam int unsigned DEPTH_MAX  = CNP_ENTRIES,
    localparam int unsigned WRITERS    = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear_valid,
    input  logic      [    SLOT_W-1:0] clear_slot,
    input  logic                       beat_valid,
    input  logic      [    SLOT_W-1:0] beat_slot,
    input  logic      [CNP_ADDR_W-1:0] beat_addr,
    input  logic      [BEAT_IDX_W-1:0] beat_index,
    input  msg_beat_t                  beat,
    input  logic                       wr_valid   [  WRITERS],
    input  logic      [    SLOT_W-1:0] wr_slot    [  WRITERS],
    input  logic      [CNP_ADDR_W-1:0] wr_addr    [  WRITERS],
    input  logic      [     IDX_W-1:0] wr_index   [  WRITERS],
    input  entry_t                     wr_entry   [  WRITERS],
    input  logic                       fin_valid  [  WRITERS],
    input  logic      [    SLOT_W-1:0] fin_slot   [  WRITERS],
    input  count_t                     fin_count  [  WRITERS],
    output ldr_t                       ldr        [DEPTH_MAX],
    output sym_t                       sym        [DEPTH_MAX],
    output count_t                     count      [    SLOTS],
    output logic                       done       [    SLOTS],
    output count_t                     count_next [    SLOTS],
    output logic                       done_next  [    SLOTS]
);

  // The eight input rings U_1 to U_8
  bxb_cnp_ring #(
      .DEPTH    (192),
      .DEPTH_MAX(DEPTH_MAX),
      .WRITERS  (WRITERS)
  ) u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_valid(clear_valid),
      .clear_slot (clear_slot),
      .beat_valid (beat_valid),
      .beat_slot  (beat_slot),
      .beat_addr  (beat_addr),
      .beat_index (beat_index),
      .beat       (beat),
      .wr_valid   (wr_valid),
      .wr_slot    (wr_slot),
      .wr_addr    (wr_addr),
      .wr_index   (wr_index),
      .wr_entry   (wr_entry),
      .fin_valid  (fin_valid),
      .fin_slot   (fin_slot),
      .fin_count  (fin_count),
      .ldr        (ldr),
      .sym        (sym),
      .count      (count),
      .done       (done),
      .count_next (count_next),
      .done_next  (done_next)
  );

endmodule
