// ============================================================================
// bxb_cnp_port.sv : decision and beat read of one CNP port
// ============================================================================

module bxb_cnp_port
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    parameter  int unsigned SLOTS      = CNP_CHECKS,
    parameter  int unsigned PORT       = 0,
    parameter  int unsigned U_DEPTH    = CNP_ENTRIES,
    parameter  int unsigned V_DEPTH    = 64,
    localparam int unsigned NM_MAX     = CFG.nm_max,
    localparam int unsigned SLOT_W     = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned BEATS      = (NM_MAX + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                   slot_lap  [SLOTS],
    input logic  [      DC_W-1:0] slot_dc   [SLOTS],
    input mode_t                  slot_mode [SLOTS],
    input logic  [CNP_BASE_W-1:0] slot_base [SLOTS],
    input logic  [CNP_ADDR_W-1:0] slot_ubase[SLOTS],

    input logic              arrive_valid,
    input logic [SLOT_W-1:0] arrive_slot,

    input ldr_t   u_ldr  [U_DEPTH],
    input sym_t   u_sym  [U_DEPTH],
    input count_t u_count[  SLOTS],
    input logic   u_done [  SLOTS],
    /* verilator lint_off UNUSEDSIGNAL */
    // Entries past V_DEPTH are constant zero in the ring
    input ldr_t   v_ldr  [U_DEPTH],
    input sym_t   v_sym  [U_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    input count_t v_count[  SLOTS],
    input logic   v_done [  SLOTS],

    output logic [CNP_BASE_W-1:0] progress,
    output logic                  ready   [SLOTS],

    input  logic   [    SLOT_W-1:0] out_slot,
    input  logic   [BEAT_IDX_W-1:0] out_beat,
    input  logic   [CNP_ADDR_W-1:0] out_base,
    output count_t                  out_count,
    output beat_t                   out_entries,
    output sym_t                    out_decision
);

  localparam int unsigned IDX_W = $clog2(NM_MAX);

  typedef logic [CNP_BASE_W-1:0] base_t;
  typedef logic [CNP_ADDR_W-1:0] addr_t;

  // ==========================================================================
  // Decision unit
  // ==========================================================================
  logic   [SLOT_W-1:0] next_slot;
  logic                next_lap;
  logic   [SLOT_W-1:0] cur_slot;
  logic                take;
  logic                busy;
  base_t               done_end;
  addr_t               v_base;
  logic   [ IDX_W-1:0] v_index;
  entry_t              v_entry;
  ldr_t                v_last_ldr;
  logic                res_valid;
  logic   [SLOT_W-1:0] res_slot;
  sym_t                res_sym;

  assign v_base      = addr_t'(slot_base[cur_slot] & base_t'(V_DEPTH - 1));
  assign v_entry.ldr = v_ldr[v_base|addr_t'(v_index)];
  assign v_entry.sym = v_sym[v_base|addr_t'(v_index)];
  // A complete message holds 1 to NM_MAX entries, so only the low bits of the
  // count are ORed in, and the index stays below V_DEPTH with no count
  assign v_last_ldr  = v_ldr[v_base|addr_t'(IDX_W'(v_count[cur_slot]-1'b1))];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_end <= '0;
    end else if (take) begin
      done_end <= slot_base[next_slot] + base_t'(cnp_block(slot_mode[next_slot].nm));
    end
  end

  assign progress = busy ? slot_base[cur_slot] : done_end;

  bxb_cnp_dec #(
      .CFG    (CFG),
      .SLOTS  (SLOTS),
      .U_DEPTH(U_DEPTH)
  ) u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .next_slot   (next_slot),
      .next_lap    (next_lap),
      .next_arrived(slot_lap[next_slot] == next_lap),
      .next_active (32'(slot_dc[next_slot]) > PORT),
      .take        (take),
      .busy        (busy),
      .cur_slot    (cur_slot),
      .field       (slot_mode[cur_slot].field),
      .offset      (slot_mode[cur_slot].offset),
      .minmax      (slot_mode[cur_slot].minmax),
      .u_ldr       (u_ldr),
      .u_sym       (u_sym),
      .u_base      (slot_ubase[cur_slot]),
      .u_count     (u_count[cur_slot]),
      .u_done      (u_done[cur_slot]),
      .v_index     (v_index),
      .v_entry     (v_entry),
      .v_last_ldr  (v_last_ldr),
      .v_count     (v_count[cur_slot]),
      .v_done      (v_done[cur_slot]),
      .res_valid   (res_valid),
      .res_slot    (res_slot),
      .res_sym     (res_sym)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  sym_t dec_sym[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SLOTS; k++) begin
        ready[k] <= 1'b0;
      end
    end else begin
      if (arrive_valid) begin
        ready[arrive_slot] <= 1'b0;
      end
      if (res_valid) begin
        ready[res_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      dec_sym[res_slot] <= res_sym;
    end
  end

  // ==========================================================================
  // Beat read
  // ==========================================================================
  // One row of BEAT_ENTRIES entries is read and shifted by the offset of the
  // block inside the row. A block of fewer entries than a row starts at a
  // multiple of its size, so only the offset in whole blocks of the smallest
  // size is shifted. Entries past the count are set to zero.
  localparam int unsigned BLOCK_MIN = 4;
  localparam int unsigned ROW_LOW_W = $clog2(BEAT_ENTRIES);
  localparam int unsigned BLOCK_SHIFT_W = $clog2(BEAT_ENTRIES / BLOCK_MIN);
  localparam int unsigned LOW_W = $clog2(BLOCK_MIN);
  localparam int unsigned LINE_ROW_W = $clog2(V_DEPTH / BEAT_ENTRIES);
  localparam logic [SLOT_W-1:0] SLOT_TOP = SLOT_W'(1) << (SLOT_W - 1);

  logic   [       SLOT_W-1:0] out_index;
  addr_t                      base;
  logic   [   LINE_ROW_W-1:0] row;
  logic   [BLOCK_SHIFT_W-1:0] shift;
  entry_t                     line      [BEAT_ENTRIES];

  // The output slot counter wraps at SLOTS - 1. Past it only the top bit is
  // cleared, so the clamp sits on the last select level of the multiplexers.
  assign out_index    = (32'(out_slot) < SLOTS) ? out_slot : (out_slot & ~SLOT_TOP);
  assign base         = out_base & addr_t'(V_DEPTH - 1);
  assign row          = LINE_ROW_W'(base >> ROW_LOW_W) | LINE_ROW_W'(out_beat);
  assign shift        = BLOCK_SHIFT_W'(base >> $clog2(BLOCK_MIN));
  assign out_count    = v_count[out_index];
  assign out_decision = dec_sym[out_index];

  for (genvar e = 0; e < BEAT_ENTRIES; e++) begin : g_line
    assign line[e].ldr = v_ldr[addr_t'({row, ROW_LOW_W'(e)})];
    assign line[e].sym = v_sym[addr_t'({row, ROW_LOW_W'(e)})];
  end

  for (genvar e = 0; e < BEAT_ENTRIES; e++) begin : g_entry
    localparam int unsigned GROUP = e / BLOCK_MIN;
    localparam int unsigned LOW = e % BLOCK_MIN;

    logic [BLOCK_SHIFT_W-1:0] group;
    logic                     keep;

    assign group = BLOCK_SHIFT_W'(GROUP) + shift;
    assign keep = (32'(out_beat) * BEAT_ENTRIES + e) < 32'(out_count);
    assign out_entries[e] = keep ? line[{group, LOW_W'(LOW)}] : '0;
  end

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  // The V reads rely on a block inside V_DEPTH and V_DEPTH inside the U size
  if (V_DEPTH > U_DEPTH || (1 << IDX_W) > V_DEPTH) begin : g_bad_depth
    $error(
        "bxb_cnp_port: V depth %0d must lie between %0d and the U depth %0d",
        V_DEPTH,
        1 << IDX_W,
        U_DEPTH
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_result_complete :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> v_done[res_slot])
  else $error("bxb_cnp_port: decision before its message is complete");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
