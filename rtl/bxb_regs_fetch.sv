// ============================================================================
// bxb_regs_fetch.sv : descriptor reads and descriptor assembly
// ============================================================================

module bxb_regs_fetch
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter type dma_cmd_t   = bxb_pkg::dma_cmd_t,
    parameter type dma_rdata_t = bxb_pkg::dma_rdata_t
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input logic       [RINGS-1:0] ring_enable,
    input logic       [     63:0] ring_base  [RINGS],
    input ring_log2_t             ring_log2  [RINGS],
    input ring_idx_t              ring_prod  [RINGS],
    input logic       [RINGS-1:0] ring_clear,

    // Fetch state
    input  logic                  room,
    output ring_idx_t             fetch_idx   [RINGS],
    output logic      [RINGS-1:0] ring_pending,
    output logic                  alloc,
    output logic                  alloc_ring,
    output ring_idx_t             alloc_slot,
    output logic      [SEQ_W-1:0] seq_alloc,

    // Descriptor reads
    output logic       desc_cmd_valid,
    input  logic       desc_cmd_ready,
    output dma_cmd_t   desc_cmd,
    input  logic       desc_data_valid,
    output logic       desc_data_ready,
    input  dma_rdata_t desc_data,

    // Assembled descriptor
    output logic              out_valid,
    output logic  [SEQ_W-1:0] out_seq,
    output desc_t             out_desc,
    output logic              out_err
);

  // ==========================================================================
  // Fetch
  // ==========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_pending
    assign ring_pending[ring] = ring_enable[ring] && (fetch_idx[ring] != ring_prod[ring]);
  end

  // Ring 0 has priority
  assign alloc      = (ring_pending != '0) && room && (!desc_cmd_valid || desc_cmd_ready);
  assign alloc_ring = !ring_pending[0];
  assign alloc_slot = fetch_idx[alloc_ring];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_cmd_valid <= 1'b0;
      desc_cmd       <= '0;
      seq_alloc      <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        fetch_idx[ring] <= '0;
      end
    end else begin
      if (desc_cmd_ready) begin
        desc_cmd_valid <= 1'b0;
      end
      if (alloc) begin
        desc_cmd_valid        <= 1'b1;
        desc_cmd.addr         <= ring_base[alloc_ring] + {50'd0, alloc_slot, 6'd0};
        desc_cmd.beats        <= DMA_BEATS_W'(DESC_BEATS);
        seq_alloc             <= seq_alloc + 1'b1;
        fetch_idx[alloc_ring] <= (alloc_slot + 1'b1) & ring_mask(ring_log2[alloc_ring]);
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          fetch_idx[ring] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Descriptor assembly
  // ==========================================================================
  logic [           1:0] beat_count;
  logic [AXI_DATA_W-1:0] beat_buffer[DESC_BEATS-1];
  logic                  beat_error;
  logic                  desc_last;
  logic [     SEQ_W-1:0] seq_recv;

  assign desc_data_ready = 1'b1;
  assign desc_last       = desc_data_valid && (beat_count == 2'(DESC_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
      beat_error <= 1'b0;
      seq_recv   <= '0;
      out_valid  <= 1'b0;
      out_seq    <= '0;
      out_desc   <= '0;
      out_err    <= 1'b0;
      for (int beat = 0; beat < DESC_BEATS - 1; beat++) begin
        beat_buffer[beat] <= '0;
      end
    end else begin
      out_valid <= desc_last;
      if (desc_data_valid) begin
        beat_count <= beat_count + 1'b1;
        beat_error <= beat_error || desc_data.err;
        if (!desc_last) begin
          beat_buffer[beat_count] <= desc_data.data;
        end
      end
      if (desc_last) begin
        beat_error <= 1'b0;
        seq_recv   <= seq_recv + 1'b1;
        out_seq    <= seq_recv;
        out_desc   <= desc_t'({desc_data.data, beat_buffer[2], beat_buffer[1], beat_buffer[0]});
        out_err    <= beat_error || desc_data.err;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_desc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_data_valid |-> (desc_data.last == desc_last))
  else $error("bxb_regs_fetch: descriptor burst length mismatch");

  a_desc_expected :
  assert property (@(posedge clk) disable iff (!rst_n) desc_data_valid |-> (seq_recv != seq_alloc))
  else $error("bxb_regs_fetch: descriptor data without a read");

  a_desc_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (desc_cmd_valid && !desc_cmd_ready) |=> (desc_cmd_valid && $stable(
      desc_cmd
  )))
  else $error("bxb_regs_fetch: descriptor read changed while waiting");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
