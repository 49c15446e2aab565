// ============================================================================
// bxb_lay_cnp_port_3.sv : CNP port 3 with its decision unit
// ============================================================================

module bxb_lay_cnp_port_3
  import bxb_pkg::*;
#(
    localparam int unsigned SLOTS      = CNP_CHECKS,
    localparam int unsigned SLOT_W     = $clog2(SLOTS),
    localparam int unsigned BEATS      = (CFG_DEFAULT.nm_max + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1,
    localparam int unsigned U_DEPTH    = CNP_ENTRIES
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    slot_lap    [  SLOTS],
    input  logic   [      DC_W-1:0] slot_dc     [  SLOTS],
    input  mode_t                   slot_mode   [  SLOTS],
    input  logic   [CNP_BASE_W-1:0] slot_base   [  SLOTS],
    input  logic   [CNP_ADDR_W-1:0] slot_ubase  [  SLOTS],
    input  logic                    arrive_valid,
    input  logic   [    SLOT_W-1:0] arrive_slot,
    input  ldr_t                    u_ldr       [U_DEPTH],
    input  sym_t                    u_sym       [U_DEPTH],
    input  count_t                  u_count     [  SLOTS],
    input  logic                    u_done      [  SLOTS],
    input  ldr_t                    v_ldr       [U_DEPTH],
    input  sym_t                    v_sym       [U_DEPTH],
    input  count_t                  v_count     [  SLOTS],
    input  logic                    v_done      [  SLOTS],
    output logic   [CNP_BASE_W-1:0] progress,
    output logic                    ready       [  SLOTS],
    input  logic   [    SLOT_W-1:0] out_slot,
    input  logic   [BEAT_IDX_W-1:0] out_beat,
    input  logic   [CNP_ADDR_W-1:0] out_base,
    output count_t                  out_count,
    output beat_t                   out_entries,
    output sym_t                    out_decision
);

  // Port 3 reads U_4 and V_4 (128 entries)
  bxb_cnp_port #(
      .PORT   (3),
      .U_DEPTH(U_DEPTH),
      .V_DEPTH(128)
  ) u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_lap    (slot_lap),
      .slot_dc     (slot_dc),
      .slot_mode   (slot_mode),
      .slot_base   (slot_base),
      .slot_ubase  (slot_ubase),
      .arrive_valid(arrive_valid),
      .arrive_slot (arrive_slot),
      .u_ldr       (u_ldr),
      .u_sym       (u_sym),
      .u_count     (u_count),
      .u_done      (u_done),
      .v_ldr       (v_ldr),
      .v_sym       (v_sym),
      .v_count     (v_count),
      .v_done      (v_done),
      .progress    (progress),
      .ready       (ready),
      .out_slot    (out_slot),
      .out_beat    (out_beat),
      .out_base    (out_base),
      .out_count   (out_count),
      .out_entries (out_entries),
      .out_decision(out_decision)
  );

endmodule
