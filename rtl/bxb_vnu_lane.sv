// ============================================================================
// bxb_vnu_lane.sv : one variable-node unit, message-parallel
// ============================================================================

module bxb_vnu_lane
  import bxb_pkg::*;
#(
    parameter cfg_t        CFG     = CFG_DEFAULT,
    parameter int unsigned LATENCY = VNU_LATENCY
) (
    input  logic      clk,
    input  logic      rst_n,
    input  mode_t     mode,
    input  logic      in_valid,
    input  vnu_req_t  in_req,
    output logic      out_valid,
    output msg_beat_t out_msg,
    output ldr_t      out_gamma
);

  // Keeps one simulation model for all lanes instead of one copy per lane
  /* verilator no_inline_module */

  // ==========================================================================
  // Sizes and pipeline plan
  // ==========================================================================
  localparam int unsigned BEATS = (CFG.nm_max + BEAT_ENTRIES - 1) / BEAT_ENTRIES;
  localparam int unsigned LIST_N = BEATS * BEAT_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(LIST_N);
  localparam int unsigned MERGE_W = LDR_W + 1;  // V1' + V2', 0..62
  localparam int unsigned VALUE_W = LCH_W;  // M' + Lch, 0..310
  // An empty slot is all ones, a value no candidate reaches (62 in the
  // merge, 310 in the union), so the keys carry no separate valid bit.
  localparam int unsigned KEY_A_W = MERGE_W + SYM_W;
  localparam int unsigned KEY_B_W = VALUE_W + SYM_W;
  localparam int unsigned LG = $clog2(LIST_N);

  // Comparator levels per cycle, from synthesis at the slow corner. The
  // first cycle of each network also holds the candidate logic, and the last
  // one the keep step (merge) or the renormalization (union). Seven levels
  // of 18-bit keys missed 2.5 ns in the full-size netlist, so five are used.
  localparam int unsigned MERGE_FIRST = 2;
  localparam int unsigned MERGE_STAGE = 5;
  localparam int unsigned UNION_FIRST = 2;
  localparam int unsigned UNION_STAGE = 5;
  localparam int unsigned MERGE_LEVELS = LG * (LG + 1) / 2;
  localparam int unsigned UNION_LEVELS = MERGE_LEVELS + 1 + LG;

  function automatic int unsigned network_registers(
      input int unsigned levels, input int unsigned first, input int unsigned per_stage);
    int unsigned count;
    count = 0;
    for (int unsigned level = first - 1; level < levels - 1; level += per_stage) begin
      count++;
    end
    return count;
  endfunction

  localparam int unsigned PIPE_LATENCY = BEATS - 1 + network_registers(
      MERGE_LEVELS, MERGE_FIRST, MERGE_STAGE
  ) + 1 + network_registers(
      UNION_LEVELS, UNION_FIRST, UNION_STAGE
  ) + 1;

  typedef logic [KEY_A_W-1:0] key_a_t;
  typedef logic [KEY_B_W-1:0] key_b_t;
  typedef entry_t [LIST_N-1:0] list_t;
  typedef logic [BITS_MAX-1:0][LDR_W-1:0] mags_t;

  typedef struct packed {
    list_t              intr;
    sym_t               hard;
    mags_t              mags;
    logic [MERGE_W-1:0] gamma;
    logic               soft_pass;
  } side_a_t;

  typedef struct packed {
    logic   soft_pass;
    count_t kept;
  } side_b_t;

  // ==========================================================================
  // Mode
  // ==========================================================================
  // A local copy of the mode cuts the long wires from the frame control out
  // of the candidate logic, so the mode must be stable from the cycle before
  // the first beat of a frame.
  mode_t                mode_q;
  logic  [         8:0] field_q;
  logic  [BITS_MAX-1:0] field_mask;
  logic  [ COUNT_W-1:0] nm;
  logic  [ COUNT_W-1:0] keep_shift;
  logic                 two_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '{field: GF16, nm: NM_W'(BEAT_ENTRIES), offset: '0, minmax: 1'b0};
    end else begin
      mode_q <= mode;
    end
  end

  always_comb begin
    case (mode_q.field)
      GF16: begin
        field_q    = 9'd16;
        field_mask = 8'h0f;
      end
      GF64: begin
        field_q    = 9'd64;
        field_mask = 8'h3f;
      end
      default: begin
        field_q    = 9'd256;
        field_mask = 8'hff;
      end
    endcase
  end

  assign nm         = mode_q.nm;
  assign keep_shift = COUNT_W'(LIST_N) - nm;
  assign two_beats  = (nm > COUNT_W'(BEAT_ENTRIES));

  // ==========================================================================
  // Beat window
  // ==========================================================================
  // The earlier beats of a message wait in BEATS - 1 registers and the last
  // one comes straight from the port, which the read path drives from
  // registers. Every message launches BEATS - 1 cycles after its first beat.
  vnu_req_t       window       [BEATS];
  logic           window_valid [BEATS];
  logic           head_first;
  logic     [1:0] head_dv;
  logic           head_absent1;
  logic           head_absent2;
  count_t         head_count1;
  count_t         head_count2;
  chan_t          head_chan;
  logic           head_soft;
  logic           launch;

  assign window[0]       = in_req;
  assign window_valid[0] = in_valid;

  for (genvar b = 1; b < BEATS; b++) begin : g_window
    logic clk_bank;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_valid[b] <= 1'b0;
      end else begin
        window_valid[b] <= window_valid[b-1];
      end
    end

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (window_valid[b-1]),
        .test_enable(1'b0),
        .clk_gated  (clk_bank)
    );

    always_ff @(posedge clk_bank) begin
      window[b] <= window[b-1];
    end
  end

  assign head_first   = window[BEATS-1].first;
  assign head_dv      = window[BEATS-1].dv;
  assign head_absent1 = window[BEATS-1].absent1;
  assign head_absent2 = window[BEATS-1].absent2;
  assign head_count1  = window[BEATS-1].count1;
  assign head_count2  = window[BEATS-1].count2;
  assign head_chan    = window[BEATS-1].chan;
  assign head_soft    = window[BEATS-1].soft_pass;
  assign launch       = window_valid[BEATS-1] && head_first;

  entry_t v1   [LIST_N];
  entry_t v2   [LIST_N];
  list_t  intr;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_gather
    for (genvar k = 0; k < BEAT_ENTRIES; k++) begin : g_entry
      assign v1[beat*BEAT_ENTRIES+k] = window[BEATS-1-beat].v1[k];
      assign v2[beat*BEAT_ENTRIES+k] = window[BEATS-1-beat].v2[k];
    end
    assign intr[beat*BEAT_ENTRIES+:BEAT_ENTRIES] = window[BEATS-1-beat].intr;
  end

  // ==========================================================================
  // Gamma of V1 and V2
  // ==========================================================================
  // The mode selects the addend rather than the sum. The select then works
  // beside the list read of the last LDR and adds no level after it.
  function automatic logic [LDR_W-1:0] gamma(input entry_t list[LIST_N], input count_t count,
                                             input logic [8:0] q, input offset_t offset,
                                             input logic minmax);
    logic [INDEX_W-1:0] last;
    logic [        7:0] lq;
    logic [        7:0] addend;
    logic [        7:0] sum;
    last = INDEX_W'(count - 1'b1);
    lq   = bxb_gf_tables_pkg::LQ[8'(q-9'(count))];
    if (minmax) begin
      addend = 8'(offset);
    end else begin
      addend = (lq > 8'(offset)) ? lq - 8'(offset) : 8'd0;
    end
    sum = 8'(list[last].ldr) + addend;
    if (9'(count) == q || sum > 8'(LDR_MAX)) begin
      return LDR_W'(LDR_MAX);
    end
    return sum[LDR_W-1:0];
  endfunction

  // Forced symbols drop both messages, which leaves the intrinsic list
  // ordered by (Lch, symbol). For the forced record (hard 0, every magnitude
  // 31) that is exactly the stored order, so the output is the list itself.
  logic              use1;
  logic              use2;
  logic [ LDR_W-1:0] gamma1;
  logic [ LDR_W-1:0] gamma2;
  logic [LIST_N-1:0] valid1;
  logic [LIST_N-1:0] valid2;

  assign use1   = !head_absent1 && !head_chan.forced;
  assign use2   = (head_dv == 2'd3) && !head_absent2 && !head_chan.forced;
  assign gamma1 = use1 ? gamma(v1, head_count1, field_q, mode_q.offset, mode_q.minmax) : '0;
  assign gamma2 = use2 ? gamma(v2, head_count2, field_q, mode_q.offset, mode_q.minmax) : '0;

  for (genvar i = 0; i < LIST_N; i++) begin : g_valid
    assign valid1[i] = use1 && (COUNT_W'(i) < head_count1);
    assign valid2[i] = use2 && (COUNT_W'(i) < head_count2);
  end

  // ==========================================================================
  // Merge candidates (V1 against V2)
  // ==========================================================================
  logic   [LIST_N-1:0] hit_a     [  LIST_N];
  logic   [LIST_N-1:0] row_hit_a;
  logic   [LIST_N-1:0] col_hit_a;
  logic   [ LDR_W-1:0] match_ldr [  LIST_N];
  key_a_t              cand_a    [2*LIST_N];

  for (genvar i = 0; i < LIST_N; i++) begin : g_hit_a
    for (genvar j = 0; j < LIST_N; j++) begin : g_col
      assign hit_a[i][j] = valid1[i] && valid2[j] && (v1[i].sym == v2[j].sym);
    end
  end

  always_comb begin
    col_hit_a = '0;
    for (int i = 0; i < LIST_N; i++) begin
      row_hit_a[i] = |hit_a[i];
      col_hit_a    = col_hit_a | hit_a[i];
      match_ldr[i] = '0;
      for (int j = 0; j < LIST_N; j++) begin
        match_ldr[i] = match_ldr[i] | (hit_a[i][j] ? v2[j].ldr : '0);
      end
    end
  end

  for (genvar i = 0; i < LIST_N; i++) begin : g_cand_a
    logic [MERGE_W-1:0] value1;
    logic [MERGE_W-1:0] value2;
    assign value1 = MERGE_W'(v1[i].ldr) + MERGE_W'(row_hit_a[i] ? match_ldr[i] : gamma2);
    assign value2 = MERGE_W'(gamma1) + MERGE_W'(v2[i].ldr);
    assign cand_a[i] = valid1[i] ? {value1, v1[i].sym} : '1;
    assign cand_a[LIST_N+i] = (valid2[i] && !col_hit_a[i]) ? {value2, v2[i].sym} : '1;
  end

  // ==========================================================================
  // Merge network
  // ==========================================================================
  side_a_t side_a_in;
  side_a_t side_a_out;
  key_a_t  sorted_a       [2*LIST_N];
  logic    sorted_a_valid;

  always_comb begin
    side_a_in.intr = intr;
    side_a_in.hard = head_chan.hard & field_mask;
    side_a_in.soft_pass = head_soft;
    // A soft message drops the intrinsic list. Its gamma is set to the empty
    // merge value, above every merged value, so intrinsic candidates sort last.
    side_a_in.gamma = (MERGE_W'(gamma1) + MERGE_W'(gamma2)) | {MERGE_W{head_soft}};
    for (int b = 0; b < BITS_MAX; b++) begin
      side_a_in.mags[b] = field_mask[b] ? head_chan.mag[b] : '0;
    end
  end

  bxb_vnu_sortnet #(
      .KIND            (1),
      .N               (2 * LIST_N),
      .KEY_W           (KEY_A_W),
      .FIRST_LEVELS    (MERGE_FIRST),
      .LEVELS_PER_STAGE(MERGE_STAGE),
      .OUT_REG         (1'b0),
      .side_t          (side_a_t)
  ) u_merge_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch),
      .in_key   (cand_a),
      .in_side  (side_a_in),
      .out_valid(sorted_a_valid),
      .out_key  (sorted_a),
      .out_side (side_a_out)
  );

  // With P ascending and Q descending, the nm smallest keys of both are
  // min(P[i], Q[nm-1-i]) for i < nm, and Q[nm-1-i] sits at i + LIST_N - nm
  // of the descending half. W needs no order, only membership.
  key_a_t  shifted_q    [LIST_N];
  key_a_t  kept_a       [LIST_N];
  key_a_t  merged       [LIST_N];
  logic    merged_valid;
  side_a_t merged_side;

  always_comb begin
    for (int i = 0; i < LIST_N; i++) begin
      shifted_q[i] = '1;
      for (int s = 0; s < LIST_N - i; s++) begin
        if (keep_shift == COUNT_W'(s)) begin
          shifted_q[i] = sorted_a[LIST_N+i+s];
        end
      end
    end
    for (int i = 0; i < LIST_N; i++) begin
      if (COUNT_W'(i) >= nm) begin
        kept_a[i] = '1;
      end else if (sorted_a[i] < shifted_q[i]) begin
        kept_a[i] = sorted_a[i];
      end else begin
        kept_a[i] = shifted_q[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_valid <= 1'b0;
    end else begin
      merged_valid <= sorted_a_valid;
    end
  end

  logic clk_merged;

  bxb_clk_gate u_merged_gate (
      .clk        (clk),
      .enable     (sorted_a_valid),
      .test_enable(1'b0),
      .clk_gated  (clk_merged)
  );

  always_ff @(posedge clk_merged) begin
    merged      <= kept_a;
    merged_side <= side_a_out;
  end

  // ==========================================================================
  // Union candidates (W against the intrinsic list)
  // ==========================================================================
  function automatic lch_t channel_metric(input sym_t sym, input sym_t hard, input mags_t mags);
    sym_t                  diff;
    logic [3:0][  LDR_W:0] pair;
    logic [1:0][LDR_W+1:0] quad;
    diff = sym ^ hard;
    for (int p = 0; p < 4; p++) begin
      pair[p] = (diff[2*p] ? (LDR_W + 1)'(mags[2*p]) : '0) +
          (diff[2*p+1] ? (LDR_W + 1)'(mags[2*p+1]) : '0);
    end
    for (int p = 0; p < 2; p++) begin
      quad[p] = (LDR_W + 2)'(pair[2*p]) + (LDR_W + 2)'(pair[2*p+1]);
    end
    return LCH_W'(quad[0]) + LCH_W'(quad[1]);
  endfunction

  logic   [LIST_N-1:0] merged_ok;
  logic   [LIST_N-1:0] intr_ok;
  logic   [LIST_N-1:0] hit_b     [  LIST_N];
  logic   [LIST_N-1:0] col_hit_b;
  key_b_t              cand_b    [2*LIST_N];

  for (genvar i = 0; i < LIST_N; i++) begin : g_hit_b
    assign merged_ok[i] = merged[i][SYM_W+:MERGE_W] != '1;
    assign intr_ok[i]   = COUNT_W'(i) < nm;
    for (genvar j = 0; j < LIST_N; j++) begin : g_col
      assign hit_b[i][j] = merged_ok[i] && intr_ok[j] &&
          (merged[i][SYM_W-1:0] == merged_side.intr[j].sym);
    end
  end

  always_comb begin
    col_hit_b = '0;
    for (int i = 0; i < LIST_N; i++) begin
      col_hit_b = col_hit_b | hit_b[i];
    end
  end

  // Kept merged entries, the count of a soft message. The kept list is
  // bitonic rather than sorted, so its empty keys are counted, not located.
  side_b_t side_b_in;

  always_comb begin
    side_b_in.soft_pass = merged_side.soft_pass;
    side_b_in.kept      = '0;
    for (int i = 0; i < LIST_N; i++) begin
      side_b_in.kept = side_b_in.kept + COUNT_W'(merged_ok[i]);
    end
  end

  for (genvar i = 0; i < LIST_N; i++) begin : g_cand_b
    sym_t               merged_sym;
    logic [MERGE_W-1:0] merged_value;
    sym_t               intr_sym;
    logic [VALUE_W-1:0] value_m;
    logic [VALUE_W-1:0] value_i;
    assign merged_sym = merged[i][SYM_W-1:0];
    assign merged_value = merged[i][SYM_W+:MERGE_W];
    assign intr_sym = merged_side.intr[i].sym;
    assign value_m = VALUE_W'(merged_value) + channel_metric(
        merged_sym, merged_side.hard, merged_side.mags
    );
    assign value_i = VALUE_W'(merged_side.gamma) + channel_metric(
        intr_sym, merged_side.hard, merged_side.mags
    );
    assign cand_b[i] = merged_ok[i] ? {value_m, merged_sym} : '1;
    assign cand_b[LIST_N+i] = (intr_ok[i] && !col_hit_b[i]) ? {value_i, intr_sym} : '1;
  end

  // ==========================================================================
  // Union network
  // ==========================================================================
  key_b_t  selected       [LIST_N];
  logic    selected_valid;
  side_b_t selected_side;

  bxb_vnu_sortnet #(
      .KIND            (2),
      .N               (2 * LIST_N),
      .KEY_W           (KEY_B_W),
      .FIRST_LEVELS    (UNION_FIRST),
      .LEVELS_PER_STAGE(UNION_STAGE),
      .OUT_REG         (1'b0),
      .side_t          (side_b_t)
  ) u_union_net (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merged_valid),
      .in_key   (cand_b),
      .in_side  (side_b_in),
      .out_valid(selected_valid),
      .out_key  (selected),
      .out_side (selected_side)
  );

  // ==========================================================================
  // Renormalization and output beats
  // ==========================================================================
  entry_t result[LIST_N];

  always_comb begin
    logic [VALUE_W-1:0] base;
    logic [VALUE_W-1:0] diff;
    base = selected[0][SYM_W+:VALUE_W];
    for (int k = 0; k < LIST_N; k++) begin
      diff          = selected[k][SYM_W+:VALUE_W] - base;
      result[k].sym = selected[k][SYM_W-1:0];
      result[k].ldr = (diff > VALUE_W'(LDR_MAX)) ? LDR_W'(LDR_MAX) : diff[LDR_W-1:0];
    end
  end

  beat_t     tail;
  count_t    tail_count;
  count_t    selected_count;
  logic      tail_valid;
  logic      beat_valid;
  msg_beat_t beat;
  logic      beat_load;
  logic      clk_beat;
  logic      clk_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      tail_valid <= 1'b0;
    end else begin
      beat_valid <= selected_valid || tail_valid;
      tail_valid <= selected_valid && two_beats;
    end
  end

  assign beat_load      = selected_valid || tail_valid;
  assign selected_count = selected_side.soft_pass ? selected_side.kept : nm;

  bxb_clk_gate u_beat_gate (
      .clk        (clk),
      .enable     (beat_load),
      .test_enable(1'b0),
      .clk_gated  (clk_beat)
  );

  bxb_clk_gate u_tail_gate (
      .clk        (clk),
      .enable     (selected_valid),
      .test_enable(1'b0),
      .clk_gated  (clk_tail)
  );

  always_ff @(posedge clk_beat) begin
    if (selected_valid) begin
      beat.first <= 1'b1;
      beat.last  <= !two_beats;
      beat.count <= selected_count;
      for (int k = 0; k < BEAT_ENTRIES; k++) begin
        beat.entries[k] <= result[k];
      end
    end else begin
      beat.first   <= 1'b0;
      beat.last    <= 1'b1;
      beat.count   <= tail_count;
      beat.entries <= tail;
    end
  end

  always_ff @(posedge clk_tail) begin
    tail_count <= selected_count;
    for (int k = 0; k < BEAT_ENTRIES; k++) begin
      tail[k] <= result[LIST_N-BEAT_ENTRIES+k];
    end
  end

  // ==========================================================================
  // Gamma of the output list
  // ==========================================================================
  // Formed from the registered first beat and tail, which hold the whole
  // message, and held until the next message's first beat.
  entry_t held       [LIST_N];
  logic   gamma_load;
  logic   clk_gamma;
  ldr_t   gamma_q;

  for (genvar k = 0; k < BEAT_ENTRIES; k++) begin : g_held
    assign held[k] = beat.entries[k];
    if (BEATS > 1) begin : g_tail
      assign held[BEAT_ENTRIES+k] = tail[k];
    end
  end

  assign gamma_load = beat_valid && beat.first;

  bxb_clk_gate u_gamma_gate (
      .clk        (clk),
      .enable     (gamma_load),
      .test_enable(1'b0),
      .clk_gated  (clk_gamma)
  );

  always_ff @(posedge clk_gamma) begin
    gamma_q <= gamma(held, beat.count, field_q, mode_q.offset, mode_q.minmax);
  end

  // ==========================================================================
  // Latency padding
  // ==========================================================================
  // Builds with shorter messages need fewer stages than the shared latency
  localparam int unsigned PAD = (LATENCY > PIPE_LATENCY) ? LATENCY - PIPE_LATENCY : 0;

  logic      pad_valid[PAD+1];
  msg_beat_t pad_beat [PAD+1];
  ldr_t      pad_gamma[PAD+1];

  assign pad_valid[0] = beat_valid;
  assign pad_beat[0]  = beat;
  assign pad_gamma[0] = gamma_q;

  for (genvar stage = 1; stage <= PAD; stage++) begin : g_pad
    logic clk_bank;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pad_valid[stage] <= 1'b0;
      end else begin
        pad_valid[stage] <= pad_valid[stage-1];
      end
    end

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (pad_valid[stage-1]),
        .test_enable(1'b0),
        .clk_gated  (clk_bank)
    );

    always_ff @(posedge clk_bank) begin
      pad_beat[stage] <= pad_beat[stage-1];
    end

    // Gamma trails its first beat by one cycle, so each stage takes it
    // while that beat sits in the stage
    logic clk_gamma_stage;

    bxb_clk_gate u_gamma_gate (
        .clk        (clk),
        .enable     (pad_valid[stage] && pad_beat[stage].first),
        .test_enable(1'b0),
        .clk_gated  (clk_gamma_stage)
    );

    always_ff @(posedge clk_gamma_stage) begin
      pad_gamma[stage] <= pad_gamma[stage-1];
    end
  end

  assign out_valid = pad_valid[PAD];
  assign out_msg   = pad_beat[PAD];
  assign out_gamma = pad_gamma[PAD];

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (LATENCY < PIPE_LATENCY) begin : g_bad_latency
    $error("bxb_vnu_lane: LATENCY %0d, pipeline needs %0d", LATENCY, PIPE_LATENCY);
  end

  if (CFG.nm_max > 2 * BEAT_ENTRIES || CFG.nm_max < 4) begin : g_bad_beats
    $error("bxb_vnu_lane: nm_max must lie in 4..32");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_beats_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_req.first && !in_req.last |=> in_valid && !in_req.first && in_req.last)
  else $error("bxb_vnu_lane: first beat not followed by the last");

  a_beat_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_req.first && in_req.last) == (mode.nm <= NM_W'(BEAT_ENTRIES)))
  else $error("bxb_vnu_lane: beat flags disagree with nm");

  a_no_orphan_beat :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_req.first |-> $past(
      in_valid && in_req.first && !in_req.last
  ))
  else $error("bxb_vnu_lane: last beat without a first");

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> (head_absent1 || head_chan.forced || (head_count1 != '0 && head_count1 <= nm)) &&
      (head_dv != 2'd3 || head_absent2 || head_chan.forced ||
      (head_count2 != '0 && head_count2 <= nm)))
  else $error("bxb_vnu_lane: message count outside 1..nm");

  a_dv :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> head_dv inside {2'd2, 2'd3})
  else $error("bxb_vnu_lane: dv not 2 or 3");

  a_nm :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> nm >= COUNT_W'(4) && nm <= COUNT_W'(CFG.nm_max) && 9'(nm) <= field_q)
  else $error("bxb_vnu_lane: nm outside 4..nm_max or above q");

  a_first_zero :
  assert property (@(posedge clk) disable iff (!rst_n) selected_valid |-> result[0].ldr == '0)
  else $error("bxb_vnu_lane: first LDR not 0");

  a_full_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      selected_valid && !selected_side.soft_pass |->
      selected[INDEX_W'(nm - 1'b1)][SYM_W+:VALUE_W] != '1)
  else $error("bxb_vnu_lane: fewer than nm candidates");

  // The soft pass merges two present messages with a zero channel record
  a_soft_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch && head_soft |-> head_dv == 2'd3 && !head_absent1 && !head_absent2 &&
      head_chan == '0)
  else $error("bxb_vnu_lane: soft message without both messages or with a channel record");

  a_soft_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_req.first |-> in_req.soft_pass == $past(
      in_req.soft_pass
  ))
  else $error("bxb_vnu_lane: soft flag differs between the beats of a message");

  a_soft_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      selected_valid && selected_side.soft_pass |->
      selected_side.kept != '0 && selected_side.kept <= nm)
  else $error("bxb_vnu_lane: soft count outside 1..nm");

  // An all-ones value would read as an empty slot
  for (genvar i = 0; i < LIST_N; i++) begin : g_key_range
    a_merge_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        launch |-> (!valid1[i] || g_cand_a[i].value1 != '1) &&
        (!valid2[i] || g_cand_a[i].value2 != '1))
    else $error("bxb_vnu_lane: merge candidate %0d at the empty value", i);

    a_union_value :
    assert property (@(posedge clk) disable iff (!rst_n)
        merged_valid |-> (!merged_ok[i] || g_cand_b[i].value_m != '1) &&
        (!intr_ok[i] || g_cand_b[i].value_i != '1))
    else $error("bxb_vnu_lane: union candidate %0d at the empty value", i);
  end

  for (genvar k = 1; k < LIST_N; k++) begin : g_out_order
    a_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        selected_valid && COUNT_W'(k) < selected_count |-> result[k-1].ldr <= result[k].ldr)
    else $error("bxb_vnu_lane: output entry %0d out of order", k);

    for (genvar j = 0; j < k; j++) begin : g_distinct
      a_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          selected_valid && COUNT_W'(k) < selected_count |-> result[j].sym != result[k].sym)
      else $error("bxb_vnu_lane: output entries %0d and %0d share a symbol", j, k);
    end
  end

  // Soft flag of every cycle's input beat, read at the output
  logic [LATENCY-1:0] soft_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_line <= '0;
    end else begin
      soft_line <= {soft_line[LATENCY-2:0], in_valid && in_req.soft_pass};
    end
  end

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> soft_line[LATENCY-1] ? (out_msg.count != '0 && out_msg.count <= nm) :
      (out_msg.count == nm))
  else $error("bxb_vnu_lane: output count not nm, or a soft count outside 1..nm");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
