// ============================================================================
// bxb_intrinsic.sv : intrinsic list search, all lanes
// ============================================================================

module bxb_intrinsic
  import bxb_pkg::*;
#(
    parameter cfg_t        CFG         = CFG_DEFAULT,
    parameter type         chan_t      = bxb_pkg::chan_t,
    parameter type         load_beat_t = bxb_pkg::load_beat_t,
    parameter int unsigned FIFO_DEPTH  = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Only field and nm are used. The intrinsic list does not depend on the
    // offset or on the check-node mode.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_t                     mode,
    /* verilator lint_on UNUSEDSIGNAL */
    // Symbols from the rate matcher, in any order, withdrawn on an abort
    input  logic                      sym_valid,
    output logic                      sym_ready,
    input  logic       [SYMIDX_W-1:0] sym_index,
    input  chan_t                     sym_chan,
    // Symbol gate of the load stage
    input  logic                      sym_open,
    output logic                      gate_valid,
    output logic                      gate_ready,
    output logic       [SYMIDX_W-1:0] gate_index,
    // Lists into the load half
    output logic                      load_valid[CFG.lanes],
    output load_beat_t                load_beat [CFG.lanes],
    output logic                      idle
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  typedef struct packed {
    logic [SYMIDX_W-1:0] index;
    chan_t               chan;
  } symbol_t;

  // ==========================================================================
  // Mode and input register
  // ==========================================================================
  // The lanes see a registered copy of the mode. A symbol spends at least
  // two cycles in the skid buffer and a FIFO, so the copy is settled first.
  field_e            field;
  logic   [NM_W-1:0] nm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field <= GF16;
      nm    <= NM_W'(BEAT_ENTRIES);
    end else begin
      field <= mode.field;
      nm    <= mode.nm;
    end
  end

  // ==========================================================================
  // Symbol gate
  // ==========================================================================
  // The rate matcher withdraws a symbol when its job is aborted, which the
  // skid buffer of the lanes does not allow, so an outer skid register holds
  // each offer until the load stage opens the gate.
  symbol_t in_symbol;
  symbol_t hold;
  logic    hold_valid;
  logic    hold_ready;
  logic    offer;
  logic    offer_ready;

  assign in_symbol.index = sym_index;
  assign in_symbol.chan  = sym_chan;

  bxb_skid #(
      .T(symbol_t)
  ) u_sym_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sym_valid),
      .in_ready (sym_ready),
      .in_data  (in_symbol),
      .out_valid(hold_valid),
      .out_ready(hold_ready),
      .out_data (hold)
  );

  // Load trails the readout of the same half
  assign offer      = hold_valid && sym_open;
  assign hold_ready = offer_ready && sym_open;

  assign gate_valid = hold_valid;
  assign gate_ready = offer_ready;
  assign gate_index = hold.index;

  // ==========================================================================
  // Lane skid buffer
  // ==========================================================================
  symbol_t symbol;
  logic    symbol_valid;
  logic    symbol_ready;

  bxb_skid #(
      .T(symbol_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offer),
      .in_ready (offer_ready),
      .in_data  (hold),
      .out_valid(symbol_valid),
      .out_ready(symbol_ready),
      .out_data (symbol)
  );

  // ==========================================================================
  // Bit order by (magnitude, index)
  // ==========================================================================
  // One sort serves every lane, so the lane FIFOs carry the order and the
  // lanes only look the magnitudes up. The keys are distinct, so the rank of
  // a bit is the count of smaller keys, which takes one comparator level
  // where a sorting network took eight.
  localparam int unsigned POS_W = $clog2(BITS_MAX);
  localparam int unsigned BIT_KEY_W = 1 + LDR_W + POS_W;
  localparam int unsigned RANK_W = $clog2(BITS_MAX);

  logic [BIT_KEY_W-1:0]            bit_keys[BITS_MAX];
  logic [   RANK_W-1:0]            rank    [BITS_MAX];
  logic [ BITS_MAX-1:0][POS_W-1:0] bits;

  for (genvar b = 0; b < BITS_MAX; b++) begin : g_bit_key
    assign bit_keys[b] = {b >= field_bits(field), symbol.chan.mag[b], POS_W'(b)};
  end

  logic [BITS_MAX-1:0] smaller[BITS_MAX];

  always_comb begin
    for (int unsigned b = 0; b < BITS_MAX; b++) begin
      for (int unsigned other = 0; other < BITS_MAX; other++) begin
        smaller[b][other] = (bit_keys[other] < bit_keys[b]);
      end
      rank[b] = RANK_W'($countones(smaller[b]));
    end
  end

  always_comb begin
    bits = '0;
    for (int unsigned b = 0; b < BITS_MAX; b++) begin
      bits[rank[b]] = bits[rank[b]] | POS_W'(b);
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  logic [ LANES-1:0] lane_ready;
  logic [ LANES-1:0] lane_idle;
  logic [LANE_W-1:0] target;

  assign target       = (LANES > 1) ? LANE_W'(symbol.index) : '0;
  // The index is unknown while the skid buffer is empty
  assign symbol_ready = symbol_valid && lane_ready[target];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic lane_valid;
    assign lane_valid = symbol_valid && (target == LANE_W'(lane));

    bxb_intrinsic_lane #(
        .CFG        (CFG),
        .chan_t     (chan_t),
        .load_beat_t(load_beat_t),
        .FIFO_DEPTH (FIFO_DEPTH)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .field     (field),
        .nm        (nm),
        .in_valid  (lane_valid),
        .in_ready  (lane_ready[lane]),
        .in_node   (SYMIDX_W'(symbol.index >> $clog2(LANES))),
        .in_chan   (symbol.chan),
        .in_bits   (bits),
        .load_valid(load_valid[lane]),
        .load_beat (load_beat[lane]),
        .idle      (lane_idle[lane])
    );
  end

  // A symbol held at the gate belongs to the job being loaded
  assign idle = !hold_valid && !symbol_valid && (&lane_idle);

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if ((LANES & (LANES - 1)) != 0) begin : g_bad_lanes
    $error("bxb_intrinsic: lanes must be a power of two");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  function automatic logic [BITS_MAX-1:0] rank_mask();
    logic [BITS_MAX-1:0] seen;
    seen = '0;
    for (int unsigned b = 0; b < BITS_MAX; b++) begin
      seen[rank[b]] = 1'b1;
    end
    return seen;
  endfunction

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_sym_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sym_valid, sym_open}))
  else $error("bxb_intrinsic: unknown sym_valid or sym_open");

  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_valid && sym_open && !gate_ready |=> sym_open)
  else $error("bxb_intrinsic: gate closed under a shown offer");

  a_sym_hold :
  assert property (@(posedge clk) disable iff (!rst_n) offer && !offer_ready |=> offer && $stable(
      hold
  ))
  else $error("bxb_intrinsic: symbol changed or dropped while stalled");

  a_gate_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offer && offer_ready) == (hold_valid && hold_ready))
  else $error("bxb_intrinsic: lane skid took a symbol that the gate did not release");

  a_rank_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) symbol_valid |-> rank_mask() == '1)
  else $error("bxb_intrinsic: bit ranks are not a permutation");

  a_sym_range :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> 32'(sym_index) < CFG.n_max)
  else $error("bxb_intrinsic: symbol index out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
