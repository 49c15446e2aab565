// ============================================================================
// bxb_ratemat_pack.sv : symbol bytes to 16-byte beats
// ============================================================================

module bxb_ratemat_pack #(
    parameter  int unsigned BYTE_W  = 8,
    localparam int unsigned LANES   = 16,
    localparam int unsigned GIVE    = 8,
    localparam int unsigned DEPTH   = LANES + GIVE,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           give,
    input  logic [        3:0]             give_bytes,
    input  logic [   GIVE-1:0][BYTE_W-1:0] bytes,
    output logic                           space,
    output logic                           beat_valid,
    input  logic                           beat_ready,
    output logic [  LANES-1:0][BYTE_W-1:0] beat,
    output logic [COUNT_W-1:0]             count
);

  logic [  DEPTH-1:0][BYTE_W-1:0] window;
  logic [  DEPTH-1:0][BYTE_W-1:0] window_next;
  logic [COUNT_W-1:0]             keep;
  logic                           emit;

  assign beat_valid = (count >= COUNT_W'(LANES));
  assign emit       = beat_valid && beat_ready;
  assign keep       = emit ? count - COUNT_W'(LANES) : count;
  assign beat       = window[LANES-1:0];

  // Eight more bytes fit once at most 16 are held or a beat leaves now
  assign space      = (count <= COUNT_W'(LANES)) || beat_ready;

  // ==========================================================================
  // Emit from the front, append behind the bytes kept
  // ==========================================================================
  always_comb begin
    window_next = emit ? (window >> (BYTE_W * LANES)) : window;
    if (give) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (slot >= 32'(keep) && slot < 32'(keep) + 32'(give_bytes)) begin
          window_next[slot] = bytes[3'(slot-32'(keep))];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (flush) begin
      count <= '0;
    end else begin
      count <= give ? keep + COUNT_W'(give_bytes) : keep;
    end
  end

  // The window changes only on an emit or a give
  logic window_clk;

  bxb_clk_gate u_window_gate (
      .clk        (clk),
      .enable     (emit || give),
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
  a_give_space :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> space)
  else $error("bxb_ratemat_pack: bytes given without space");

  a_give_size :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> (give_bytes <= 4'(GIVE)))
  else $error("bxb_ratemat_pack: give wider than the input");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("bxb_ratemat_pack: window overrun");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
