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
    input  logic                        in_first [LANES],
    input  logic                        in_last,
    output logic                        arrive,
    output logic       [    SLOT_W-1:0] in_slot,
    output logic       [CNP_BASE_W-1:0] in_base,
    output logic       [CNP_ADDR_W-1:0] in_ubase,
    output logic       [BEAT_IDX_W-1:0] lane_beat[LANES],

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
  // Check table
  // ==========================================================================
  tag_t                  slot_tag[SLOTS];
  logic                  in_lap;
  logic [BEAT_IDX_W-1:0] in_beat;

  assign arrive = in_valid && (in_ctl.port == '0) && in_first[0];

  // ==========================================================================
  // Block allocation
  // ==========================================================================
  // Every check takes a block of cnp_block(nm) entries in every ring, aligned
  // to its size. The common base counts modulo 2^CNP_BASE_W and the input
  // rings keep their own base modulo CNP_ENTRIES; both advance alike, so
  // they agree modulo 32 and round up by the same padding.
  base_t  next_base;
  addr_t  next_ubase;
  count_t block;
  base_t  new_base;
  addr_t  new_ubase;

  assign block = cnp_block(in_ctl.mode.nm);
  assign new_base = (next_base + (base_t'(block) - 1'b1)) & ~(base_t'(block) - 1'b1);
  assign new_ubase = (((next_ubase + (addr_t'(block) - 1'b1)) & ~(addr_t'(block) - 1'b1))
                      == addr_t'(CNP_ENTRIES)) ? '0
                   : ((next_ubase + (addr_t'(block) - 1'b1)) & ~(addr_t'(block) - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_base  <= '0;
      next_ubase <= '0;
    end else if (arrive) begin
      next_base  <= new_base + base_t'(block);
      next_ubase <= new_ubase + addr_t'(block);
    end
  end

  // The table entry is written on arrival, so the first beat takes the new
  // bases directly
  assign in_base  = arrive ? new_base : slot_base[in_slot];
  assign in_ubase = arrive ? new_ubase : slot_ubase[in_slot];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_beat
    assign lane_beat[l] = in_first[l] ? '0 : in_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot <= '0;
      in_lap  <= 1'b0;
      in_beat <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_lap[s] <= 1'b1;
      end
    end else begin
      if (arrive) begin
        slot_lap[in_slot] <= in_lap;
      end
      if (in_valid) begin
        in_beat <= in_last ? '0 : in_beat + 1'b1;
        if (in_last && in_ctl.last_port) begin
          in_slot <= slot_after(in_slot);
          if (in_slot == SLOT_W'(SLOTS - 1)) begin
            in_lap <= !in_lap;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      slot_dc[in_slot]    <= in_ctl.dc;
      slot_mode[in_slot]  <= in_ctl.mode;
      slot_tag[in_slot]   <= in_tag;
      slot_base[in_slot]  <= new_base;
      slot_ubase[in_slot] <= new_ubase;
    end
  end

  // ==========================================================================
  // Output order
  // ==========================================================================
  // Checks leave in arrival order. Inside a check the lowest port that is
  // complete in every lane goes next, so late ports do not hold early ones.
  logic              out_lap;
  logic [ PORTS-1:0] pending;
  logic              pending_loaded;
  logic              in_port_busy;
  logic [ PORTS-1:0] ready_all;
  logic [ PORTS-1:0] eligible;
  logic              present;
  logic              load;
  logic              pick_valid;
  logic [PORT_W-1:0] pick_port;
  logic              sel_valid;
  logic              sel_port_last;
  logic              sel_check_last;
  logic [ PORTS-1:0] pending_now;
  logic              out_check_last;

  // Every lane reports the decisions of every slot, so the slot choice of
  // the output order stays outside the lanes
  always_comb begin
    ready_all = '1;
    for (int l = 0; l < LANES; l++) begin
      ready_all &= lane_ready[l][sel_slot];
    end
  end

  always_comb begin
    pending_now = pending;
    if (!pending_loaded) begin
      for (int p = 0; p < PORTS; p++) begin
        pending_now[p] = (32'(p) < 32'(slot_dc[sel_slot]));
      end
    end
  end

  assign present      = (slot_lap[sel_slot] == out_lap);

  // Readers all pass a check before it leaves, so the oldest check in the
  // table is at or below every progress pointer
  assign out_progress = present ? slot_base[sel_slot] : next_base;
  assign eligible     = pending_now & ready_all;
  assign load         = !out_valid || out_ready;
  assign out_load     = load && sel_valid;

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

  logic [PORT_W-1:0] cur_port;
  logic [BEAT_IDX_W-1:0] cur_beat;

  assign sel_valid      = present && (in_port_busy || pick_valid);
  assign sel_port       = in_port_busy ? cur_port : pick_port;
  assign sel_beat       = in_port_busy ? cur_beat : '0;
  assign sel_port_last  = (sel_beat == last_beat(slot_mode[sel_slot].nm));
  assign sel_check_last = sel_port_last && ((pending_now & ~(PORTS'(1) << sel_port)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_slot       <= '0;
      out_lap        <= 1'b0;
      pending        <= '0;
      pending_loaded <= 1'b0;
      in_port_busy   <= 1'b0;
      cur_port       <= '0;
      cur_beat       <= '0;
    end else if (load && sel_valid) begin
      if (sel_check_last) begin
        sel_slot       <= slot_after(sel_slot);
        pending_loaded <= 1'b0;
        in_port_busy   <= 1'b0;
        if (sel_slot == SLOT_W'(SLOTS - 1)) begin
          out_lap <= !out_lap;
        end
      end else begin
        pending_loaded <= 1'b1;
        pending        <= sel_port_last ? (pending_now & ~(PORTS'(1) << sel_port)) : pending_now;
        in_port_busy   <= !sel_port_last;
        cur_port       <= sel_port;
        cur_beat       <= sel_beat + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  // Count, entries and decision are registered in the lanes, on the same
  // load as the fields below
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
    if (load && sel_valid) begin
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
      if (load && sel_valid && sel_check_last) begin
        occupied[sel_slot] <= 1'b0;
      end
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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
