// ============================================================================
// bxb_rings_formal.sv : proof wrapper of the submission and completion rings
// ============================================================================

module bxb_rings_formal
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter ring_log2_t RING0_LOG2 = 2,
    parameter ring_log2_t RING1_LOG2 = 1,
    parameter ring_log2_t CQ_LOG2    = 2
) (
    input logic clk,
    input logic rst_n,

    // Host
    input logic [RINGS-1:0] ring_enable,
    input logic [     63:0] ring_base       [RINGS],
    input logic [RINGS-1:0] post,
    input logic [RINGS-1:0] consume,
    input logic             cq_consume,
    input logic [     63:0] cq_base,
    input logic [RINGS-1:0] clear_request,
    input logic             cq_clear_request,

    // Job table and DMA
    input logic                       room,
    input logic                       job_start,
    input logic                       job_ring,
    input logic                       desc_cmd_ready,
    input logic                       desc_beat,
    input logic                       desc_err,
    input logic      [AXI_DATA_W-1:0] desc_word,
    input logic                       retire_ready,
    input logic                       retire_ring,
    input ring_idx_t                  retire_slot,
    input logic      [          31:0] retire_tag,
    input status_e                    retire_status,
    input logic      [    ITER_W-1:0] retire_iters,
    input logic      [           2:0] retire_flags,
    input logic                       cpl_cmd_ready,
    input logic                       cpl_data_ready,
    input logic                       cpl_rsp_valid,
    input logic                       cpl_rsp_err
);

  // ==========================================================================
  // Reset at the first cycle only
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume_reset :
  assume property (@(posedge clk) rst_n == started);

  // ==========================================================================
  // Ring sizes and host pointers
  // ==========================================================================
  ring_log2_t ring_log2[RINGS];
  ring_idx_t ring_prod[RINGS];
  ring_idx_t host_cons[RINGS];
  ring_idx_t cq_cons;
  ring_idx_t cq_prod;
  ring_idx_t ring_cons[RINGS];
  ring_idx_t fetch_idx[RINGS];
  logic [RINGS-1:0] ring_clear;
  logic cq_clear;
  logic [RINGS-1:0] ring_busy;
  logic any_busy;
  ring_idx_t ring_unread[RINGS];
  logic [63:0] ring_base_held[RINGS];
  logic [63:0] cq_base_held;
  logic [RINGS-1:0] consume_allowed;

  // The host consumes only what the fetch has passed
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_consume
    assign consume_allowed[ring] = ((fetch_idx[ring] - host_cons[ring]) & ring_mask(
        ring_log2[ring]
    )) > ring_unread[ring];
  end

  bxb_host_model #(
      .RING0_LOG2(RING0_LOG2),
      .RING1_LOG2(RING1_LOG2),
      .CQ_LOG2   (CQ_LOG2)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .started         (started),
      .ring_enable     (ring_enable),
      .ring_base       (ring_base),
      .post            (post),
      .consume         (consume),
      .cq_consume      (cq_consume),
      .cq_base         (cq_base),
      .clear_request   (clear_request),
      .cq_clear_request(cq_clear_request),
      .consume_allowed (consume_allowed),
      .ring_busy       (ring_busy),
      .any_busy        (any_busy),
      .cq_prod         (cq_prod),
      .ring_log2       (ring_log2),
      .ring_prod       (ring_prod),
      .host_cons       (host_cons),
      .cq_cons         (cq_cons),
      .ring_clear      (ring_clear),
      .cq_clear        (cq_clear),
      .ring_base_held  (ring_base_held),
      .cq_base_held    (cq_base_held)
  );

`ifndef RINGS_NO_FETCH
  // ==========================================================================
  // Descriptor reads: four beats per accepted read, in order
  // ==========================================================================
  logic                   desc_cmd_valid;
  dma_cmd_t               desc_cmd;
  logic                   desc_data_valid;
  logic                   desc_data_ready;
  dma_rdata_t             desc_data;
  logic       [RINGS-1:0] ring_pending;
  logic                   alloc;
  logic                   alloc_ring;
  ring_idx_t              alloc_slot;
  logic       [SEQ_W-1:0] seq_alloc;
  logic                   out_valid;
  logic       [SEQ_W-1:0] out_seq;
  desc_t                  out_desc;
  logic                   out_err;
  logic       [      2:0] reads_open;
  logic       [      1:0] beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= '0;
      beat       <= '0;
    end else begin
      reads_open <= reads_open + 3'(desc_cmd_valid && desc_cmd_ready)
                  - 3'(desc_data_valid && (beat == 2'(DESC_BEATS - 1)));
      if (desc_data_valid) begin
        beat <= beat + 1'b1;
      end
    end
  end

  assign desc_data_valid = desc_beat && (reads_open != '0);
  assign desc_data.data  = desc_word;
  assign desc_data.err   = desc_err;
  assign desc_data.last  = (beat == 2'(DESC_BEATS - 1));

  assume_reads :
  assume property (@(posedge clk) reads_open != 3'd7);

  // Ring of each fetched descriptor until its last beat. A job is consumed
  // only after its descriptor has arrived, and a ring is busy while it holds
  // a job that has not been consumed.
  logic [7:0] transit_ring;
  logic [2:0] transit;
  logic       transit_pop;
  logic [2:0] transit_slot;

  assign transit_pop  = desc_data_valid && (beat == 2'(DESC_BEATS - 1));
  assign transit_slot = transit - 3'(transit_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transit_ring <= '0;
      transit      <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_unread[ring] <= '0;
      end
    end else begin
      if (transit_pop) begin
        transit_ring <= transit_ring >> 1;
      end
      if (alloc) begin
        transit_ring[transit_slot] <= alloc_ring;
      end
      transit <= transit + 3'(alloc) - 3'(transit_pop);
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_unread[ring] <= ring_unread[ring] + ring_idx_t'(alloc && (alloc_ring == 1'(ring)))
                           - ring_idx_t'(transit_pop && (transit_ring[0] == 1'(ring)));
      end
    end
  end

  assume_transit :
  assume property (@(posedge clk) transit != 3'd7);

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_busy
    assign ring_busy[ring] = (fetch_idx[ring] != host_cons[ring]);
  end
  assign any_busy = (ring_busy != '0);

  bxb_regs_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_enable    (ring_enable),
      .ring_base      (ring_base_held),
      .ring_log2      (ring_log2),
      .ring_prod      (ring_prod),
      .ring_clear     (ring_clear),
      .room           (room),
      .fetch_idx      (fetch_idx),
      .ring_pending   (ring_pending),
      .alloc          (alloc),
      .alloc_ring     (alloc_ring),
      .alloc_slot     (alloc_slot),
      .seq_alloc      (seq_alloc),
      .desc_cmd_valid (desc_cmd_valid),
      .desc_cmd_ready (desc_cmd_ready),
      .desc_cmd       (desc_cmd),
      .desc_data_valid(desc_data_valid),
      .desc_data_ready(desc_data_ready),
      .desc_data      (desc_data),
      .out_valid      (out_valid),
      .out_seq        (out_seq),
      .out_desc       (out_desc),
      .out_err        (out_err)
  );

  bxb_regs_fetch_checker u_fetch_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_enable (ring_enable),
      .ring_log2   (ring_log2),
      .ring_prod   (ring_prod),
      .ring_clear  (ring_clear),
      .ring_pending(ring_pending),
      .alloc       (alloc),
      .alloc_ring  (alloc_ring),
      .alloc_slot  (alloc_slot),
      .seq_alloc   (seq_alloc),
      .desc_last   (desc_data_valid && desc_data.last),
      .out_valid   (out_valid),
      .out_seq     (out_seq)
  );

  // Every slot that the host may reuse has been fetched
  p_host_reuse :
  assert property (@(posedge clk) !rst_n || (((fetch_idx[0] - host_cons[0]) & ring_mask(
      ring_log2[0]
  )) <= ((ring_prod[0] - host_cons[0]) & ring_mask(
      ring_log2[0]
  ))) && (((fetch_idx[1] - host_cons[1]) & ring_mask(
      ring_log2[1]
  )) <= ((ring_prod[1] - host_cons[1]) & ring_mask(
      ring_log2[1]
  ))));


`endif

`ifndef RINGS_NO_CPL
  // ==========================================================================
  // Completion records: the oldest job is offered by sequence number
  // ==========================================================================
  logic       [SEQ_W-1:0] seq_retire;
  logic                   retired;
  logic                   cq_full;
  logic                   global_err;
  logic                   cpl_event;
  status_e                cpl_status;
  logic                   cpl_error_event;
  logic                   cpl_cmd_valid;
  dma_cmd_t               cpl_cmd;
  logic                   cpl_data_valid;
  dma_wdata_t             cpl_data;
  logic                   cpl_rsp_ready;
  dma_wrsp_t              cpl_rsp;
  logic                   writes_open;

  // One write response per record, after its command and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 1'b0;
    end else if (cpl_cmd_valid && cpl_cmd_ready) begin
      writes_open <= 1'b1;
    end else if (cpl_rsp_valid) begin
      writes_open <= 1'b0;
    end
  end

  assign cpl_rsp.err = cpl_rsp_err;

  assume_response :
  assume property (@(posedge clk) !cpl_rsp_valid || (writes_open && !cpl_data_valid));

  bxb_regs_cpl u_cpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_log2       (ring_log2),
      .ring_clear      (ring_clear),
      .cq_base         (cq_base_held),
      .cq_log2         (CQ_LOG2),
      .cq_cons         (cq_cons),
      .cq_clear        (cq_clear),
      .seq_retire      (seq_retire),
      .retire_ready    (retire_ready),
      .retire_ring     (retire_ring),
      .retire_slot     (retire_slot),
      .retire_seq      (seq_retire),
      .retire_tag      (retire_tag),
      .retire_status   (retire_status),
      .retire_iters    (retire_iters),
      .retire_crc_en   (retire_flags[0]),
      .retire_crc_ok   (retire_flags[1]),
      .retire_soft_full(retire_flags[2]),
      .retired         (retired),
      .ring_cons       (ring_cons),
      .cq_prod         (cq_prod),
      .cq_full         (cq_full),
      .global_err      (global_err),
      .cpl_event       (cpl_event),
      .cpl_status      (cpl_status),
      .cpl_error_event (cpl_error_event),
      .cpl_cmd_valid   (cpl_cmd_valid),
      .cpl_cmd_ready   (cpl_cmd_ready),
      .cpl_cmd         (cpl_cmd),
      .cpl_data_valid  (cpl_data_valid),
      .cpl_data_ready  (cpl_data_ready),
      .cpl_data        (cpl_data),
      .cpl_rsp_valid   (cpl_rsp_valid),
      .cpl_rsp_ready   (cpl_rsp_ready),
      .cpl_rsp         (cpl_rsp)
  );

  bxb_regs_cpl_checker u_cpl_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_log2     (ring_log2),
      .ring_clear    (ring_clear),
      .cq_base       (cq_base_held),
      .cq_log2       (CQ_LOG2),
      .cq_cons       (cq_cons),
      .cq_clear      (cq_clear),
      .seq_retire    (seq_retire),
      .retire_ring   (retire_ring),
      .retired       (retired),
      .ring_cons     (ring_cons),
      .cq_prod       (cq_prod),
      .global_err    (global_err),
      .cpl_cmd_valid (cpl_cmd_valid),
      .cpl_cmd       (cpl_cmd),
      .cpl_data_valid(cpl_data_valid),
      .cpl_data      (cpl_data)
  );

`endif

`ifdef RINGS_NO_FETCH
  // Jobs in flight, oldest first: started from an enabled ring, offered for
  // retirement with the ring of the oldest, and gone when its record is
  // written
  logic [3:0] job_rings;
  logic [2:0] jobs_open;
  logic [2:0] job_slot;

  assign job_slot = jobs_open - 3'(retired);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_rings <= '0;
      jobs_open <= '0;
    end else begin
      if (retired) begin
        job_rings <= job_rings >> 1;
      end
      if (job_start) begin
        job_rings[job_slot[1:0]] <= job_ring;
      end
      jobs_open <= jobs_open + 3'(job_start) - 3'(retired);
    end
  end

  assume_job_start :
  assume property (@(posedge clk) !job_start || ((jobs_open < 3'd4) && ring_enable[job_ring]));

  assume_retire_job :
  assume property (@(posedge clk)
      (jobs_open != 3'd0) ? (retire_ring == job_rings[0]) : !retire_ready);

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_busy
    assign ring_busy[ring] = ((jobs_open > 3'd0) && (job_rings[0] == 1'(ring)))
                           || ((jobs_open > 3'd1) && (job_rings[1] == 1'(ring)))
                           || ((jobs_open > 3'd2) && (job_rings[2] == 1'(ring)))
                           || ((jobs_open > 3'd3) && (job_rings[3] == 1'(ring)));
  end
  assign any_busy = (jobs_open != 3'd0);
`endif

endmodule
