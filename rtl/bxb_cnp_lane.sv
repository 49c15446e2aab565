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

    input logic                   slot_lap    [SLOTS],
    input logic  [      DC_W-1:0] slot_dc     [SLOTS],
    input mode_t                  slot_mode   [SLOTS],
    input logic  [CNP_BASE_W-1:0] slot_base   [SLOTS],
    input logic  [CNP_ADDR_W-1:0] slot_ubase  [SLOTS],
    input logic  [CNP_BASE_W-1:0] out_progress,

    input logic                       arrive_valid,
    input logic      [    SLOT_W-1:0] arrive_slot,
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

  typedef logic [CNP_BASE_W-1:0] base_t;
  typedef logic [CNP_ADDR_W-1:0] addr_t;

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
  /* verilator coverage_on */

  // Entry 0 of a block: the U rings keep their own base, the others take
  // the low bits of the common one
  function automatic addr_t block_addr(input logic from_input, input int unsigned depth,
                                       input base_t base, input addr_t ubase);
    return from_input ? ubase : addr_t'(base & base_t'(depth - 1));
  endfunction

  function automatic base_t block_end(input base_t base, input logic [NM_W-1:0] nm);
    return base + base_t'(cnp_block(nm));
  endfunction

  // A block fits when it ends at most DEPTH entries above the reader; a
  // reader already past it counts as free
  function automatic logic block_fits(input base_t block_last, input base_t progress,
                                      input int unsigned depth);
    base_t distance;
    distance = block_last - progress;
    return distance[CNP_BASE_W-1] || (32'(distance) <= depth);
  endfunction

  // ==========================================================================
  // Rings
  // ==========================================================================
  ldr_t                ring_ldr       [  RINGS] [U_DEPTH];
  sym_t                ring_sym       [  RINGS] [U_DEPTH];
  count_t              ring_count     [  RINGS] [  SLOTS];
  logic                ring_done      [  RINGS] [  SLOTS];
  count_t              ring_count_next[  RINGS] [  SLOTS];
  logic                ring_done_next [  RINGS] [  SLOTS];
  base_t               progress       [READERS];

  logic                step_wr_valid  [  STEPS];
  logic   [SLOT_W-1:0] step_wr_slot   [  STEPS];
  logic   [ IDX_W-1:0] step_wr_index  [  STEPS];
  entry_t              step_wr_entry  [  STEPS];
  logic                step_fin_valid [  STEPS];
  logic   [SLOT_W-1:0] step_fin_slot  [  STEPS];
  count_t              step_fin_count [  STEPS];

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
      assign beat_valid   = in_valid && (32'(in_port) == r);
      assign beat_addr    = in_ubase | addr_t'(32'(in_beat) * BEAT_ENTRIES);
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
      assign beat_valid = 1'b0;
      assign beat_addr = '0;
      assign wr_valid[0] = step_wr_valid[OWN];
      assign wr_slot[0] = step_wr_slot[OWN];
      assign wr_index[0] = step_wr_index[OWN];
      assign wr_addr[0] = block_addr(1'b0, DEPTH, slot_base[wr_slot[0]], '0) | addr_t'(wr_index[0]);
      assign wr_entry[0] = step_wr_entry[OWN];
      assign fin_valid[0] = step_fin_valid[OWN];
      assign fin_slot[0] = step_fin_slot[OWN];
      assign fin_count[0] = step_fin_count[OWN];
    end

    // V_K also takes F_{K-1} for the checks with dc = K
    if (r > ring_v(2) && r < ring_v(2) + MIDS) begin : g_forward_writer
      localparam int unsigned K = r - ring_v(2) + 2;
      localparam int unsigned FORWARD = K - 3;
      assign wr_valid[1] = step_wr_valid[FORWARD] && (32'(slot_dc[step_wr_slot[FORWARD]]) == K);
      assign wr_slot[1] = step_wr_slot[FORWARD];
      assign wr_index[1] = step_wr_index[FORWARD];
      assign wr_addr[1] = block_addr(1'b0, DEPTH, slot_base[wr_slot[1]], '0) | addr_t'(wr_index[1]);
      assign wr_entry[1] = step_wr_entry[FORWARD];
      assign fin_valid[1] = step_fin_valid[FORWARD] && (32'(slot_dc[step_fin_slot[FORWARD]]) == K);
      assign fin_slot[1] = step_fin_slot[FORWARD];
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
        .beat       (in_msg),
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
    localparam int unsigned A_ALT = (step_alias_a(s) != NONE) ? step_alias_a(s) : A;
    localparam int unsigned B_ALT = (step_alias_b(s) != NONE) ? step_alias_b(s) : B;
    localparam int unsigned OUT = step_out(s);
    localparam int unsigned OUT_V = (step_kind(s) == 0) ? ring_v(K + 1) : NONE;
    localparam logic [READERS-1:0] OUT_READERS = ring_readers(OUT);
    localparam logic [READERS-1:0] V_READERS = (OUT_V != NONE) ? ring_readers(OUT_V) : '0;

    logic   [ SLOT_W-1:0]          next_slot;
    logic                          next_lap;
    logic                          next_alias;
    addr_t                         next_a_base;
    addr_t                         next_b_base;
    logic                          next_room;
    logic                          ahead_valid;
    logic                          ahead_active;
    logic   [   NM_W-1:0]          ahead_nm;
    logic                          ahead_minmax;
    logic                          ahead_alias;
    addr_t                         ahead_a_base;
    addr_t                         ahead_b_base;
    base_t                         ahead_end;
    logic                          ahead_room;
    logic   [ SLOT_W-1:0]          cur_slot;
    logic                          cur_load;
    logic                          cur_alias;
    addr_t                         cur_a_base;
    addr_t                         cur_b_base;
    logic                          take;
    logic                          busy;
    base_t                         done_end;
    logic   [        2:0][IDX_W:0] a_rows;
    logic   [        2:0][IDX_W:0] b_cols;
    ldr_t   [        2:0]          a_ldr;
    ldr_t   [        2:0]          b_ldr;
    sym_t                          a_sym;
    sym_t                          b_sym;
    ldr_t   [        1:0]          next_a_ldr;
    ldr_t   [        1:0]          next_b_ldr;
    count_t                        a_count;
    logic                          a_done;
    count_t                        b_count;
    logic                          b_done;
    logic   [READERS-1:0]          fits;
    logic   [READERS-1:0]          v_fits;

    // Ring choice, block bases and room of the next check
    assign next_alias = (32'(slot_dc[next_slot]) == K + 1);
    assign next_a_base = next_alias ? block_addr(
        A_ALT < PORTS, ring_depth(A_ALT), slot_base[next_slot], slot_ubase[next_slot]
    ) : block_addr(
        A < PORTS, ring_depth(A), slot_base[next_slot], slot_ubase[next_slot]
    );
    assign next_b_base = next_alias ? block_addr(
        B_ALT < PORTS, ring_depth(B_ALT), slot_base[next_slot], slot_ubase[next_slot]
    ) : block_addr(
        B < PORTS, ring_depth(B), slot_base[next_slot], slot_ubase[next_slot]
    );

    // Space in the output ring for the whole block of the next check
    for (genvar i = 0; i < READERS; i++) begin : g_fits
      if (OUT_READERS[i]) begin : g_reader
        assign fits[i] = block_fits(
            block_end(slot_base[next_slot], slot_mode[next_slot].nm), progress[i], ring_depth(OUT)
        );
      end else begin : g_other
        assign fits[i] = 1'b1;
      end
    end
    // A forward step of a check with dc = K + 1 also fills ring V_{K+1}
    for (genvar i = 0; i < READERS; i++) begin : g_v_fits
      if (V_READERS[i]) begin : g_reader
        assign v_fits[i] = (32'(slot_dc[next_slot]) != K + 1) || block_fits(
            block_end(slot_base[next_slot], slot_mode[next_slot].nm), progress[i], ring_depth(OUT_V)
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
        ahead_end    <= block_end(slot_base[next_slot], slot_mode[next_slot].nm);
        ahead_room   <= next_room;
      end
    end

    for (genvar j = 0; j < 2; j++) begin : g_next
      assign next_a_ldr[j] = ahead_alias ? ring_ldr[A_ALT][ahead_a_base|addr_t'(j)]
                                         : ring_ldr[A][ahead_a_base|addr_t'(j)];
      assign next_b_ldr[j] = ahead_alias ? ring_ldr[B_ALT][ahead_b_base|addr_t'(j)]
                                         : ring_ldr[B][ahead_b_base|addr_t'(j)];
    end

    // Operand selection of the current check, registered at its start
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

    assign progress[s] = busy ? slot_base[cur_slot] : done_end;

    for (genvar j = 0; j < 3; j++) begin : g_read
      assign a_ldr[j] = cur_alias ? ring_ldr[A_ALT][cur_a_base|addr_t'(a_rows[j][IDX_W-1:0])]
                                  : ring_ldr[A][cur_a_base|addr_t'(a_rows[j][IDX_W-1:0])];
      assign b_ldr[j] = cur_alias ? ring_ldr[B_ALT][cur_b_base|addr_t'(b_cols[j][IDX_W-1:0])]
                                  : ring_ldr[B][cur_b_base|addr_t'(b_cols[j][IDX_W-1:0])];
    end
    assign a_sym = cur_alias ? ring_sym[A_ALT][cur_a_base|addr_t'(a_rows[0][IDX_W-1:0])]
                             : ring_sym[A][cur_a_base|addr_t'(a_rows[0][IDX_W-1:0])];
    assign b_sym = cur_alias ? ring_sym[B_ALT][cur_b_base|addr_t'(b_cols[0][IDX_W-1:0])]
                             : ring_sym[B][cur_b_base|addr_t'(b_cols[0][IDX_W-1:0])];

    // Fill state of the current check, registered from the next state of
    // the rings, so the wait decision of the step does not pass the slot mux
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        a_count <= '0;
        a_done  <= 1'b0;
        b_count <= '0;
        b_done  <= 1'b0;
      end else if (cur_load ? ahead_alias : cur_alias) begin
        a_count <= ring_count_next[A_ALT][cur_load?next_slot : cur_slot];
        a_done  <= ring_done_next[A_ALT][cur_load?next_slot : cur_slot];
        b_count <= ring_count_next[B_ALT][cur_load?next_slot : cur_slot];
        b_done  <= ring_done_next[B_ALT][cur_load?next_slot : cur_slot];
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
        .next_arrived(ahead_valid),
        .next_active (ahead_active),
        .next_nm     (ahead_nm),
        .next_minmax (ahead_minmax),
        .next_a_ldr  (next_a_ldr),
        .next_a_count(ahead_alias ? ring_count[A_ALT][next_slot] : ring_count[A][next_slot]),
        .next_a_done (ahead_alias ? ring_done[A_ALT][next_slot] : ring_done[A][next_slot]),
        .next_b_ldr  (next_b_ldr),
        .next_b_count(ahead_alias ? ring_count[B_ALT][next_slot] : ring_count[B][next_slot]),
        .next_b_done (ahead_alias ? ring_done[B_ALT][next_slot] : ring_done[B][next_slot]),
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
        .out_count   (port_count[p]),
        .out_entries (port_entries[p]),
        .out_decision(port_sym[p])
    );

    for (genvar k = 0; k < SLOTS; k++) begin : g_ready
      assign out_ready[k][p] = port_ready[p][k];
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  // The beat read of the lane is the output register of the CNP, loaded when
  // the CNP loads its own part of the output beat.
  logic clk_out;

  bxb_clk_gate u_out_gate (
      .clk        (clk),
      .enable     (out_load),
      .test_enable(1'b0),
      .clk_gated  (clk_out)
  );

  always_ff @(posedge clk_out) begin
    out_count    <= port_count[out_port];
    out_entries  <= port_entries[out_port];
    out_decision <= port_sym[out_port];
  end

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
    assign step_start_end[s] = g_step[s].ahead_end;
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
          + base_t'((in_msg.last ? 32'(in_msg.count) - 32'(in_beat) * BEAT_ENTRIES : BEAT_ENTRIES) - 1);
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
      assign taken_end = block_end(in_base, NM_W'(in_msg.count));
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

  for (genvar s = 0; s < STEPS; s++) begin : g_step_checks
    localparam int unsigned A = step_a(s);
    localparam int unsigned B = step_b(s);
    localparam int unsigned A_ALT = (step_alias_a(s) != NONE) ? step_alias_a(s) : A;
    localparam int unsigned B_ALT = (step_alias_b(s) != NONE) ? step_alias_b(s) : B;

    a_fill_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_step[s].cur_alias
        ? ((g_step[s].a_count == ring_count[A_ALT][g_step[s].cur_slot])
        && (g_step[s].a_done == ring_done[A_ALT][g_step[s].cur_slot])
        && (g_step[s].b_count == ring_count[B_ALT][g_step[s].cur_slot])
        && (g_step[s].b_done == ring_done[B_ALT][g_step[s].cur_slot]))
        : ((g_step[s].a_count == ring_count[A][g_step[s].cur_slot])
        && (g_step[s].a_done == ring_done[A][g_step[s].cur_slot])
        && (g_step[s].b_count == ring_count[B][g_step[s].cur_slot])
        && (g_step[s].b_done == ring_done[B][g_step[s].cur_slot])))
    else $error("bxb_cnp_lane: registered fill state disagrees with the rings");

    // The copy of the next check matches a fresh lookup while it holds
    a_ahead_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_step[s].ahead_valid |-> (slot_lap[g_step[s].next_slot] == g_step[s].next_lap)
                                && (g_step[s].ahead_alias == g_step[s].next_alias)
                                && (g_step[s].ahead_a_base == g_step[s].next_a_base)
                                && (g_step[s].ahead_b_base == g_step[s].next_b_base)
                                && (g_step[s].ahead_nm == slot_mode[g_step[s].next_slot].nm)
                                && (g_step[s].ahead_minmax == slot_mode[g_step[s].next_slot].minmax)
                                && (!g_step[s].ahead_room || g_step[s].next_room))
    else $error("bxb_cnp_lane: look-ahead of the next check disagrees with the table");

    a_start_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_step[s].cur_load |-> (slot_lap[g_step[s].next_slot] == g_step[s].next_lap))
    else $error("bxb_cnp_lane: step started a check that has not arrived");

    a_start_room :
    assert property (@(posedge clk) disable iff (!rst_n) g_step[s].cur_load |-> g_step[s].next_room)
    else $error("bxb_cnp_lane: step started without room in its output ring");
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
