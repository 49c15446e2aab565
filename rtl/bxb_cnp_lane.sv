// ============================================================================
// bxb_cnp_lane.sv : one check-node processor, forward-backward chain
// ============================================================================

module bxb_cnp_lane
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    parameter  int unsigned SLOTS      = CNP_CHECKS,
    localparam int unsigned NM_MAX     = CFG.nm_max,
    localparam int unsigned PORTS      = CFG.ports,
    localparam int unsigned SLOT_W     = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned BEATS      = (NM_MAX + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic             slot_lap [SLOTS],
    input logic  [DC_W-1:0] slot_dc  [SLOTS],
    input mode_t            slot_mode[SLOTS],

    input logic                       arrive_valid,
    input logic      [    SLOT_W-1:0] arrive_slot,
    input logic                       in_valid,
    input logic      [    SLOT_W-1:0] in_slot,
    input logic      [    PORT_W-1:0] in_port,
    input logic                       in_alias,
    input logic      [BEAT_IDX_W-1:0] in_beat,
    input msg_beat_t                  in_msg,

    input  logic   [    SLOT_W-1:0] out_slot,
    input  logic   [    PORT_W-1:0] out_port,
    input  logic   [BEAT_IDX_W-1:0] out_beat,
    output logic   [     PORTS-1:0] out_ready,
    output count_t                  out_count,
    output beat_t                   out_entries,
    output sym_t                    out_decision
);

  localparam int unsigned IDX_W = $clog2(NM_MAX);
  localparam int unsigned MIDS = PORTS - 2;
  localparam int unsigned STEPS = 3 * MIDS;
  localparam int unsigned RINGS = PORTS + 3 * MIDS;

  // ==========================================================================
  // Ring and step numbering
  // ==========================================================================
  // Rings: U_1..U_P, then F_2..F_{P-1}, B_2..B_{P-1} and V_2..V_{P-1}.
  // Steps: f_2..f_{P-1}, b_2..b_{P-1}, v_2..v_{P-1}, step k writing ring k.
  function automatic int unsigned ring_u(input int unsigned k);
    return k - 1;
  endfunction

  function automatic int unsigned ring_f(input int unsigned k);
    return PORTS + k - 2;
  endfunction

  function automatic int unsigned ring_b(input int unsigned k);
    return PORTS + MIDS + k - 2;
  endfunction

  function automatic int unsigned ring_v(input int unsigned k);
    return PORTS + 2 * MIDS + k - 2;
  endfunction

  // Step s: kind 0 forward, 1 backward, 2 merge; index k = 2..P-1
  function automatic int unsigned step_kind(input int unsigned s);
    return s / MIDS;
  endfunction

  function automatic int unsigned step_k(input int unsigned s);
    return s % MIDS + 2;
  endfunction

  function automatic int unsigned step_a(input int unsigned s);
    int unsigned k;
    k = step_k(s);
    case (step_kind(
        s
    ))
      0:       return (k == 2) ? ring_u(1) : ring_f(k - 1);
      1:       return (k == PORTS - 1) ? ring_u(PORTS) : ring_b(k + 1);
      default: return (k == 2) ? ring_u(1) : ring_f(k - 1);
    endcase
  endfunction

  function automatic int unsigned step_b(input int unsigned s);
    int unsigned k;
    k = step_k(s);
    case (step_kind(
        s
    ))
      0:       return ring_u(k);
      1:       return ring_u(k);
      default: return (k == PORTS - 1) ? ring_u(PORTS) : ring_b(k + 1);
    endcase
  endfunction

  function automatic int unsigned step_out(input int unsigned s);
    int unsigned k;
    k = step_k(s);
    case (step_kind(
        s
    ))
      0:       return ring_f(k);
      1:       return ring_b(k);
      default: return ring_v(k);
    endcase
  endfunction

  // V_1 = B_2, V_P = F_{P-1}; for dc < P, V_dc lands in ring V_dc by alias
  function automatic int unsigned port_v(input int unsigned p);
    if (p == 0) begin
      return ring_b(2);
    end else if (p == PORTS - 1) begin
      return ring_f(PORTS - 1);
    end
    return ring_v(p + 1);
  endfunction

  // ==========================================================================
  // Rings
  // ==========================================================================
  entry_t [NM_MAX-1:0] ring_entries   [RINGS] [SLOTS];
  count_t              ring_count     [RINGS] [SLOTS];
  logic                ring_done      [RINGS] [SLOTS];
  count_t              ring_count_next[RINGS] [SLOTS];
  logic                ring_done_next [RINGS] [SLOTS];

  logic                step_wr_valid  [STEPS];
  logic   [SLOT_W-1:0] step_wr_slot   [STEPS];
  logic   [ IDX_W-1:0] step_wr_index  [STEPS];
  entry_t              step_wr_entry  [STEPS];
  logic                step_fin_valid [STEPS];
  logic   [SLOT_W-1:0] step_fin_slot  [STEPS];
  count_t              step_fin_count [STEPS];

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic                wr_valid   [2];
    logic   [SLOT_W-1:0] wr_slot    [2];
    logic   [ IDX_W-1:0] wr_index   [2];
    entry_t              wr_entry   [2];
    logic                fin_valid  [2];
    logic   [SLOT_W-1:0] fin_slot   [2];
    count_t              fin_count  [2];
    logic                beat_valid;

    // Inputs land in U rings; U_dc also lands in B_dc when dc < P
    if (r < PORTS) begin : g_input
      assign beat_valid = in_valid && (32'(in_port) == r);
    end else if (r >= ring_b(2) && r < ring_v(2)) begin : g_alias_input
      assign beat_valid = in_valid && in_alias && (32'(in_port) == r - ring_b(2) + 1);
    end else begin : g_no_input
      assign beat_valid = 1'b0;
    end

    // Own step, then F_{k-1} for the V_dc alias
    if (r >= PORTS) begin : g_writer
      localparam int unsigned OWN = r - PORTS;
      assign wr_valid[0]  = step_wr_valid[OWN];
      assign wr_slot[0]   = step_wr_slot[OWN];
      assign wr_index[0]  = step_wr_index[OWN];
      assign wr_entry[0]  = step_wr_entry[OWN];
      assign fin_valid[0] = step_fin_valid[OWN];
      assign fin_slot[0]  = step_fin_slot[OWN];
      assign fin_count[0] = step_fin_count[OWN];
    end else begin : g_no_writer
      assign wr_valid[0]  = 1'b0;
      assign wr_slot[0]   = '0;
      assign wr_index[0]  = '0;
      assign wr_entry[0]  = '0;
      assign fin_valid[0] = 1'b0;
      assign fin_slot[0]  = '0;
      assign fin_count[0] = '0;
    end

    if (r > ring_v(2) && r < ring_v(2) + MIDS) begin : g_alias_writer
      localparam int unsigned K = r - ring_v(2) + 2;
      localparam int unsigned FORWARD = K - 3;
      assign wr_valid[1]  = step_wr_valid[FORWARD] && (32'(slot_dc[step_wr_slot[FORWARD]]) == K);
      assign wr_slot[1]   = step_wr_slot[FORWARD];
      assign wr_index[1]  = step_wr_index[FORWARD];
      assign wr_entry[1]  = step_wr_entry[FORWARD];
      assign fin_valid[1] = step_fin_valid[FORWARD] && (32'(slot_dc[step_fin_slot[FORWARD]]) == K);
      assign fin_slot[1]  = step_fin_slot[FORWARD];
      assign fin_count[1] = step_fin_count[FORWARD];
    end else begin : g_no_alias_writer
      assign wr_valid[1]  = 1'b0;
      assign wr_slot[1]   = '0;
      assign wr_index[1]  = '0;
      assign wr_entry[1]  = '0;
      assign fin_valid[1] = 1'b0;
      assign fin_slot[1]  = '0;
      assign fin_count[1] = '0;
    end

    bxb_cnp_ring #(
        .CFG    (CFG),
        .SLOTS  (SLOTS),
        .WRITERS(2)
    ) u_ring (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_valid(arrive_valid),
        .clear_slot (arrive_slot),
        .beat_valid (beat_valid),
        .beat_slot  (in_slot),
        .beat_index (in_beat),
        .beat       (in_msg),
        .wr_valid   (wr_valid),
        .wr_slot    (wr_slot),
        .wr_index   (wr_index),
        .wr_entry   (wr_entry),
        .fin_valid  (fin_valid),
        .fin_slot   (fin_slot),
        .fin_count  (fin_count),
        .entries    (ring_entries[r]),
        .count      (ring_count[r]),
        .done       (ring_done[r]),
        .count_next (ring_count_next[r]),
        .done_next  (ring_done_next[r])
    );
  end

  // ==========================================================================
  // Elementary steps
  // ==========================================================================
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    localparam int unsigned A = step_a(s);
    localparam int unsigned B = step_b(s);
    localparam int unsigned K = step_k(s);

    logic   [SLOT_W-1:0] next_slot;
    logic                next_lap;
    logic   [SLOT_W-1:0] cur_slot;
    logic                cur_load;
    ldr_t   [       1:0] next_a_ldr;
    ldr_t   [       1:0] next_b_ldr;
    count_t              a_count;
    logic                a_done;
    count_t              b_count;
    logic                b_done;

    assign next_a_ldr = {ring_entries[A][next_slot][1].ldr, ring_entries[A][next_slot][0].ldr};
    assign next_b_ldr = {ring_entries[B][next_slot][1].ldr, ring_entries[B][next_slot][0].ldr};

    // Fill state of the current slot, registered from the next state of the
    // rings, so the wait decision of the step does not pass the slot mux
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        a_count <= '0;
        a_done  <= 1'b0;
        b_count <= '0;
        b_done  <= 1'b0;
      end else begin
        a_count <= ring_count_next[A][cur_load?next_slot : cur_slot];
        a_done  <= ring_done_next[A][cur_load?next_slot : cur_slot];
        b_count <= ring_count_next[B][cur_load?next_slot : cur_slot];
        b_done  <= ring_done_next[B][cur_load?next_slot : cur_slot];
      end
    end

    bxb_ecn #(
        .CFG  (CFG),
        .SLOTS(SLOTS)
    ) u_ecn (
        .clk         (clk),
        .rst_n       (rst_n),
        .next_slot   (next_slot),
        .next_lap    (next_lap),
        .next_arrived(slot_lap[next_slot] == next_lap),
        .next_active (32'(slot_dc[next_slot]) > K),
        .next_nm     (slot_mode[next_slot].nm),
        .next_a_ldr  (next_a_ldr),
        .next_a_count(ring_count[A][next_slot]),
        .next_a_done (ring_done[A][next_slot]),
        .next_b_ldr  (next_b_ldr),
        .next_b_count(ring_count[B][next_slot]),
        .next_b_done (ring_done[B][next_slot]),
        .cur_slot    (cur_slot),
        .cur_load    (cur_load),
        .a_entries   (ring_entries[A][cur_slot]),
        .a_count     (a_count),
        .a_done      (a_done),
        .b_entries   (ring_entries[B][cur_slot]),
        .b_count     (b_count),
        .b_done      (b_done),
        .wr_valid    (step_wr_valid[s]),
        .wr_slot     (step_wr_slot[s]),
        .wr_index    (step_wr_index[s]),
        .wr_entry    (step_wr_entry[s]),
        .fin_valid   (step_fin_valid[s]),
        .fin_slot    (step_fin_slot[s]),
        .fin_count   (step_fin_count[s])
    );
  end

  // ==========================================================================
  // Decision units and their results
  // ==========================================================================
  logic dec_ready[PORTS][SLOTS];
  sym_t dec_sym  [PORTS][SLOTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_dec
    localparam int unsigned U = ring_u(p + 1);
    localparam int unsigned V = port_v(p);

    logic [SLOT_W-1:0] next_slot;
    logic              next_lap;
    logic [SLOT_W-1:0] cur_slot;
    logic              res_valid;
    logic [SLOT_W-1:0] res_slot;
    sym_t              res_sym;

    bxb_cnp_dec #(
        .CFG  (CFG),
        .SLOTS(SLOTS)
    ) u_dec (
        .clk         (clk),
        .rst_n       (rst_n),
        .next_slot   (next_slot),
        .next_lap    (next_lap),
        .next_arrived(slot_lap[next_slot] == next_lap),
        .next_active (32'(slot_dc[next_slot]) > p),
        .cur_slot    (cur_slot),
        .field       (slot_mode[cur_slot].field),
        .offset      (slot_mode[cur_slot].offset),
        .u_entries   (ring_entries[U][cur_slot]),
        .u_count     (ring_count[U][cur_slot]),
        .u_done      (ring_done[U][cur_slot]),
        .v_entries   (ring_entries[V][cur_slot]),
        .v_count     (ring_count[V][cur_slot]),
        .v_done      (ring_done[V][cur_slot]),
        .res_valid   (res_valid),
        .res_slot    (res_slot),
        .res_sym     (res_sym)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < SLOTS; k++) begin
          dec_ready[p][k] <= 1'b0;
        end
      end else begin
        if (arrive_valid) begin
          dec_ready[p][arrive_slot] <= 1'b0;
        end
        if (res_valid) begin
          dec_ready[p][res_slot] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (res_valid) begin
        dec_sym[p][res_slot] <= res_sym;
      end
    end

    assign out_ready[p] = dec_ready[p][out_slot];
  end

  // ==========================================================================
  // Output beat
  // ==========================================================================
  entry_t [NM_MAX-1:0] port_entries[PORTS];
  count_t              port_count  [PORTS];
  sym_t                port_sym    [PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_out
    assign port_entries[p] = ring_entries[port_v(p)][out_slot];
    assign port_count[p]   = ring_count[port_v(p)][out_slot];
    assign port_sym[p]     = dec_sym[p][out_slot];
  end

  // Entries past the count are sent as zero
  always_comb begin
    out_count    = port_count[out_port];
    out_decision = port_sym[out_port];
    for (int e = 0; e < BEAT_ENTRIES; e++) begin
      int unsigned index;
      index = 32'(out_beat) * BEAT_ENTRIES + e;
      out_entries[e] = (index < 32'(out_count)) ? port_entries[out_port][index%NM_MAX] : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < PORTS; p++) begin : g_port_checks
    localparam int unsigned V = port_v(p);

    a_result_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_dec[p].res_valid |-> ring_done[V][g_dec[p].res_slot])
    else $error("bxb_cnp_lane: decision before its message is complete");
  end

  for (genvar s = 0; s < STEPS; s++) begin : g_step_checks
    localparam int unsigned A = step_a(s);
    localparam int unsigned B = step_b(s);

    a_fill_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        (g_step[s].a_count == ring_count[A][g_step[s].cur_slot])
        && (g_step[s].a_done == ring_done[A][g_step[s].cur_slot])
        && (g_step[s].b_count == ring_count[B][g_step[s].cur_slot])
        && (g_step[s].b_done == ring_done[B][g_step[s].cur_slot]))
    else $error("bxb_cnp_lane: registered fill state disagrees with the rings");
  end

  for (genvar r = PORTS; r < RINGS; r++) begin : g_message_checks
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      logic   done;
      count_t count;
      ldr_t   first_ldr;
      assign done      = ring_done[r][k];
      assign count     = ring_count[r][k];
      assign first_ldr = ring_entries[r][k][0].ldr;

      a_message_valid :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          done
      ) |-> (count >= COUNT_W'(1)) && (first_ldr == '0))
      else $error("bxb_cnp_lane: message without entries or not starting at LDR 0");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
