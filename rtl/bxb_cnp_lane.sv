// ============================================================================
// bxb_cnp_lane.sv : one check-node processor, forward-backward chain
// ============================================================================

module bxb_cnp_lane
  import bxb_cnp_pkg::*;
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

    input logic                   slot_lap    [SLOTS],
    input logic  [      DC_W-1:0] slot_dc     [SLOTS],
    input mode_t                  slot_mode   [SLOTS],
    input logic  [CNP_BASE_W-1:0] slot_base   [SLOTS],
    input logic  [CNP_ADDR_W-1:0] slot_ubase  [SLOTS],
    input logic  [CNP_BASE_W-1:0] out_progress,

    input logic                       arrive_valid,
    input logic      [    SLOT_W-1:0] arrive_slot,
    input logic                       in_load,
    input logic                       in_valid,
    input logic      [    SLOT_W-1:0] in_slot,
    input logic      [CNP_BASE_W-1:0] in_base,
    input logic      [CNP_ADDR_W-1:0] in_ubase,
    input logic      [    PORT_W-1:0] in_port,
    input logic      [BEAT_IDX_W-1:0] in_beat,
    input msg_beat_t                  in_msg,

    output logic   [     PORTS-1:0] out_ready   [SLOTS],
    input  logic                    out_load,
    input  logic   [    SLOT_W-1:0] out_slot,
    input  logic   [    PORT_W-1:0] out_port,
    input  logic   [BEAT_IDX_W-1:0] out_beat,
    input  logic   [CNP_ADDR_W-1:0] out_base,
    output count_t                  out_count,
    output beat_t                   out_entries,
    output sym_t                    out_decision
);

  localparam int unsigned IDX_W = $clog2(NM_MAX);
  localparam int unsigned MIDS = PORTS - 2;
  localparam int unsigned STEPS = 3 * MIDS;
  localparam int unsigned RINGS = PORTS + 3 * MIDS;
  localparam int unsigned NONE = RINGS;
  localparam int unsigned READERS = STEPS + PORTS + 1;
  localparam int unsigned OUTPUT = STEPS + PORTS;
  localparam int unsigned U_DEPTH = CNP_ENTRIES;
  localparam int unsigned LONG_DEPTH = 128;
  localparam int unsigned SHORT_DEPTH = 64;

  typedef cnp_base_t base_t;
  typedef cnp_addr_t addr_t;

  // ==========================================================================
  // Ring and step numbering
  // ==========================================================================
  // The functions up to the rings run only at elaboration, so their lines
  // are left out of the coverage count.
  /* verilator coverage_off */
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

  // B_dc = U_dc: for dc = k + 1 the A of b_k and the B of v_k are read
  // from U_{k+1}
  function automatic int unsigned step_alias_a(input int unsigned s);
    return (step_kind(s) == 1 && step_k(s) <= PORTS - 2) ? ring_u(step_k(s) + 1) : NONE;
  endfunction

  function automatic int unsigned step_alias_b(input int unsigned s);
    return (step_kind(s) == 2 && step_k(s) <= PORTS - 2) ? ring_u(step_k(s) + 1) : NONE;
  endfunction

  // V_1 = B_2, V_P = F_{P-1}; for dc < P, f_{dc-1} also writes its output
  // into ring V_dc
  function automatic int unsigned port_v(input int unsigned p);
    if (p == 0) begin
      return ring_b(2);
    end else if (p == PORTS - 1) begin
      return ring_f(PORTS - 1);
    end
    return ring_v(p + 1);
  endfunction

  // Rings whose writer can wait without delaying the exit of a check are
  // short; the others hold their worst measured occupancy
  function automatic int unsigned ring_depth(input int unsigned r);
    if (r < PORTS) begin
      return U_DEPTH;
    end else if (r >= ring_f(4) && r <= ring_f(PORTS - 2)) begin
      return SHORT_DEPTH;
    end else if (r >= ring_b(2) && r <= ring_b(PORTS - 2)) begin
      return SHORT_DEPTH;
    end else if (r == ring_v(2) || r == ring_v(3)) begin
      return SHORT_DEPTH;
    end
    return LONG_DEPTH;
  endfunction

  // Readers, numbered steps first, then decision units, then the output
  function automatic logic [READERS-1:0] ring_readers(input int unsigned r);
    logic [READERS-1:0] mask;
    mask = '0;
    for (int unsigned s = 0; s < STEPS; s++) begin
      if (step_a(s) == r || step_b(s) == r || step_alias_a(s) == r || step_alias_b(s) == r) begin
        mask[s] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (ring_u(p + 1) == r || port_v(p) == r) begin
        mask[STEPS+p] = 1'b1;
      end
      if (port_v(p) == r) begin
        mask[OUTPUT] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic int unsigned reader_count(input logic [READERS-1:0] mask);
    return $countones(mask);
  endfunction

  // Reader number of set bit j of a reader mask
  function automatic int unsigned reader_at(input logic [READERS-1:0] mask, input int unsigned j);
    int unsigned found;
    int unsigned seen;
    found = 0;
    seen  = 0;
    for (int unsigned i = 0; i < READERS; i++) begin
      if (mask[i]) begin
        if (seen == j) begin
          found = i;
        end
        seen++;
      end
    end
    return found;
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Rings
  // ==========================================================================
  ldr_t                   ring_ldr        [  RINGS] [U_DEPTH];
  sym_t                   ring_sym        [  RINGS] [U_DEPTH];
  count_t                 ring_count      [  RINGS] [  SLOTS];
  logic                   ring_done       [  RINGS] [  SLOTS];
  count_t                 ring_count_next [  RINGS] [  SLOTS];
  logic                   ring_done_next  [  RINGS] [  SLOTS];
  base_t                  progress        [READERS];
  logic      [ PORTS-1:0] ring_beat_valid;
  msg_beat_t              ring_beat;
  addr_t                  ring_beat_addr;

  logic                   step_wr_valid   [  STEPS];
  logic      [SLOT_W-1:0] step_wr_slot    [  STEPS];
  logic      [ IDX_W-1:0] step_wr_index   [  STEPS];
  addr_t                  step_wr_addr    [  STEPS];
  entry_t                 step_wr_entry   [  STEPS];
  logic                   step_fin_valid  [  STEPS];
  logic      [SLOT_W-1:0] step_fin_slot   [  STEPS];
  count_t                 step_fin_count  [  STEPS];
  logic                   step_v_wr_valid [  STEPS];
  addr_t                  step_v_wr_addr  [  STEPS];
  logic                   step_v_fin_valid[  STEPS];

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    localparam int unsigned DEPTH = ring_depth(r);

    logic                beat_valid;
    addr_t               beat_addr;
    logic                wr_valid   [2];
    logic   [SLOT_W-1:0] wr_slot    [2];
    addr_t               wr_addr    [2];
    logic   [ IDX_W-1:0] wr_index   [2];
    entry_t              wr_entry   [2];
    logic                fin_valid  [2];
    logic   [SLOT_W-1:0] fin_slot   [2];
    count_t              fin_count  [2];

    // Inputs land in the U rings, the steps write the others
    if (r < PORTS) begin : g_input
      assign beat_valid   = ring_beat_valid[r];
      assign beat_addr    = ring_beat_addr;
      assign wr_valid[0]  = 1'b0;
      assign wr_slot[0]   = '0;
      assign wr_addr[0]   = '0;
      assign wr_index[0]  = '0;
      assign wr_entry[0]  = '0;
      assign fin_valid[0] = 1'b0;
      assign fin_slot[0]  = '0;
      assign fin_count[0] = '0;
    end else begin : g_step_out
      localparam int unsigned OWN = r - PORTS;
      assign beat_valid   = 1'b0;
      assign beat_addr    = '0;
      assign wr_valid[0]  = step_wr_valid[OWN];
      assign wr_slot[0]   = step_wr_slot[OWN];
      assign wr_index[0]  = step_wr_index[OWN];
      assign wr_addr[0]   = step_wr_addr[OWN];
      assign wr_entry[0]  = step_wr_entry[OWN];
      assign fin_valid[0] = step_fin_valid[OWN];
      assign fin_slot[0]  = step_fin_slot[OWN];
      assign fin_count[0] = step_fin_count[OWN];
    end

    // V_K also takes F_{K-1} for the checks with dc = K
    if (r > ring_v(2) && r < ring_v(2) + MIDS) begin : g_forward_writer
      localparam int unsigned K = r - ring_v(2) + 2;
      localparam int unsigned FORWARD = K - 3;
      assign wr_valid[1]  = step_v_wr_valid[FORWARD];
      assign wr_slot[1]   = step_wr_slot[FORWARD];
      assign wr_index[1]  = step_wr_index[FORWARD];
      assign wr_addr[1]   = step_v_wr_addr[FORWARD];
      assign wr_entry[1]  = step_wr_entry[FORWARD];
      assign fin_valid[1] = step_v_fin_valid[FORWARD];
      assign fin_slot[1]  = step_fin_slot[FORWARD];
      assign fin_count[1] = step_fin_count[FORWARD];
    end else begin : g_no_forward_writer
      assign wr_valid[1]  = 1'b0;
      assign wr_slot[1]   = '0;
      assign wr_addr[1]   = '0;
      assign wr_index[1]  = '0;
      assign wr_entry[1]  = '0;
      assign fin_valid[1] = 1'b0;
      assign fin_slot[1]  = '0;
      assign fin_count[1] = '0;
    end

    bxb_cnp_ring #(
        .CFG      (CFG),
        .SLOTS    (SLOTS),
        .DEPTH    (DEPTH),
        .DEPTH_MAX(U_DEPTH),
        .WRITERS  (2)
    ) u_ring (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_valid(arrive_valid),
        .clear_slot (arrive_slot),
        .beat_valid (beat_valid),
        .beat_slot  (in_slot),
        .beat_addr  (beat_addr),
        .beat_index (in_beat),
        .beat       (ring_beat),
        .wr_valid   (wr_valid),
        .wr_slot    (wr_slot),
        .wr_addr    (wr_addr),
        .wr_index   (wr_index),
        .wr_entry   (wr_entry),
        .fin_valid  (fin_valid),
        .fin_slot   (fin_slot),
        .fin_count  (fin_count),
        .ldr        (ring_ldr[r]),
        .sym        (ring_sym[r]),
        .count      (ring_count[r]),
        .done       (ring_done[r]),
        .count_next (ring_count_next[r]),
        .done_next  (ring_done_next[r])
    );
  end

  assign progress[OUTPUT] = out_progress;


  // ==========================================================================
  // Elementary steps
  // ==========================================================================
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    localparam int unsigned K = step_k(s);
    localparam int unsigned A = step_a(s);
    localparam int unsigned B = step_b(s);
    localparam int unsigned ALT = ring_u(K + 1);
    localparam int unsigned OUT = step_out(s);
    localparam int unsigned OUT_V = (step_kind(s) == 0) ? ring_v(K + 1) : NONE;
    localparam logic [READERS-1:0] OUT_READERS = ring_readers(OUT);
    localparam logic [READERS-1:0] V_READERS = (OUT_V != NONE) ? ring_readers(OUT_V) : '0;
    localparam int unsigned OUT_READS = reader_count(OUT_READERS);
    localparam int unsigned V_READS = (OUT_V != NONE) ? reader_count(V_READERS) : 1;
    localparam int unsigned A_DEPTH = ring_depth(A);
    localparam int unsigned B_DEPTH = ring_depth(B);

    logic   [SLOT_W-1:0]          next_slot;
    logic                         next_lap;
    logic                         ahead_valid;
    logic                         ahead_active;
    logic   [  NM_W-1:0]          ahead_nm;
    logic                         ahead_minmax;
    logic                         ahead_room;
    logic   [SLOT_W-1:0]          cur_slot;
    logic                         cur_load;
    logic                         take;
    logic                         busy;
    logic   [       2:0][IDX_W:0] a_rows;
    logic   [       2:0][IDX_W:0] b_cols;
    ldr_t   [       2:0]          a_ldr;
    ldr_t   [       2:0]          b_ldr;
    sym_t                         a_sym;
    sym_t                         b_sym;
    ldr_t   [       1:0]          next_a_ldr;
    ldr_t   [       1:0]          next_b_ldr;
    count_t                       next_a_count;
    logic                         next_a_done;
    count_t                       next_b_count;
    logic                         next_b_done;
    count_t                       a_count;
    logic                         a_done;
    count_t                       b_count;
    logic                         b_done;
    base_t                        reader_progress[OUT_READS];
    base_t                        v_progress     [  V_READS];
    ldr_t                         a_ring_ldr     [  A_DEPTH];
    sym_t                         a_ring_sym     [  A_DEPTH];
    ldr_t                         b_ring_ldr     [  B_DEPTH];
    sym_t                         b_ring_sym     [  B_DEPTH];

    // Progress of the readers of the output rings
    for (genvar i = 0; i < OUT_READS; i++) begin : g_out_reader
      assign reader_progress[i] = progress[reader_at(OUT_READERS, i)];
    end

    if (OUT_V != NONE) begin : g_v
      for (genvar i = 0; i < V_READS; i++) begin : g_reader
        assign v_progress[i] = progress[reader_at(V_READERS, i)];
      end
    end else begin : g_no_v
      assign v_progress[0] = '0;
    end

    // Operand rings, cut to their depth
    for (genvar e = 0; e < A_DEPTH; e++) begin : g_a_entry
      assign a_ring_ldr[e] = ring_ldr[A][e];
      assign a_ring_sym[e] = ring_sym[A][e];
    end

    for (genvar e = 0; e < B_DEPTH; e++) begin : g_b_entry
      assign b_ring_ldr[e] = ring_ldr[B][e];
      assign b_ring_sym[e] = ring_sym[B][e];
    end

    bxb_cnp_front #(
        .CFG      (CFG),
        .SLOTS    (SLOTS),
        .K        (K),
        .A_DEPTH  (A_DEPTH),
        .A_INPUT  (A < PORTS),
        .B_DEPTH  (B_DEPTH),
        .B_INPUT  (B < PORTS),
        .U_DEPTH  (U_DEPTH),
        .ALT_A    (step_alias_a(s) != NONE),
        .ALT_B    (step_alias_b(s) != NONE),
        .OUT_DEPTH(ring_depth(OUT)),
        .OUT_READS(OUT_READS),
        .V_WRITE  (OUT_V != NONE),
        .V_DEPTH  ((OUT_V != NONE) ? ring_depth(OUT_V) : SHORT_DEPTH),
        .V_READS  (V_READS)
    ) u_front (
        .clk              (clk),
        .rst_n            (rst_n),
        .slot_lap         (slot_lap),
        .slot_dc          (slot_dc),
        .slot_mode        (slot_mode),
        .slot_base        (slot_base),
        .slot_ubase       (slot_ubase),
        .out_progress     (reader_progress),
        .v_progress       (v_progress),
        .a_ring_ldr       (a_ring_ldr),
        .a_ring_sym       (a_ring_sym),
        .a_ring_count     (ring_count[A]),
        .a_ring_done      (ring_done[A]),
        .a_ring_count_next(ring_count_next[A]),
        .a_ring_done_next (ring_done_next[A]),
        .b_ring_ldr       (b_ring_ldr),
        .b_ring_sym       (b_ring_sym),
        .b_ring_count     (ring_count[B]),
        .b_ring_done      (ring_done[B]),
        .b_ring_count_next(ring_count_next[B]),
        .b_ring_done_next (ring_done_next[B]),
        .alt_ldr          (ring_ldr[ALT]),
        .alt_sym          (ring_sym[ALT]),
        .alt_count        (ring_count[ALT]),
        .alt_done         (ring_done[ALT]),
        .alt_count_next   (ring_count_next[ALT]),
        .alt_done_next    (ring_done_next[ALT]),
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
        .wr_valid         (step_wr_valid[s]),
        .wr_slot          (step_wr_slot[s]),
        .wr_index         (step_wr_index[s]),
        .fin_valid        (step_fin_valid[s]),
        .fin_slot         (step_fin_slot[s]),
        .wr_addr          (step_wr_addr[s]),
        .v_wr_valid       (step_v_wr_valid[s]),
        .v_wr_addr        (step_v_wr_addr[s]),
        .v_fin_valid      (step_v_fin_valid[s]),
        .progress         (progress[s])
    );

    bxb_ecn #(
        .CFG  (CFG),
        .SLOTS(SLOTS)
    ) u_ecn (
        .clk         (clk),
        .rst_n       (rst_n),
        .next_slot   (next_slot),
        .next_lap    (next_lap),
        .next_arrived(ahead_valid),
        .next_active (ahead_active),
        .next_nm     (ahead_nm),
        .next_minmax (ahead_minmax),
        .next_a_ldr  (next_a_ldr),
        .next_a_count(next_a_count),
        .next_a_done (next_a_done),
        .next_b_ldr  (next_b_ldr),
        .next_b_count(next_b_count),
        .next_b_done (next_b_done),
        .next_room   (ahead_room),
        .take        (take),
        .busy        (busy),
        .cur_slot    (cur_slot),
        .cur_load    (cur_load),
        .a_rows      (a_rows),
        .a_ldr       (a_ldr),
        .a_sym       (a_sym),
        .a_count     (a_count),
        .a_done      (a_done),
        .b_cols      (b_cols),
        .b_ldr       (b_ldr),
        .b_sym       (b_sym),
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
  // Ports
  // ==========================================================================
  count_t port_count  [PORTS];
  beat_t  port_entries[PORTS];
  sym_t   port_sym    [PORTS];
  logic   port_ready  [PORTS] [SLOTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    localparam int unsigned U = ring_u(p + 1);
    localparam int unsigned V = port_v(p);

    bxb_cnp_port #(
        .CFG    (CFG),
        .SLOTS  (SLOTS),
        .PORT   (p),
        .U_DEPTH(U_DEPTH),
        .V_DEPTH(ring_depth(V))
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
        .u_ldr       (ring_ldr[U]),
        .u_sym       (ring_sym[U]),
        .u_count     (ring_count[U]),
        .u_done      (ring_done[U]),
        .v_ldr       (ring_ldr[V]),
        .v_sym       (ring_sym[V]),
        .v_count     (ring_count[V]),
        .v_done      (ring_done[V]),
        .progress    (progress[STEPS+p]),
        .ready       (port_ready[p]),
        .out_slot    (out_slot),
        .out_beat    (out_beat),
        .out_base    (out_base),
        .out_count   (port_count[p]),
        .out_entries (port_entries[p]),
        .out_decision(port_sym[p])
    );

    for (genvar k = 0; k < SLOTS; k++) begin : g_ready
      assign out_ready[k][p] = port_ready[p][k];
    end
  end

  // ==========================================================================
  // Input beat and output register
  // ==========================================================================
  bxb_cnp_beat #(
      .CFG(CFG)
  ) u_beat (
      .clk         (clk),
      .in_load     (in_load),
      .in_msg      (in_msg),
      .in_valid    (in_valid),
      .in_port     (in_port),
      .in_ubase    (in_ubase),
      .in_beat     (in_beat),
      .beat_valid  (ring_beat_valid),
      .beat_addr   (ring_beat_addr),
      .beat        (ring_beat),
      .port_count  (port_count),
      .port_entries(port_entries),
      .port_sym    (port_sym),
      .out_load    (out_load),
      .out_port    (out_port),
      .out_count   (out_count),
      .out_entries (out_entries),
      .out_decision(out_decision)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Distance from first up to last, zero where first is already past it
  function automatic base_t span(input base_t last, input base_t first);
    base_t distance;
    distance = last - first;
    return distance[CNP_BASE_W-1] ? '0 : distance;
  endfunction

  function automatic base_t later(input base_t first, input base_t second);
    return (span(first, second) != '0) ? first : second;
  endfunction

  // Start of each step, with the end and dc of the check it takes
  logic             step_start    [STEPS];
  base_t            step_start_end[STEPS];
  logic  [DC_W-1:0] step_start_dc [STEPS];

  for (genvar s = 0; s < STEPS; s++) begin : g_step_start
    assign step_start[s]     = g_step[s].cur_load;
    assign step_start_end[s] = g_step[s].u_front.ahead_end;
    assign step_start_dc[s]  = slot_dc[g_step[s].next_slot];
  end

  /* verilator lint_off SYNCASYNCNET */
  // No write lands less than a ring depth above a reader that still needs
  // the entry there
  for (genvar r = 0; r < RINGS; r++) begin : g_live_checks
    localparam logic [READERS-1:0] READ_MASK = ring_readers(r);
    localparam int unsigned DEPTH = ring_depth(r);

    base_t write_pos;
    logic  writing;

    if (r < PORTS) begin : g_input
      assign writing = g_ring[r].beat_valid;
      assign write_pos = in_base + base_t'(32'(in_beat) * BEAT_ENTRIES)
          + base_t'((ring_beat.last ? 32'(ring_beat.count) - 32'(in_beat) * BEAT_ENTRIES : BEAT_ENTRIES) - 1);
    end else begin : g_step
      assign writing   = g_ring[r].wr_valid[0];
      assign write_pos = slot_base[g_ring[r].wr_slot[0]] + base_t'(g_ring[r].wr_index[0]);
    end

    base_t forward_pos;
    assign forward_pos = slot_base[g_ring[r].wr_slot[1]] + base_t'(g_ring[r].wr_index[1]);

    // Occupancy from the slowest reader to the end of the newest block that
    // a writer has taken, kept for the figures of the testbench. A skipped
    // block is never written and does not count. Once every reader has
    // passed that end, it follows the slowest reader, so that a ring left
    // unwritten for long does not wrap the 9-bit distance.
    logic  taking;
    base_t taken_end;
    logic  forward_taking;
    base_t forward_taken_end;
    base_t newest_end;
    base_t occupancy;
    base_t slowest;
    base_t newest_next;
    logic  found;

    if (r < PORTS) begin : g_input_taken
      assign taking    = g_ring[r].beat_valid;
      assign taken_end = block_end(in_base, NM_W'(ring_beat.count));
    end else begin : g_step_taken
      assign taking    = step_start[r-PORTS];
      assign taken_end = step_start_end[r-PORTS];
    end

    if (r > ring_v(2) && r < ring_v(2) + MIDS) begin : g_forward_taken
      localparam int unsigned K = r - ring_v(2) + 2;
      assign forward_taking    = step_start[K-3] && (32'(step_start_dc[K-3]) == K);
      assign forward_taken_end = step_start_end[K-3];
    end else begin : g_no_forward_taken
      assign forward_taking    = 1'b0;
      assign forward_taken_end = '0;
    end

    always_comb begin
      occupancy = '0;
      slowest   = newest_end;
      for (int i = 0; i < READERS; i++) begin
        if (READ_MASK[i] && (span(newest_end, progress[i]) > occupancy)) begin
          occupancy = span(newest_end, progress[i]);
        end
      end
      found = 1'b0;
      for (int i = 0; i < READERS; i++) begin
        if (READ_MASK[i] && (!found || (span(slowest, progress[i]) != '0))) begin
          slowest = progress[i];
          found   = 1'b1;
        end
      end
      newest_next = (occupancy == '0) ? later(slowest, newest_end) : newest_end;
      if (taking) begin
        newest_next = later(taken_end, newest_next);
      end
      if (forward_taking) begin
        newest_next = later(forward_taken_end, newest_next);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        newest_end <= '0;
      end else begin
        newest_end <= newest_next;
      end
    end

    a_ring_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= DEPTH)
    else $error("bxb_cnp_lane: ring %0d holds %0d entries, above its depth", r, occupancy);

    for (genvar i = 0; i < READERS; i++) begin : g_reader
      if (READ_MASK[i]) begin : g_check
        a_no_live_overwrite :
        assert property (@(posedge clk) disable iff (!rst_n) writing |-> block_fits(
            write_pos + 1'b1, progress[i], DEPTH
        ))
        else
          $error("bxb_cnp_lane: ring %0d written over an entry that reader %0d still needs", r, i);

        a_no_live_overwrite_forward :
        assert property (@(posedge clk) disable iff (!rst_n) g_ring[r].wr_valid[1] |-> block_fits(
            forward_pos + 1'b1, progress[i], DEPTH
        ))
        else
          $error("bxb_cnp_lane: ring %0d written over an entry that reader %0d still needs", r, i);
      end
    end
  end

  for (genvar r = PORTS; r < RINGS; r++) begin : g_message_checks
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      logic   done;
      logic   done_q;
      count_t count;
      ldr_t   first_ldr;
      assign done      = ring_done[r][k];
      assign count     = ring_count[r][k];
      assign first_ldr = ring_ldr[r][block_addr(1'b0, ring_depth(r), slot_base[k], '0)];

      // The rise is taken from a register, not from $rose: Verilator 5.052
      // keeps one past value for all generate copies of $rose(done), that of
      // ring F_2 slot 0, and so reported stale blocks as new messages
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          done_q <= 1'b0;
        end else begin
          done_q <= done;
        end
      end

      a_message_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          done && !done_q |-> (count >= COUNT_W'(1)) && (first_ldr == '0))
      else $error("bxb_cnp_lane: message without entries or not starting at LDR 0");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
