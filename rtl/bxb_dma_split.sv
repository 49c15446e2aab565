// ============================================================================
// bxb_dma_split.sv : client command to AXI bursts, 4 KB safe
// ============================================================================

module bxb_dma_split #(
    parameter type CMD_T = bxb_pkg::dma_cmd_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           live,
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  CMD_T                           cmd,
    input  logic                           hold,
    input  logic                           cancel,
    output logic                           busy,
    output logic                           burst_valid,
    input  logic                           burst_take,
    output logic [bxb_pkg::AXI_ADDR_W-1:0] burst_addr,
    output logic [ bxb_pkg::DMA_LEN_W-1:0] burst_len,
    output logic                           burst_last
);

  localparam int unsigned AXI_ADDR_W = bxb_pkg::AXI_ADDR_W;
  localparam int unsigned DMA_BEATS_W = bxb_pkg::DMA_BEATS_W;
  localparam int unsigned BURST_BEATS = bxb_pkg::DMA_BURST_BEATS;
  localparam int unsigned BEAT_BYTES = bxb_pkg::DMA_BEAT_BYTES;
  localparam int unsigned PAGE_BYTES = bxb_pkg::DMA_PAGE_BYTES;
  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_LSB = BEAT_LSB + bxb_pkg::DMA_LEN_W;
  localparam int unsigned PAGE_MSB = $clog2(PAGE_BYTES) - 1;
  localparam int unsigned RUN_W = $clog2(BURST_BEATS) + 1;

  logic                           active;
  logic [         AXI_ADDR_W-1:0] addr;
  logic [        DMA_BEATS_W-1:0] beats_left;
  logic [              RUN_W-1:0] page_room;
  logic [              RUN_W-1:0] run;
  logic                           accept;
  logic [  PAGE_MSB-BEAT_LSB+1:0] page_beat;
  logic [AXI_ADDR_W-1:PAGE_MSB+1] page;
  logic [AXI_ADDR_W-1:PAGE_MSB+1] page_inc;
  logic [         AXI_ADDR_W-1:0] addr_next;

  // ==========================================================================
  // Burst size
  // ==========================================================================
  // Only the last 16 beats of a 4 KB page can limit a burst, so the room is
  // taken from the beat index within that last stretch.
  always_comb begin
    page_room = RUN_W'(BURST_BEATS);
    if (addr[PAGE_MSB:BURST_LSB] == '1) begin
      page_room = RUN_W'(BURST_BEATS) - RUN_W'(addr[BURST_LSB-1:BEAT_LSB]);
    end
    run = page_room;
    if (beats_left < DMA_BEATS_W'(page_room)) begin
      run = RUN_W'(beats_left);
    end
  end

  // A burst never passes the page end, so the page number only steps when a
  // burst ends on it. The page increment is made in parallel with the run.
  assign page = addr[AXI_ADDR_W-1:PAGE_MSB+1];
  assign page_inc = page + 1'b1;
  assign page_beat = {1'b0, addr[PAGE_MSB:BEAT_LSB]} + (PAGE_MSB - BEAT_LSB + 2)'(run);
  assign addr_next = {
    page_beat[PAGE_MSB-BEAT_LSB+1] ? page_inc : page, page_beat[PAGE_MSB-BEAT_LSB:0], BEAT_LSB'(0)
  };

  assign burst_valid = active && !cancel;
  assign burst_addr = addr;
  assign burst_len = 4'(run - 1'b1);
  assign burst_last = (beats_left == DMA_BEATS_W'(run));
  assign busy = active;

  // A cancelled client has its commands accepted and dropped
  assign cmd_ready = live && !active && (cancel || !hold);
  assign accept = cmd_valid && cmd_ready && !cancel && (cmd.beats != '0);

  // ==========================================================================
  // Command state
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (cancel) begin
      active <= 1'b0;
    end else if (accept) begin
      active <= 1'b1;
    end else if (burst_take && burst_last) begin
      active <= 1'b0;
    end
  end

  logic burst_clk;

  bxb_clk_gate u_burst_gate (
      .clk        (clk),
      .enable     (accept || burst_take),
      .test_enable(1'b0),
      .clk_gated  (burst_clk)
  );

  always_ff @(posedge burst_clk) begin
    if (accept) begin
      addr       <= cmd.addr;
      beats_left <= cmd.beats;
    end else begin
      addr       <= addr_next;
      beats_left <= beats_left - DMA_BEATS_W'(run);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) burst_take |-> burst_valid)
  else $error("bxb_dma_split: burst taken while none offered");

  a_cmd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> (cmd.addr[BEAT_LSB-1:0] == '0))
  else $error("bxb_dma_split: command address not beat aligned");

  a_cmd_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && !cancel |-> (cmd.beats != '0))
  else $error("bxb_dma_split: command of zero beats");

  a_run_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> (run != '0) && (run <= RUN_W'(BURST_BEATS)))
  else $error("bxb_dma_split: burst length out of range");

  a_no_page_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> page_beat <= (PAGE_MSB - BEAT_LSB + 2)'(PAGE_BYTES / BEAT_BYTES))
  else $error("bxb_dma_split: burst crosses a 4 KB boundary");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
