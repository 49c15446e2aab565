// ============================================================================
// bxb_regs_jobs_checker.sv : fetched jobs complete once, in order
// ============================================================================

// Bound into bxb_regs_jobs in simulation and instantiated by the proof
// wrapper, where FORMAL selects the single-expression form.
module bxb_regs_jobs_checker
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter  int unsigned JOBS        = 4,
    parameter  type         dma_wdata_t = bxb_pkg::dma_wdata_t,
    localparam int unsigned IDX_W       = $clog2(JOBS)
) (
    input logic clk,
    input logic rst_n,

    input ring_log2_t             ring_log2 [RINGS],
    input logic       [RINGS-1:0] ring_clear,
    input ring_idx_t              ring_prod [RINGS],
    input ring_idx_t              ring_cons [RINGS],
    input ring_idx_t              fetch_idx [RINGS],

    input logic                  alloc,
    input logic                  alloc_ring,
    input ring_idx_t             alloc_slot,
    input logic      [SEQ_W-1:0] seq_alloc,

    input logic                   retired,
    input logic                   retire_ring,
    input ring_idx_t              retire_slot,
    input logic       [SEQ_W-1:0] retire_seq,
    input logic                   cpl_data_valid,
    input dma_wdata_t             cpl_data,
    input logic       [ JOBS-1:0] live
);

  typedef logic [IDX_W-1:0] idx_t;

  // ==========================================================================
  // Fetched jobs not yet completed, oldest first
  // ==========================================================================
  logic      [SEQ_W-1:0] fetched;
  logic      [SEQ_W-1:0] completed;
  logic      [SEQ_W-1:0] open_jobs;
  logic      [ JOBS-1:0] job_ring;
  ring_idx_t             job_slot    [ JOBS];
  ring_idx_t             next_done   [RINGS];
  logic      [RINGS-1:0] ring_open;
  idx_t                  oldest;
  cpl_t                  record;
  logic      [ JOBS-1:0] open_mask;
  logic      [ JOBS-1:0] live_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched   <= '0;
      completed <= '0;
      job_ring  <= '0;
      for (int job = 0; job < JOBS; job++) begin
        job_slot[job] <= '0;
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        next_done[ring] <= '0;
      end
    end else begin
      if (alloc) begin
        fetched                   <= fetched + 1'b1;
        job_ring[idx_t'(fetched)] <= alloc_ring;
        job_slot[idx_t'(fetched)] <= alloc_slot;
      end
      if (retired) begin
        completed <= completed + 1'b1;
        next_done[retire_ring] <= (next_done[retire_ring] + 1'b1) & ring_mask(
            ring_log2[retire_ring]
        );
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          next_done[ring] <= '0;
        end
      end
    end
  end

  assign open_jobs = fetched - completed;
  assign oldest    = idx_t'(completed);
  assign record    = cpl_t'(cpl_data.data);

  // Jobs of each ring not yet completed, and the entries they occupy
  always_comb begin
    ring_open = '0;
    open_mask = '0;
    for (int age = 0; age < JOBS; age++) begin
      if (SEQ_W'(age) < open_jobs) begin
        ring_open[job_ring[idx_t'(completed+SEQ_W'(age))]] = 1'b1;
        open_mask[idx_t'(completed+SEQ_W'(age))]           = 1'b1;
      end
    end
    live_expect = open_mask;
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
`ifdef FORMAL
  p_job_room :
  assert property (@(posedge clk) !rst_n || !alloc || (open_jobs < SEQ_W'(JOBS)));

  p_job_seq :
  assert property (@(posedge clk) !rst_n || !alloc || (seq_alloc == fetched));

  p_job_kept :
  assert property (@(posedge clk) !rst_n || (live == live_expect));

  p_done_once :
  assert property (@(posedge clk) !rst_n || !retired || (open_jobs != '0));

  p_done_oldest :
  assert property (@(posedge clk)
      !rst_n || !retired || ((retire_seq == completed) && (retire_ring == job_ring[oldest])
                             && (retire_slot == job_slot[oldest])));

  p_done_ring_order :
  assert property (@(posedge clk) !rst_n || !retired || (retire_slot == next_done[retire_ring]));

  p_record_job :
  assert property (@(posedge clk)
      !rst_n || !cpl_data_valid || ((open_jobs != '0) && (record.ring == 8'(job_ring[oldest]))
                                    && (record.slot == 16'(job_slot[oldest]))
                                    && (record.seq == 16'(completed))));

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    p_host_reuse :
    assert property (@(posedge clk) !rst_n || (((fetch_idx[ring] - ring_cons[ring]) & ring_mask(
        ring_log2[ring]
    )) <= ((ring_prod[ring] - ring_cons[ring]) & ring_mask(
        ring_log2[ring]
    ))));

    p_clear_empty :
    assert property (@(posedge clk) !rst_n || !ring_clear[ring] || !ring_open[ring]);
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  p_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> (open_jobs < SEQ_W'(JOBS)))
  else $error("bxb_regs_jobs: job fetched into a full job table");

  p_job_seq :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> (seq_alloc == fetched))
  else $error("bxb_regs_jobs: fetched job takes the wrong sequence number");

  p_job_kept :
  assert property (@(posedge clk) disable iff (!rst_n) live == live_expect)
  else $error("bxb_regs_jobs: job table entries differ from the jobs fetched and not completed");

  p_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) retired |-> (open_jobs != '0))
  else $error("bxb_regs_jobs: completion without a fetched job");

  p_done_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      retired |-> (retire_seq == completed) && (retire_ring == job_ring[oldest])
                  && (retire_slot == job_slot[oldest]))
  else $error("bxb_regs_jobs: completed job is not the oldest fetched");

  p_done_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retired |-> (retire_slot == next_done[retire_ring]))
  else $error("bxb_regs_jobs: job completed out of order within its ring");

  p_record_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_data_valid |-> (open_jobs != '0) && (record.ring == 8'(job_ring[oldest]))
                         && (record.slot == 16'(job_slot[oldest]))
                         && (record.seq == 16'(completed)))
  else $error("bxb_regs_jobs: record does not carry the oldest fetched job");

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    p_host_reuse :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((fetch_idx[ring] - ring_cons[ring]) & ring_mask(
        ring_log2[ring]
    )) <= ((ring_prod[ring] - ring_cons[ring]) & ring_mask(
        ring_log2[ring]
    )))
    else $error("bxb_regs_jobs: ring %0d fetched past its producer index", ring);

    p_clear_empty :
    assert property (@(posedge clk) disable iff (!rst_n) ring_clear[ring] |-> !ring_open[ring])
    else $error("bxb_regs_jobs: ring %0d cleared with a job not completed", ring);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
