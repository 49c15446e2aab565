// ============================================================================
// bxb_lay_cnp_front_fwd.sv : CNP front end of forward step f_3
// ============================================================================

module bxb_lay_cnp_front_fwd
  import bxb_pkg::*;
#(
    localparam int unsigned SLOTS     = CNP_CHECKS,
    localparam int unsigned SLOT_W    = $clog2(SLOTS),
    localparam int unsigned IDX_W     = $clog2(CFG_DEFAULT.nm_max),
    localparam int unsigned A_DEPTH   = 128,
    localparam int unsigned B_DEPTH   = CNP_ENTRIES,
    localparam int unsigned U_DEPTH   = CNP_ENTRIES,
    localparam int unsigned OUT_READS = 2,
    localparam int unsigned V_READS   = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             slot_lap         [    SLOTS],
    input  logic   [      DC_W-1:0]          slot_dc          [    SLOTS],
    input  mode_t                            slot_mode        [    SLOTS],
    input  logic   [CNP_BASE_W-1:0]          slot_base        [    SLOTS],
    input  logic   [CNP_ADDR_W-1:0]          slot_ubase       [    SLOTS],
    input  logic   [CNP_BASE_W-1:0]          out_progress     [OUT_READS],
    input  logic   [CNP_BASE_W-1:0]          v_progress       [  V_READS],
    input  ldr_t                             a_ring_ldr       [  A_DEPTH],
    input  sym_t                             a_ring_sym       [  A_DEPTH],
    input  count_t                           a_ring_count     [    SLOTS],
    input  logic                             a_ring_done      [    SLOTS],
    input  count_t                           a_ring_count_next[    SLOTS],
    input  logic                             a_ring_done_next [    SLOTS],
    input  ldr_t                             b_ring_ldr       [  B_DEPTH],
    input  sym_t                             b_ring_sym       [  B_DEPTH],
    input  count_t                           b_ring_count     [    SLOTS],
    input  logic                             b_ring_done      [    SLOTS],
    input  count_t                           b_ring_count_next[    SLOTS],
    input  logic                             b_ring_done_next [    SLOTS],
    input  logic   [    SLOT_W-1:0]          next_slot,
    input  logic                             next_lap,
    input  logic                             take,
    input  logic                             busy,
    input  logic   [    SLOT_W-1:0]          cur_slot,
    input  logic                             cur_load,
    output logic                             ahead_valid,
    output logic                             ahead_active,
    output logic   [      NM_W-1:0]          ahead_nm,
    output logic                             ahead_minmax,
    output logic                             ahead_room,
    output ldr_t   [           1:0]          next_a_ldr,
    output count_t                           next_a_count,
    output logic                             next_a_done,
    output ldr_t   [           1:0]          next_b_ldr,
    output count_t                           next_b_count,
    output logic                             next_b_done,
    input  logic   [           2:0][IDX_W:0] a_rows,
    output ldr_t   [           2:0]          a_ldr,
    output sym_t                             a_sym,
    output count_t                           a_count,
    output logic                             a_done,
    input  logic   [           2:0][IDX_W:0] b_cols,
    output ldr_t   [           2:0]          b_ldr,
    output sym_t                             b_sym,
    output count_t                           b_count,
    output logic                             b_done,
    input  logic                             wr_valid,
    input  logic   [    SLOT_W-1:0]          wr_slot,
    input  logic   [     IDX_W-1:0]          wr_index,
    input  logic                             fin_valid,
    input  logic   [    SLOT_W-1:0]          fin_slot,
    output logic   [CNP_ADDR_W-1:0]          wr_addr,
    output logic                             v_wr_valid,
    output logic   [CNP_ADDR_W-1:0]          v_wr_addr,
    output logic                             v_fin_valid,
    output logic   [CNP_BASE_W-1:0]          progress
);

  // f_3 reads F_2 and U_3, writes F_3 and, at dc = 4, V_4. It has no
  // alternate ring, so that port is tied off.
  ldr_t   alt_ldr       [U_DEPTH];
  sym_t   alt_sym       [U_DEPTH];
  count_t alt_count     [  SLOTS];
  logic   alt_done      [  SLOTS];
  count_t alt_count_next[  SLOTS];
  logic   alt_done_next [  SLOTS];

  for (genvar e = 0; e < U_DEPTH; e++) begin : g_alt_entry
    assign alt_ldr[e] = '0;
    assign alt_sym[e] = '0;
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_alt_slot
    assign alt_count[k]      = '0;
    assign alt_done[k]       = '0;
    assign alt_count_next[k] = '0;
    assign alt_done_next[k]  = '0;
  end

  bxb_cnp_front #(
      .K        (3),
      .A_DEPTH  (A_DEPTH),
      .A_INPUT  (1'b0),
      .B_DEPTH  (B_DEPTH),
      .B_INPUT  (1'b1),
      .U_DEPTH  (U_DEPTH),
      .ALT_A    (1'b0),
      .ALT_B    (1'b0),
      .OUT_DEPTH(128),
      .OUT_READS(OUT_READS),
      .V_WRITE  (1'b1),
      .V_DEPTH  (128),
      .V_READS  (V_READS)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_lap         (slot_lap),
      .slot_dc          (slot_dc),
      .slot_mode        (slot_mode),
      .slot_base        (slot_base),
      .slot_ubase       (slot_ubase),
      .out_progress     (out_progress),
      .v_progress       (v_progress),
      .a_ring_ldr       (a_ring_ldr),
      .a_ring_sym       (a_ring_sym),
      .a_ring_count     (a_ring_count),
      .a_ring_done      (a_ring_done),
      .a_ring_count_next(a_ring_count_next),
      .a_ring_done_next (a_ring_done_next),
      .b_ring_ldr       (b_ring_ldr),
      .b_ring_sym       (b_ring_sym),
      .b_ring_count     (b_ring_count),
      .b_ring_done      (b_ring_done),
      .b_ring_count_next(b_ring_count_next),
      .b_ring_done_next (b_ring_done_next),
      .alt_ldr          (alt_ldr),
      .alt_sym          (alt_sym),
      .alt_count        (alt_count),
      .alt_done         (alt_done),
      .alt_count_next   (alt_count_next),
      .alt_done_next    (alt_done_next),
      .next_slot        (next_slot),
      .next_lap         (next_lap),
      .take             (take),
      .busy             (busy),
      .cur_slot         (cur_slot),
      .cur_load         (cur_load),
      .ahead_valid      (ahead_valid),
      .ahead_active     (ahead_active),
      .ahead_nm         (ahead_nm),
      .ahead_minmax     (ahead_minmax),
      .ahead_room       (ahead_room),
      .next_a_ldr       (next_a_ldr),
      .next_a_count     (next_a_count),
      .next_a_done      (next_a_done),
      .next_b_ldr       (next_b_ldr),
      .next_b_count     (next_b_count),
      .next_b_done      (next_b_done),
      .a_rows           (a_rows),
      .a_ldr            (a_ldr),
      .a_sym            (a_sym),
      .a_count          (a_count),
      .a_done           (a_done),
      .b_cols           (b_cols),
      .b_ldr            (b_ldr),
      .b_sym            (b_sym),
      .b_count          (b_count),
      .b_done           (b_done),
      .wr_valid         (wr_valid),
      .wr_slot          (wr_slot),
      .wr_index         (wr_index),
      .fin_valid        (fin_valid),
      .fin_slot         (fin_slot),
      .wr_addr          (wr_addr),
      .v_wr_valid       (v_wr_valid),
      .v_wr_addr        (v_wr_addr),
      .v_fin_valid      (v_fin_valid),
      .progress         (progress)
  );

endmodule
