// ============================================================================
// bxb_cnp.sv : check-node processors of all lanes, aligned output
// ============================================================================

module bxb_cnp
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_DEFAULT,
    parameter  type         tag_t = logic       [7:0],
    parameter  int unsigned SLOTS = CNP_CHECKS,
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned PORTS = CFG.ports
) (
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input check_ctl_t in_ctl,
    input tag_t       in_tag,
    input msg_beat_t  in_msg  [LANES],

    output logic                   out_valid,
    input  logic                   out_ready,
    output logic      [PORT_W-1:0] out_port,
    output tag_t                   out_tag,
    output cnp_beat_t              out_msg  [LANES],

    output logic credit
);

  localparam int unsigned NM_MAX = CFG.nm_max;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned BEATS = (NM_MAX + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
  localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // ==========================================================================
  // Build limits
  // ==========================================================================
  // The chains need two middle ports, and a block of at most 32 entries
  // fits one decision window
  if (PORTS < 4 || PORTS > 2 ** PORT_W || NM_MAX < 4 || NM_MAX > 32) begin : g_bad_cfg
    $error("bxb_cnp: %0d ports or nm_max %0d outside the CNP limits", PORTS, NM_MAX);
  end

  // ==========================================================================
  // Check table and output order
  // ==========================================================================
  logic                    in_first     [LANES];
  logic                    arrive;
  logic   [    SLOT_W-1:0] in_slot;
  logic                    beat_valid;
  logic   [    SLOT_W-1:0] beat_slot;
  logic   [    PORT_W-1:0] beat_port;
  logic   [CNP_BASE_W-1:0] beat_base;
  logic   [CNP_ADDR_W-1:0] beat_ubase;
  logic   [BEAT_IDX_W-1:0] lane_beat    [LANES];
  logic                    slot_lap     [SLOTS];
  logic   [      DC_W-1:0] slot_dc      [SLOTS];
  mode_t                   slot_mode    [SLOTS];
  logic   [CNP_BASE_W-1:0] slot_base    [SLOTS];
  logic   [CNP_ADDR_W-1:0] slot_ubase   [SLOTS];
  logic   [CNP_BASE_W-1:0] out_progress;
  logic   [     PORTS-1:0] lane_ready   [LANES] [SLOTS];
  logic                    out_load;
  logic   [    SLOT_W-1:0] sel_slot;
  logic   [    PORT_W-1:0] sel_port;
  logic   [BEAT_IDX_W-1:0] sel_beat;
  logic   [CNP_ADDR_W-1:0] sel_base;
  logic                    out_first;
  logic                    out_last;
  count_t                  lane_count   [LANES];
  beat_t                   lane_entries [LANES];
  sym_t                    lane_sym     [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_in_first
    assign in_first[l] = in_msg[l].first;
  end

  bxb_cnp_ctl #(
      .CFG  (CFG),
      .tag_t(tag_t),
      .SLOTS(SLOTS)
  ) u_ctl (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ctl      (in_ctl),
      .in_tag      (in_tag),
      .in_first    (in_first),
      .in_last     (in_msg[0].last),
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

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    bxb_cnp_lane #(
        .CFG  (CFG),
        .SLOTS(SLOTS)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot_lap    (slot_lap),
        .slot_dc     (slot_dc),
        .slot_mode   (slot_mode),
        .slot_base   (slot_base),
        .slot_ubase  (slot_ubase),
        .out_progress(out_progress),
        .arrive_valid(arrive),
        .arrive_slot (in_slot),
        .in_load     (in_valid),
        .in_valid    (beat_valid),
        .in_slot     (beat_slot),
        .in_base     (beat_base),
        .in_ubase    (beat_ubase),
        .in_port     (beat_port),
        .in_beat     (lane_beat[l]),
        .in_msg      (in_msg[l]),
        .out_ready   (lane_ready[l]),
        .out_load    (out_load),
        .out_slot    (sel_slot),
        .out_port    (sel_port),
        .out_beat    (sel_beat),
        .out_base    (sel_base),
        .out_count   (lane_count[l]),
        .out_entries (lane_entries[l]),
        .out_decision(lane_sym[l])
    );
  end

  // ==========================================================================
  // Output beats
  // ==========================================================================
  for (genvar l = 0; l < LANES; l++) begin : g_out_msg
    assign out_msg[l] = '{
            first: out_first,
            last: out_last,
            count: lane_count[l],
            entries: lane_entries[l],
            decision: lane_sym[l]
        };
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("bxb_cnp: unknown valid or ready");

  cnp_beat_t [LANES-1:0] out_packed;
  for (genvar l = 0; l < LANES; l++) begin : g_out_packed
    assign out_packed[l] = out_msg[l];
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_port
  ) && $stable(
      out_packed
  ) && $stable(
      out_tag
  ))
  else $error("bxb_cnp: output changed while stalled");

  // Every lane holds the decision of the port it is told to load
  logic [LANES-1:0] load_ready;
  for (genvar l = 0; l < LANES; l++) begin : g_load_ready
    assign load_ready[l] = lane_ready[l][sel_slot][sel_port];
  end

  a_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_load |-> &load_ready)
  else $error("bxb_cnp: port loaded before its decision in every lane");

  a_credit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) credit |=> !credit)
  else $error("bxb_cnp: credit held high");

  // --------------------------------------------------------------------------
  // Input protocol
  // --------------------------------------------------------------------------
  // The expected port and beat are counted from dc and nm, not taken from
  // the input flags, so a message of the wrong length is caught rather than
  // followed. The tag is not held, because the decoder carries the port and
  // the coefficient in it.
  logic                   in_busy;
  logic  [    PORT_W-1:0] in_port_expected;
  logic  [BEAT_IDX_W-1:0] in_beat_expected;
  logic  [      DC_W-1:0] in_dc_held;
  mode_t                  in_mode_held;
  logic  [      DC_W-1:0] in_check_dc;
  logic  [      NM_W-1:0] in_check_nm;
  logic                   in_beat_last;
  logic                   in_port_last;

  assign in_check_dc  = in_busy ? in_dc_held : in_ctl.dc;
  assign in_check_nm  = in_busy ? in_mode_held.nm : in_ctl.mode.nm;
  assign in_beat_last = (32'(in_beat_expected) + 1) * BEAT_ENTRIES >= 32'(in_check_nm);
  assign in_port_last = 32'(in_port_expected) + 1 >= 32'(in_check_dc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy          <= 1'b0;
      in_port_expected <= '0;
      in_beat_expected <= '0;
      in_dc_held       <= '0;
      in_mode_held     <= '0;
    end else if (in_valid) begin
      if (!in_busy) begin
        in_dc_held   <= in_ctl.dc;
        in_mode_held <= in_ctl.mode;
      end
      if (!in_beat_last) begin
        in_busy          <= 1'b1;
        in_beat_expected <= in_beat_expected + 1'b1;
      end else if (!in_port_last) begin
        in_busy          <= 1'b1;
        in_beat_expected <= '0;
        in_port_expected <= in_port_expected + 1'b1;
      end else begin
        in_busy          <= 1'b0;
        in_beat_expected <= '0;
        in_port_expected <= '0;
      end
    end
  end

  a_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_busy |-> in_valid)
  else $error("bxb_cnp: input idle inside a check, its beats must arrive in consecutive cycles");

  a_in_port_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_ctl.port == in_port_expected))
  else $error("bxb_cnp: input port out of order, ports 0 to dc-1 must follow each other");

  a_in_beat_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_msg[0].first == (in_beat_expected == '0))
                && (in_msg[0].last == in_beat_last))
  else $error("bxb_cnp: input first or last flag misplaced, a message must have ceil(nm/16) beats");

  a_in_last_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (u_ctl.in_last_port == (32'(in_ctl.port) + 1 == 32'(in_check_dc))))
  else $error("bxb_cnp: last port of the check control disagrees with port and dc");

  a_in_ctl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_busy |-> (in_ctl.dc == in_dc_held) && (in_ctl.mode == in_mode_held))
  else $error("bxb_cnp: input dc, field, nm or offset changed inside a check");

  a_in_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_busy |-> !$isunknown(in_tag))
  else $error("bxb_cnp: input tag unknown on the first beat of a check");

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_in_known :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
        {in_ctl, in_msg[l].first, in_msg[l].last, in_msg[l].count}
    ))
    else $error("bxb_cnp: lane %0d input control, flags or count unknown while valid", l);

    a_in_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid && in_msg[l].last |-> (32'(in_msg[l].count) == 32'(in_check_nm)))
    else $error("bxb_cnp: lane %0d input message count differs from nm on its last beat", l);

    if (l > 0) begin : g_agree
      a_in_lanes_agree :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid |-> (in_msg[l].first == in_msg[0].first) && (in_msg[l].last == in_msg[0].last))
      else $error("bxb_cnp: lane %0d input first or last flag differs from lane 0", l);
    end

    a_out_message :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> (out_msg[l].count >= COUNT_W'(1))
                   && (32'(out_msg[l].count) <= NM_MAX)
                   && (!out_msg[l].first || (out_msg[l].entries[0].ldr == '0)))
    else $error("bxb_cnp: lane %0d output count out of range or first LDR not 0", l);

    a_out_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> sorted_distinct(out_msg[l]))
    else $error("bxb_cnp: lane %0d output beat not sorted or symbols repeat", l);
  end
  /* verilator lint_on SYNCASYNCNET */

  // Only the first flag, count and entries matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic sorted_distinct(input cnp_beat_t beat);
    int unsigned base;
    int unsigned valid;
    base  = beat.first ? 0 : BEAT_ENTRIES;
    valid = (32'(beat.count) > base) ? 32'(beat.count) - base : 0;
    if (valid > BEAT_ENTRIES) begin
      valid = BEAT_ENTRIES;
    end
    for (int e = 1; e < BEAT_ENTRIES; e++) begin
      if (e < valid && beat.entries[e].ldr < beat.entries[e-1].ldr) begin
        return 1'b0;
      end
      for (int f = 0; f < e; f++) begin
        if (e < valid && beat.entries[e].sym == beat.entries[f].sym) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
