// ============================================================================
// bxb_fifo.sv : synchronous valid/ready FIFO on flops
// ============================================================================

module bxb_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  type         T       = logic                           [WIDTH-1:0],
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  T                   mem        [DEPTH];
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_next;

  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = mem[rd_ptr];

  // ==========================================================================
  // Pointers and count
  // ==========================================================================
  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  // Ready is held low during reset and in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      count    <= '0;
      in_ready <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LAST) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == LAST) ? '0 : rd_ptr + 1'b1;
      end
      count    <= count_next;
      in_ready <= (count_next != FULL);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= in_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("bxb_fifo: unknown valid or ready");

  a_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> (count != FULL))
  else $error("bxb_fifo: ready while full");

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count != FULL))
  else $error("bxb_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0))
  else $error("bxb_fifo: pop while empty");

  if (2 ** COUNT_W - 1 > DEPTH) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL)
    else $error("bxb_fifo: count past the depth");
  end

  a_in_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_data))
  else $error("bxb_fifo: unknown data pushed");

  a_out_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("bxb_fifo: unknown data at the head");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("bxb_fifo: head changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
