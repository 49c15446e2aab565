// ============================================================================
// bxb_ratemat_unpack.sv : 16-byte beats to a byte window
// ============================================================================

module bxb_ratemat_unpack #(
    parameter  int unsigned BYTE_W  = 8,
    localparam int unsigned LANES   = 16,
    localparam int unsigned TAKE    = 8,
    localparam int unsigned DEPTH   = 2 * LANES,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           beat_valid,
    output logic                           beat_ready,
    input  logic [  LANES-1:0][BYTE_W-1:0] beat,
    input  logic                           take,
    input  logic [        3:0]             take_bytes,
    output logic [   TAKE-1:0][BYTE_W-1:0] head,
    output logic [COUNT_W-1:0]             count
);

  logic [  DEPTH-1:0][BYTE_W-1:0] window;
  logic [  DEPTH-1:0][BYTE_W-1:0] next_hold;
  logic [  DEPTH-1:0][BYTE_W-1:0] next_take;
  logic [  DEPTH-1:0][BYTE_W-1:0] window_next;
  logic [COUNT_W-1:0]             keep_hold;
  logic [COUNT_W-1:0]             keep_take;
  logic                           push;

  // A beat fits whenever at most 16 bytes wait, whatever is taken this cycle
  assign beat_ready = (count <= COUNT_W'(LANES)) || flush;
  assign push       = beat_valid && beat_ready && !flush;
  assign keep_hold  = count;
  assign keep_take  = count - COUNT_W'(take_bytes);
  assign head       = window[TAKE-1:0];

  // ==========================================================================
  // Take from the front, append behind the bytes kept
  // ==========================================================================
  // Both outcomes are built from registered values and the take picks one at
  // the end, because it arrives late from the symbol walk.
  always_comb begin
    next_hold = window;
    next_take = window >> (BYTE_W * 32'(take_bytes));
    if (push) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (slot >= 32'(keep_hold) && slot < 32'(keep_hold) + LANES) begin
          next_hold[slot] = beat[4'(slot-32'(keep_hold))];
        end
        if (slot >= 32'(keep_take) && slot < 32'(keep_take) + LANES) begin
          next_take[slot] = beat[4'(slot-32'(keep_take))];
        end
      end
    end
    window_next = take ? next_take : next_hold;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (flush) begin
      count <= '0;
    end else begin
      count <= (take ? keep_take : keep_hold) + (push ? COUNT_W'(LANES) : '0);
    end
  end

  // The window changes only on a push or a take
  logic window_clk;

  bxb_clk_gate u_window_gate (
      .clk        (clk),
      .enable     (push || take),
      .test_enable(1'b0),
      .clk_gated  (window_clk)
  );

  always_ff @(posedge window_clk) begin
    window <= window_next;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_take_available :
  assert property (@(posedge clk) disable iff (!rst_n) take && !flush |-> (count >= COUNT_W'(take_bytes)))
  else $error("bxb_ratemat_unpack: more bytes taken than held");

  a_take_size :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (take_bytes <= 4'(TAKE)))
  else $error("bxb_ratemat_unpack: take wider than the head");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("bxb_ratemat_unpack: window overrun");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
