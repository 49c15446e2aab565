// ============================================================================
// bxb_cnp_ctl.sv : CNP check table, block allocation and output order
// ============================================================================

module bxb_cnp_ctl
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    parameter  type         tag_t      = logic                                      [7:0],
    parameter  int unsigned SLOTS      = CNP_CHECKS,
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
    input  tag_t                        in_tag,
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
    output logic              out_valid,
    input  logic              out_ready,
    output logic [PORT_W-1:0] out_port,
    output tag_t              out_tag,
    output logic              out_first,
    output logic              out_last,
    output logic              credit
);

  typedef logic [CNP_BASE_W-1:0] base_t;
  typedef logic [CNP_ADDR_W-1:0] addr_t;

  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [BEAT_IDX_W-1:0] last_beat(input logic [NM_W-1:0] nm);
    return BEAT_IDX_W'((32'(nm) + BEAT_ENTRIES - 1) / BEAT_ENTRIES - 1);
  endfunction

  // ==========================================================================
  // Build limits
  // ==========================================================================
  // The input rings hold whole 32-entry windows, the rounded U base must
  // fit the ring address, and the input window must stay below the sign bit
  // of the base distance
  if (CNP_ENTRIES % 32 != 0 || CNP_ENTRIES + 31 >= 2 ** CNP_ADDR_W
      || CNP_ENTRIES >= 2 ** (CNP_BASE_W - 1)) begin : g_bad_entries
    $error(
        "bxb_cnp_ctl: CNP_ENTRIES %0d not a multiple of 32 below %0d",
        CNP_ENTRIES,
        2 ** (CNP_BASE_W - 1)
    );
  end

  // ==========================================================================
  // Block allocation
  // ==========================================================================
  // Every check takes a block of cnp_block(nm) entries in every ring, aligned
  // to its size. The common base counts modulo 2^CNP_BASE_W and the input
  // rings keep their own base modulo CNP_ENTRIES. Both advance alike, so
  // they agree modulo 32 and round up by the same padding.
  base_t  next_base;
  addr_t  next_ubase;
  count_t block;
  base_t  new_base;
  addr_t  new_ubase;
  addr_t  ubase_rounded;

  assign arrive        = in_valid && (in_ctl.port == '0) && in_first[0];
  assign block         = cnp_block(in_ctl.mode.nm);
  assign new_base      = (next_base + (base_t'(block) - 1'b1)) & ~(base_t'(block) - 1'b1);
  assign ubase_rounded = (next_ubase + (addr_t'(block) - 1'b1)) & ~(addr_t'(block) - 1'b1);
  assign new_ubase     = (ubase_rounded == addr_t'(CNP_ENTRIES)) ? '0 : ubase_rounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_base  <= '0;
      next_ubase <= '0;
    end else if (arrive) begin
      next_base  <= new_base + base_t'(block);
      next_ubase <= new_ubase + addr_t'(block);
    end
  end

  // ==========================================================================
  // Check table
  // ==========================================================================
  // The table is written in the cycle of arrival, so the rings clear the
  // slot and the steps see it before the first beat lands
  tag_t                  slot_tag     [SLOTS];
  logic                  in_lap;
  logic [BEAT_IDX_W-1:0] in_beat;
  logic                  in_last_port;

  assign in_last_port = ({1'b0, in_ctl.port} == in_ctl.dc - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot <= '0;
      in_lap  <= 1'b0;
      in_beat <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_lap[s]   <= 1'b1;
        slot_dc[s]    <= '0;
        slot_mode[s]  <= '0;
        slot_tag[s]   <= '0;
        slot_base[s]  <= '0;
        slot_ubase[s] <= '0;
      end
    end else begin
      if (arrive) begin
        slot_lap[in_slot]   <= in_lap;
        slot_dc[in_slot]    <= in_ctl.dc;
        slot_mode[in_slot]  <= in_ctl.mode;
        slot_tag[in_slot]   <= in_tag;
        slot_base[in_slot]  <= new_base;
        slot_ubase[in_slot] <= new_ubase;
      end
      if (in_valid) begin
        in_beat <= in_last ? '0 : in_beat + 1'b1;
        if (in_last && in_last_port) begin
          in_slot <= slot_after(in_slot);
          if (in_slot == SLOT_W'(SLOTS - 1)) begin
            in_lap <= !in_lap;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Beat record
  // ==========================================================================
  // The lanes write each beat one cycle after it arrives, so the U row
  // enables come from registers here and not through the base adder. The
  // bases hold from one arrival to the next, which covers every beat of a
  // check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_slot  <= '0;
      beat_port  <= '0;
      beat_base  <= '0;
      beat_ubase <= '0;
      for (int l = 0; l < LANES; l++) begin
        lane_beat[l] <= '0;
      end
    end else begin
      beat_valid <= in_valid;
      if (in_valid) begin
        beat_slot <= in_slot;
        beat_port <= in_ctl.port;
        for (int l = 0; l < LANES; l++) begin
          lane_beat[l] <= in_first[l] ? '0 : in_beat;
        end
      end
      if (arrive) begin
        beat_base  <= new_base;
        beat_ubase <= new_ubase;
      end
    end
  end

  // ==========================================================================
  // Readiness
  // ==========================================================================
  // The AND over the lanes is registered for every slot, so no path runs
  // from one lane to another through the port choice. A lane clears the
  // word of a slot one cycle after its arrival, and the registered word is
  // cleared in the arrival cycle itself to hide the old check's ports.
  logic [PORTS-1:0] ready_now[SLOTS];
  logic [PORTS-1:0] ready_all[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ready_now[s] = '1;
      for (int l = 0; l < LANES; l++) begin
        ready_now[s] &= lane_ready[l][s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        ready_all[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        ready_all[s] <= (arrive && (in_slot == SLOT_W'(s))) ? '0 : ready_now[s];
      end
    end
  end

  // ==========================================================================
  // Output order
  // ==========================================================================
  // Checks leave in arrival order. Inside a check the lowest port that is
  // complete in every lane goes next, so late ports do not hold early ones.
  // The choice is made one cycle ahead into the select registers, which
  // drive the beat read of the lanes.
  logic [    SLOT_W-1:0] order_slot;
  logic                  order_lap;
  logic [     PORTS-1:0] pending;
  logic                  pending_loaded;
  logic                  port_busy;
  logic [    PORT_W-1:0] cur_port;
  logic [BEAT_IDX_W-1:0] cur_beat;
  logic                  present;
  logic [     PORTS-1:0] pending_now;
  logic [     PORTS-1:0] eligible;
  logic                  pick_valid;
  logic [    PORT_W-1:0] pick_port;
  logic                  next_valid;
  logic [    PORT_W-1:0] next_port;
  logic [BEAT_IDX_W-1:0] next_beat;
  logic                  next_port_last;
  logic                  next_check_last;
  logic                  sel_valid;
  logic                  sel_port_last;
  logic                  sel_check_last;
  logic                  load;
  logic                  advance;

  assign present = (slot_lap[order_slot] == order_lap);

  always_comb begin
    pending_now = pending;
    if (!pending_loaded) begin
      for (int p = 0; p < PORTS; p++) begin
        pending_now[p] = (32'(p) < 32'(slot_dc[order_slot]));
      end
    end
  end

  assign eligible = pending_now & ready_all[order_slot];

  always_comb begin
    pick_valid = 1'b0;
    pick_port  = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        pick_valid = 1'b1;
        pick_port  = PORT_W'(p);
      end
    end
  end

  assign next_valid      = present && (port_busy || pick_valid);
  assign next_port       = port_busy ? cur_port : pick_port;
  assign next_beat       = port_busy ? cur_beat : '0;
  assign next_port_last  = (next_beat == last_beat(slot_mode[order_slot].nm));
  assign next_check_last = next_port_last && ((pending_now & ~(PORTS'(1) << next_port)) == '0);

  // The select registers take a new beat when theirs leaves for the output
  // register or they hold none
  assign load            = !out_valid || out_ready;
  assign out_load        = sel_valid && load;
  assign advance         = !sel_valid || load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_slot     <= '0;
      order_lap      <= 1'b0;
      pending        <= '0;
      pending_loaded <= 1'b0;
      port_busy      <= 1'b0;
      cur_port       <= '0;
      cur_beat       <= '0;
    end else if (advance && next_valid) begin
      if (next_check_last) begin
        order_slot     <= slot_after(order_slot);
        pending_loaded <= 1'b0;
        port_busy      <= 1'b0;
        if (order_slot == SLOT_W'(SLOTS - 1)) begin
          order_lap <= !order_lap;
        end
      end else begin
        pending_loaded <= 1'b1;
        pending        <= next_port_last ? (pending_now & ~(PORTS'(1) << next_port)) : pending_now;
        port_busy      <= !next_port_last;
        cur_port       <= next_port;
        cur_beat       <= next_beat + 1'b1;
      end
    end
  end

  // The base of the chosen check is registered beside its slot, so the beat
  // read of the ports starts at a flop and not behind the slot multiplexer.
  // No check arrives into an occupied slot, so the copy cannot go stale.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid      <= 1'b0;
      sel_slot       <= '0;
      sel_port       <= '0;
      sel_beat       <= '0;
      sel_base       <= '0;
      sel_port_last  <= 1'b0;
      sel_check_last <= 1'b0;
    end else if (advance) begin
      sel_valid <= next_valid;
      if (next_valid) begin
        sel_slot       <= order_slot;
        sel_port       <= next_port;
        sel_beat       <= next_beat;
        sel_base       <= addr_t'(slot_base[order_slot]);
        sel_port_last  <= next_port_last;
        sel_check_last <= next_check_last;
      end
    end
  end

  // A V block is free only once its last beat has been read, so the output
  // pointer follows the beat in the select registers before the order slot
  assign out_progress = sel_valid ? slot_base[sel_slot] : (present ? slot_base[order_slot] : next_base);

  // ==========================================================================
  // Output register
  // ==========================================================================
  // Count, entries and decision are registered in the lanes, on the same
  // load as the fields below
  logic out_check_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      out_check_last <= 1'b0;
      credit         <= 1'b0;
    end else begin
      if (load) begin
        out_valid      <= sel_valid;
        out_check_last <= sel_valid && sel_check_last;
      end
      credit <= out_valid && out_ready && out_check_last;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_port  <= sel_port;
      out_tag   <= slot_tag[sel_slot];
      out_first <= (sel_beat == '0);
      out_last  <= sel_port_last;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [SLOTS-1:0] occupied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      if (arrive) begin
        occupied[in_slot] <= 1'b1;
      end
      if (out_load && sel_check_last) begin
        occupied[sel_slot] <= 1'b0;
      end
    end
  end

  // Ports of the check now leaving, and the port whose beats are under way
  logic [ PORTS-1:0] sent_ports;
  logic              port_open;
  logic [PORT_W-1:0] open_port;
  logic [SLOT_W-1:0] out_slot;
  logic              handshake;
  logic [ PORTS-1:0] out_dc_mask;

  assign handshake = out_valid && out_ready;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      out_dc_mask[p] = (32'(p) < 32'(slot_dc[out_slot]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_ports <= '0;
      port_open  <= 1'b0;
      open_port  <= '0;
      out_slot   <= '0;
    end else if (handshake) begin
      if (out_check_last) begin
        sent_ports <= '0;
        out_slot   <= slot_after(out_slot);
      end else if (out_first) begin
        sent_ports <= sent_ports | (PORTS'(1) << out_port);
      end
      port_open <= !out_last;
      open_port <= out_port;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_no_live_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> !occupied[in_slot])
  else $error("bxb_cnp: check arrived without a credit, slot still live");

  a_input_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive |-> 32'(base_t'(new_base + base_t'(block) - out_progress)) <= CNP_ENTRIES)
  else $error("bxb_cnp: check arrived without input ring space, credit rule broken");

  a_ctl_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive |-> (in_ctl.dc >= DC_W'(4)) && (32'(in_ctl.dc) <= PORTS)
              && (in_ctl.mode.nm >= NM_W'(4)) && (32'(in_ctl.mode.nm) <= NM_MAX))
  else $error("bxb_cnp: dc or nm out of range");

  a_select_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid && !out_load |=> sel_valid && $stable(
      {sel_slot, sel_port, sel_beat, sel_port_last, sel_check_last}
  ))
  else $error("bxb_cnp: select registers changed before their beat was loaded");

  a_select_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid |-> sel_base == addr_t'(slot_base[sel_slot]))
  else $error("bxb_cnp: select base differs from the base of its slot");

  a_select_live :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> occupied[sel_slot])
  else $error("bxb_cnp: beat selected from a slot that holds no check");

  a_port_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && out_first |-> !sent_ports[out_port] && out_dc_mask[out_port])
  else $error("bxb_cnp: port %0d sent twice or beyond dc", out_port);

  a_port_beats_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake |-> (port_open ? (!out_first && (out_port == open_port)) : out_first))
  else $error("bxb_cnp: beats of one port not consecutive");

  a_check_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake && out_check_last |-> out_last
                 && ((sent_ports | (out_first ? (PORTS'(1) << out_port) : '0)) == out_dc_mask))
  else $error("bxb_cnp: check ended with a port not sent");

  a_credit_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) credit |-> $past(
      handshake && out_check_last
  ))
  else $error("bxb_cnp: credit without the last beat of a check");

  a_last_gives_credit :
  assert property (@(posedge clk) disable iff (!rst_n) handshake && out_check_last |=> credit)
  else $error("bxb_cnp: last beat of a check without its credit");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
