// ============================================================================
// bxb_perm_shift.sv : cyclic lane shifter, logarithmic stages
// ============================================================================

module bxb_perm_shift #(
    parameter  int unsigned LANES    = 16,
    parameter  type         elem_t   = logic                           [7:0],
    parameter  bit          TO_BANKS = 1'b0,
    localparam int unsigned LANE_W   = (LANES > 1) ? $clog2(LANES) : 1
) (
    // Clock and reset of the assertions only
    input  logic               clk,
    input  logic               rst_n,
    input  logic  [LANE_W-1:0] rot,
    input  elem_t              in_data [LANES],
    output elem_t              out_data[LANES]
);

  // Toward lanes, lane k takes bank (k + rot) mod LANES. Toward banks, bank b
  // takes lane (b - rot) mod LANES.
  always_comb begin
    elem_t level_data[LANES];
    elem_t next_data [LANES];
    level_data = in_data;
    for (int unsigned level = 0; level < LANE_W; level++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        if (TO_BANKS) begin
          next_data[k] = rot[level] ? level_data[(k+LANES-(1<<level))&(LANES-1)] : level_data[k];
        end else begin
          next_data[k] = rot[level] ? level_data[(k+(1<<level))&(LANES-1)] : level_data[k];
        end
      end
      level_data = next_data;
    end
    out_data = level_data;
  end

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if ((LANES & (LANES - 1)) != 0) begin : g_bad_lanes
    $error("bxb_perm_shift: lane count must be a power of two");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  function automatic int unsigned source_lane(input int unsigned lane,
                                              input logic [LANE_W-1:0] rotation);
    if (TO_BANKS) begin
      return (lane + LANES - int'(rotation)) % LANES;
    end
    return (lane + int'(rotation)) % LANES;
  endfunction

  // Every output lane carries exactly the input lane that the rotation names,
  // so the shifter is a permutation of its inputs
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_lane_source :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        rot
    ) |-> (out_data[lane] === in_data[source_lane(
        lane, rot
    )]))
    else
      $error(
          "bxb_perm_shift: lane %0d does not carry input lane %0d", lane, source_lane(lane, rot)
      );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
