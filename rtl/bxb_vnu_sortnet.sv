// ============================================================================
// bxb_vnu_sortnet.sv : pipelined Batcher sorting and selection network
// ============================================================================

module bxb_vnu_sortnet #(
    parameter  int unsigned KIND             = 0,
    parameter  int unsigned N                = 8,
    parameter  int unsigned KEY_W            = 8,
    parameter  int unsigned FIRST_LEVELS     = 4,
    parameter  int unsigned LEVELS_PER_STAGE = 4,
    parameter  bit          OUT_REG          = 1'b1,
    parameter  type         side_t           = logic,
    localparam int unsigned OUT_N            = (KIND == 2) ? N / 2 : N
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic  [KEY_W-1:0] in_key   [    N],
    input  side_t             in_side,
    output logic              out_valid,
    output logic  [KEY_W-1:0] out_key  [OUT_N],
    output side_t             out_side
);

  // ==========================================================================
  // Network shape
  // ==========================================================================
  // Kind 0 sorts all N keys ascending. Kind 1 sorts the lower half
  // ascending and the upper half descending. Kind 2 does the same, keeps the
  // smaller key of every pair (i, i + N/2) and bitonic-merges the N/2
  // survivors ascending, which gives the N/2 smallest keys in order.
  localparam int unsigned KIND_SORT = 0;
  localparam int unsigned KIND_SPLIT = 1;
  localparam int unsigned KIND_SELECT = 2;
  localparam bit HALVES = (KIND != KIND_SORT);
  localparam bit SELECT = (KIND == KIND_SELECT);
  localparam int unsigned SORT_N = HALVES ? N / 2 : N;
  localparam int unsigned SORT_LG = $clog2(SORT_N);
  localparam int unsigned SORT_LEVELS = SORT_LG * (SORT_LG + 1) / 2;
  localparam int unsigned LEVELS = SELECT ? SORT_LEVELS + 1 + SORT_LG : SORT_LEVELS;

  // Registers follow level FIRST_LEVELS - 1 and then every LEVELS_PER_STAGE
  // levels. The last level is registered only when OUT_REG is set.
  // The functions below only wire the network at elaboration, so they are
  // kept out of line coverage, which would count their statements as lines.
  /* verilator coverage_off */
  function automatic bit registered_after(input int unsigned level);
    if (level == LEVELS - 1) begin
      return OUT_REG;
    end
    if (level + 1 < FIRST_LEVELS) begin
      return 1'b0;
    end
    return ((level + 1 - FIRST_LEVELS) % LEVELS_PER_STAGE) == 0;
  endfunction

  // Odd-even merge sort partner of x, encoded as 2 * partner + takes_min
  function automatic int oem_partner(input int unsigned level, input int unsigned x,
                                     input bit descending);
    int unsigned step;
    int unsigned start;
    int          low;
    step = 0;
    for (int unsigned p = 1; p < SORT_N; p = p * 2) begin
      for (int unsigned k = p; k >= 1; k = k / 2) begin
        if (step == level) begin
          start = k % p;
          if (x + k < SORT_N && x >= start && ((x - start) % (2 * k)) < k &&
              (x / (2 * p)) == ((x + k) / (2 * p))) begin
            return int'(2 * (x + k)) + (descending ? 0 : 1);
          end
          low = int'(x) - int'(k);
          if (low >= int'(start) && ((low - int'(start)) % (2 * k)) < k &&
              (low / (2 * p)) == (x / (2 * p))) begin
            return 2 * low + (descending ? 1 : 0);
          end
          return -1;
        end
        step++;
      end
    end
    return -1;
  endfunction

  function automatic int partner(input int unsigned level, input int unsigned x);
    int code;
    int unsigned k;
    if (level < SORT_LEVELS) begin
      if (x < SORT_N) begin
        return oem_partner(level, x, 1'b0);
      end
      code = oem_partner(level, x - SORT_N, 1'b1);
      return (code < 0) ? -1 : code + 2 * int'(SORT_N);
    end
    if (level == SORT_LEVELS) begin
      return (x < SORT_N) ? int'(2 * (x + SORT_N)) + 1 : int'(2 * (x - SORT_N));
    end
    k = SORT_N >> (level - SORT_LEVELS);
    return int'(2 * (x ^ k)) + (((x & k) == 0) ? 1 : 0);
  endfunction

  function automatic int unsigned level_width(input int unsigned level);
    return (SELECT && level >= SORT_LEVELS) ? OUT_N : N;
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Levels
  // ==========================================================================
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_W = (level == 0) ? N : level_width(level - 1);
    localparam int unsigned OUT_W = level_width(level);
    localparam bit REGISTERED = registered_after(level);

    logic  [KEY_W-1:0] key_in   [ IN_W];
    logic  [KEY_W-1:0] key_d    [OUT_W];
    logic  [KEY_W-1:0] key_q    [OUT_W];
    logic              valid_in;
    logic              valid_q;
    side_t             side_in;
    side_t             side_q;

    if (level == 0) begin : g_head
      assign key_in   = in_key;
      assign valid_in = in_valid;
      assign side_in  = in_side;
    end else begin : g_chain
      assign key_in   = g_level[level-1].key_q;
      assign valid_in = g_level[level-1].valid_q;
      assign side_in  = g_level[level-1].side_q;
    end

    // Both ends of a pair build the same compare, which synthesis merges
    for (genvar x = 0; x < OUT_W; x++) begin : g_pos
      localparam int CODE = partner(level, x);
      if (CODE < 0) begin : g_pass
        assign key_d[x] = key_in[x];
      end else begin : g_compare
        localparam int unsigned OTHER = CODE / 2;
        localparam bit TAKES_MIN = (CODE % 2) == 1;
        localparam int unsigned LOW = (x < OTHER) ? x : OTHER;
        localparam int unsigned HIGH = (x < OTHER) ? OTHER : x;
        logic swap;
        assign swap = key_in[LOW] > key_in[HIGH];
        if (TAKES_MIN) begin : g_min
          assign key_d[x] = swap ? key_in[HIGH] : key_in[LOW];
        end else begin : g_max
          assign key_d[x] = swap ? key_in[LOW] : key_in[HIGH];
        end
      end
    end

    if (REGISTERED) begin : g_reg
      logic clk_bank;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid_in;
        end
      end

      // Stage bank loads only with a valid set
      bxb_clk_gate u_gate (
          .clk        (clk),
          .enable     (valid_in),
          .test_enable(1'b0),
          .clk_gated  (clk_bank)
      );

      always_ff @(posedge clk_bank) begin
        key_q  <= key_d;
        side_q <= side_in;
      end
    end else begin : g_wire
      assign key_q   = key_d;
      assign valid_q = valid_in;
      assign side_q  = side_in;
    end
  end

  assign out_key   = g_level[LEVELS-1].key_q;
  assign out_valid = g_level[LEVELS-1].valid_q;
  assign out_side  = g_level[LEVELS-1].side_q;

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if ((N & (N - 1)) != 0 || N < 2 || (HALVES && N < 4) ||
      !(KIND inside {KIND_SORT, KIND_SPLIT, KIND_SELECT})) begin : g_bad_size
    $error("bxb_vnu_sortnet: N must be a power of two and KIND 0 to 2");
  end

  if (LEVELS_PER_STAGE == 0) begin : g_bad_stage
    $error("bxb_vnu_sortnet: LEVELS_PER_STAGE must be at least 1");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  for (genvar x = 1; x < OUT_N; x++) begin : g_sorted
    if (!HALVES || x != SORT_N) begin : g_pair
      localparam bit DOWN = HALVES && !SELECT && x > SORT_N;
      a_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid |-> (DOWN ? out_key[x-1] >= out_key[x] : out_key[x-1] <= out_key[x]))
      else $error("bxb_vnu_sortnet: output %0d out of order", x);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
