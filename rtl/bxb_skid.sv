// ============================================================================
// bxb_skid.sv : two-entry skid buffer, registered ready and data
// ============================================================================

module bxb_skid #(
    parameter int unsigned WIDTH = 8,
    parameter type         T     = logic [WIDTH-1:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic skid_valid;
  logic skid_valid_next;
  logic out_valid_next;
  T     skid_data;
  logic out_load;
  logic push;

  assign out_load = out_ready || !out_valid;
  assign push     = in_valid && in_ready;

  // ==========================================================================
  // Valid flags
  // ==========================================================================
  always_comb begin
    out_valid_next  = out_valid;
    skid_valid_next = skid_valid;
    if (out_load) begin
      out_valid_next  = skid_valid || push;
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end
  end

  // Ready is held low during reset and in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      out_valid  <= out_valid_next;
      skid_valid <= skid_valid_next;
      in_ready   <= !skid_valid_next;
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (out_load) begin
      if (skid_valid) begin
        out_data <= skid_data;
      end else if (push) begin
        out_data <= in_data;
      end
    end else if (push) begin
      skid_data <= in_data;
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
  else $error("bxb_skid: unknown valid or ready");

  a_ready_matches :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !skid_valid)
  else $error("bxb_skid: ready with the skid entry in use");

  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("bxb_skid: skid entry without an output entry");

  a_in_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_data))
  else $error("bxb_skid: unknown data accepted");

  a_out_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("bxb_skid: unknown data offered");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("bxb_skid: output changed while stalled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
