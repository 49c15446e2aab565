// ============================================================================
// bxb_cnp_front.sv : operand front end of one elementary step
// ============================================================================

module bxb_cnp_front
  import bxb_pkg::*;
  import bxb_cnp_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_DEFAULT,
    parameter  int unsigned SLOTS     = CNP_CHECKS,
    parameter  int unsigned K         = 2,
    parameter  int unsigned A_DEPTH   = 64,
    parameter  logic        A_INPUT   = 1'b0,
    parameter  int unsigned B_DEPTH   = CNP_ENTRIES,
    parameter  logic        B_INPUT   = 1'b1,
    parameter  int unsigned U_DEPTH   = CNP_ENTRIES,
    parameter  logic        ALT_A     = 1'b1,
    parameter  logic        ALT_B     = 1'b0,
    parameter  int unsigned OUT_DEPTH = 64,
    parameter  int unsigned OUT_READS = 2,
    parameter  logic        V_WRITE   = 1'b0,
    parameter  int unsigned V_DEPTH   = 64,
    parameter  int unsigned V_READS   = 1,
    localparam int unsigned NM_MAX    = CFG.nm_max,
    localparam int unsigned SLOT_W    = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned IDX_W     = $clog2(NM_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                   slot_lap  [SLOTS],
    input logic  [      DC_W-1:0] slot_dc   [SLOTS],
    input mode_t                  slot_mode [SLOTS],
    input logic  [CNP_BASE_W-1:0] slot_base [SLOTS],
    input logic  [CNP_ADDR_W-1:0] slot_ubase[SLOTS],

    input logic [CNP_BASE_W-1:0] out_progress[OUT_READS],
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by a forward step that also writes a V ring
    input logic [CNP_BASE_W-1:0] v_progress  [  V_READS],
    /* verilator lint_on UNUSEDSIGNAL */

    input ldr_t   a_ring_ldr       [A_DEPTH],
    input sym_t   a_ring_sym       [A_DEPTH],
    input count_t a_ring_count     [  SLOTS],
    input logic   a_ring_done      [  SLOTS],
    input count_t a_ring_count_next[  SLOTS],
    input logic   a_ring_done_next [  SLOTS],
    input ldr_t   b_ring_ldr       [B_DEPTH],
    input sym_t   b_ring_sym       [B_DEPTH],
    input count_t b_ring_count     [  SLOTS],
    input logic   b_ring_done      [  SLOTS],
    input count_t b_ring_count_next[  SLOTS],
    input logic   b_ring_done_next [  SLOTS],
    /* verilator lint_off UNUSEDSIGNAL */
    // Input ring U_{K+1}, read in place of A or B for checks with dc = K + 1
    input ldr_t   alt_ldr          [U_DEPTH],
    input sym_t   alt_sym          [U_DEPTH],
    input count_t alt_count        [  SLOTS],
    input logic   alt_done         [  SLOTS],
    input count_t alt_count_next   [  SLOTS],
    input logic   alt_done_next    [  SLOTS],
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic   [SLOT_W-1:0]          next_slot,
    input  logic                         next_lap,
    input  logic                         take,
    input  logic                         busy,
    input  logic   [SLOT_W-1:0]          cur_slot,
    input  logic                         cur_load,
    output logic                         ahead_valid,
    output logic                         ahead_active,
    output logic   [  NM_W-1:0]          ahead_nm,
    output logic                         ahead_minmax,
    output logic                         ahead_room,
    output ldr_t   [       1:0]          next_a_ldr,
    output count_t                       next_a_count,
    output logic                         next_a_done,
    output ldr_t   [       1:0]          next_b_ldr,
    output count_t                       next_b_count,
    output logic                         next_b_done,
    input  logic   [       2:0][IDX_W:0] a_rows,
    output ldr_t   [       2:0]          a_ldr,
    output sym_t                         a_sym,
    output count_t                       a_count,
    output logic                         a_done,
    input  logic   [       2:0][IDX_W:0] b_cols,
    output ldr_t   [       2:0]          b_ldr,
    output sym_t                         b_sym,
    output count_t                       b_count,
    output logic                         b_done,

    /* verilator lint_off UNUSEDSIGNAL */
    // Valids and the finish slot are read only for the second write into V
    input  logic                  wr_valid,
    input  logic [    SLOT_W-1:0] wr_slot,
    input  logic [     IDX_W-1:0] wr_index,
    input  logic                  fin_valid,
    input  logic [    SLOT_W-1:0] fin_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CNP_ADDR_W-1:0] wr_addr,
    output logic                  v_wr_valid,
    output logic [CNP_ADDR_W-1:0] v_wr_addr,
    output logic                  v_fin_valid,

    output logic [CNP_BASE_W-1:0] progress
);

  typedef cnp_base_t base_t;
  typedef cnp_addr_t addr_t;

  localparam int unsigned A_AW = $clog2(A_DEPTH);
  localparam int unsigned B_AW = $clog2(B_DEPTH);
  localparam int unsigned U_AW = $clog2(U_DEPTH);

  // Entries from the depth of a ring up to the U depth are tied to zero in
  // bxb_cnp_ring, so a read there gives zero here too. The U rings are read
  // whole.
  function automatic logic in_ring(input addr_t index, input int unsigned depth);
    return (depth != (1 << $clog2(depth))) || (32'(index) < depth);
  endfunction

  // ==========================================================================
  // Look-ahead of the next check
  // ==========================================================================
  logic                  next_alias;
  addr_t                 next_a_base;
  addr_t                 next_b_base;
  base_t                 next_end;
  logic  [OUT_READS-1:0] fits;
  logic  [  V_READS-1:0] v_fits;
  logic                  next_room;
  logic                  ahead_alias;
  addr_t                 ahead_a_base;
  addr_t                 ahead_b_base;
  base_t                 ahead_end;

  // Ring choice, block bases and room of the next check
  assign next_alias = (32'(slot_dc[next_slot]) == K + 1);
  assign next_a_base = (ALT_A && next_alias) ? block_addr(
      1'b1, U_DEPTH, slot_base[next_slot], slot_ubase[next_slot]
  ) : block_addr(
      A_INPUT, A_DEPTH, slot_base[next_slot], slot_ubase[next_slot]
  );
  assign next_b_base = (ALT_B && next_alias) ? block_addr(
      1'b1, U_DEPTH, slot_base[next_slot], slot_ubase[next_slot]
  ) : block_addr(
      B_INPUT, B_DEPTH, slot_base[next_slot], slot_ubase[next_slot]
  );
  assign next_end = block_end(slot_base[next_slot], slot_mode[next_slot].nm);

  // Space in the output ring for the whole block of the next check
  for (genvar i = 0; i < OUT_READS; i++) begin : g_fits
    assign fits[i] = block_fits(next_end, out_progress[i], OUT_DEPTH);
  end

  // A forward step of a check with dc = K + 1 also fills ring V_{K+1}
  for (genvar i = 0; i < V_READS; i++) begin : g_v_fits
    if (V_WRITE) begin : g_reader
      assign v_fits[i] = (32'(slot_dc[next_slot]) != K + 1) || block_fits(
          next_end, v_progress[i], V_DEPTH
      );
    end else begin : g_other
      assign v_fits[i] = 1'b1;
    end
  end
  assign next_room = &fits && &v_fits;

  // The next check is looked up a cycle ahead, so the table reads and the
  // room test do not reach the start decision. The copy holds only when
  // the step took nothing, which leaves next_slot as it was. Progress
  // pointers only grow, so a room test a cycle old can only be late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid  <= 1'b0;
      ahead_active <= 1'b0;
      ahead_nm     <= '0;
      ahead_minmax <= 1'b0;
      ahead_alias  <= 1'b0;
      ahead_a_base <= '0;
      ahead_b_base <= '0;
      ahead_end    <= '0;
      ahead_room   <= 1'b0;
    end else begin
      ahead_valid  <= (slot_lap[next_slot] == next_lap) && !take;
      ahead_active <= (32'(slot_dc[next_slot]) > K);
      ahead_nm     <= slot_mode[next_slot].nm;
      ahead_minmax <= slot_mode[next_slot].minmax;
      ahead_alias  <= next_alias;
      ahead_a_base <= next_a_base;
      ahead_b_base <= next_b_base;
      ahead_end    <= next_end;
      ahead_room   <= next_room;
    end
  end

  // First two entries of the next check, read before its start
  for (genvar j = 0; j < 2; j++) begin : g_next
    addr_t a_index;
    addr_t b_index;
    assign a_index = ahead_a_base | addr_t'(j);
    assign b_index = ahead_b_base | addr_t'(j);
    assign next_a_ldr[j] = (ALT_A && ahead_alias) ? alt_ldr[U_AW'(a_index)] : in_ring(
        a_index, A_DEPTH
    ) ? a_ring_ldr[A_AW'(a_index)] : '0;
    assign next_b_ldr[j] = (ALT_B && ahead_alias) ? alt_ldr[U_AW'(b_index)] : in_ring(
        b_index, B_DEPTH
    ) ? b_ring_ldr[B_AW'(b_index)] : '0;
  end

  assign next_a_count = (ALT_A && ahead_alias) ? alt_count[next_slot] : a_ring_count[next_slot];
  assign next_a_done  = (ALT_A && ahead_alias) ? alt_done[next_slot] : a_ring_done[next_slot];
  assign next_b_count = (ALT_B && ahead_alias) ? alt_count[next_slot] : b_ring_count[next_slot];
  assign next_b_done  = (ALT_B && ahead_alias) ? alt_done[next_slot] : b_ring_done[next_slot];

  // ==========================================================================
  // Operands of the current check
  // ==========================================================================
  logic  cur_alias;
  addr_t cur_a_base;
  addr_t cur_b_base;
  base_t done_end;

  // Ring choice and block addresses, registered at the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_alias  <= 1'b0;
      cur_a_base <= '0;
      cur_b_base <= '0;
      done_end   <= '0;
    end else begin
      if (cur_load) begin
        cur_alias  <= ahead_alias;
        cur_a_base <= ahead_a_base;
        cur_b_base <= ahead_b_base;
      end
      if (take) begin
        done_end <= ahead_end;
      end
    end
  end

  assign progress = busy ? slot_base[cur_slot] : done_end;

  // Rows of A and columns of B for the extraction loop
  for (genvar j = 0; j < 3; j++) begin : g_read
    addr_t a_index;
    addr_t b_index;
    assign a_index = cur_a_base | addr_t'(a_rows[j][IDX_W-1:0]);
    assign b_index = cur_b_base | addr_t'(b_cols[j][IDX_W-1:0]);
    assign a_ldr[j] = (ALT_A && cur_alias) ? alt_ldr[U_AW'(a_index)] : in_ring(
        a_index, A_DEPTH
    ) ? a_ring_ldr[A_AW'(a_index)] : '0;
    assign b_ldr[j] = (ALT_B && cur_alias) ? alt_ldr[U_AW'(b_index)] : in_ring(
        b_index, B_DEPTH
    ) ? b_ring_ldr[B_AW'(b_index)] : '0;

    if (j == 0) begin : g_sym
      assign a_sym = (ALT_A && cur_alias) ? alt_sym[U_AW'(a_index)] : in_ring(
          a_index, A_DEPTH
      ) ? a_ring_sym[A_AW'(a_index)] : '0;
      assign b_sym = (ALT_B && cur_alias) ? alt_sym[U_AW'(b_index)] : in_ring(
          b_index, B_DEPTH
      ) ? b_ring_sym[B_AW'(b_index)] : '0;
    end
  end

  // Fill state of the current check, registered from the next state of
  // the rings, so the wait decision of the step does not pass the slot mux
  logic              fill_alias;
  logic [SLOT_W-1:0] fill_slot;

  assign fill_alias = cur_load ? ahead_alias : cur_alias;
  assign fill_slot  = cur_load ? next_slot : cur_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_count <= '0;
      a_done  <= 1'b0;
      b_count <= '0;
      b_done  <= 1'b0;
    end else begin
      a_count <= (ALT_A && fill_alias) ? alt_count_next[fill_slot] : a_ring_count_next[fill_slot];
      a_done  <= (ALT_A && fill_alias) ? alt_done_next[fill_slot] : a_ring_done_next[fill_slot];
      b_count <= (ALT_B && fill_alias) ? alt_count_next[fill_slot] : b_ring_count_next[fill_slot];
      b_done  <= (ALT_B && fill_alias) ? alt_done_next[fill_slot] : b_ring_done_next[fill_slot];
    end
  end

  // ==========================================================================
  // Output writes
  // ==========================================================================
  assign wr_addr = block_addr(1'b0, OUT_DEPTH, slot_base[wr_slot], '0) | addr_t'(wr_index);

  // For dc = K + 1 the output goes to V_{K+1} as well
  if (V_WRITE) begin : g_v_write
    assign v_wr_valid  = wr_valid && (32'(slot_dc[wr_slot]) == K + 1);
    assign v_wr_addr   = block_addr(1'b0, V_DEPTH, slot_base[wr_slot], '0) | addr_t'(wr_index);
    assign v_fin_valid = fin_valid && (32'(slot_dc[fin_slot]) == K + 1);
  end else begin : g_no_v_write
    assign v_wr_valid  = 1'b0;
    assign v_wr_addr   = '0;
    assign v_fin_valid = 1'b0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic   fill_a_done;
  logic   fill_b_done;
  count_t fill_a_count;
  count_t fill_b_count;

  assign fill_a_count = (ALT_A && cur_alias) ? alt_count[cur_slot] : a_ring_count[cur_slot];
  assign fill_a_done  = (ALT_A && cur_alias) ? alt_done[cur_slot] : a_ring_done[cur_slot];
  assign fill_b_count = (ALT_B && cur_alias) ? alt_count[cur_slot] : b_ring_count[cur_slot];
  assign fill_b_done  = (ALT_B && cur_alias) ? alt_done[cur_slot] : b_ring_done[cur_slot];

  a_fill_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (a_count == fill_a_count) && (a_done == fill_a_done)
      && (b_count == fill_b_count) && (b_done == fill_b_done))
  else $error("bxb_cnp_front: registered fill state disagrees with the rings");

  // The copy of the next check matches a fresh lookup while it holds
  a_ahead_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_valid |-> (slot_lap[next_slot] == next_lap)
                   && (ahead_alias == next_alias)
                   && (ahead_a_base == next_a_base)
                   && (ahead_b_base == next_b_base)
                   && (ahead_nm == slot_mode[next_slot].nm)
                   && (ahead_minmax == slot_mode[next_slot].minmax)
                   && (!ahead_room || next_room))
  else $error("bxb_cnp_front: look-ahead of the next check disagrees with the table");

  a_start_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_load |-> (slot_lap[next_slot] == next_lap))
  else $error("bxb_cnp_front: step started a check that has not arrived");

  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) cur_load |-> next_room)
  else $error("bxb_cnp_front: step started without room in its output ring");
`endif

endmodule
