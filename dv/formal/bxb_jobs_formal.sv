// ============================================================================
// bxb_jobs_formal.sv : proof wrapper of the job table between the rings
// ============================================================================

module bxb_jobs_formal
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter  ring_log2_t  RING0_LOG2   = 2,
    parameter  ring_log2_t  RING1_LOG2   = 1,
    parameter  ring_log2_t  CQ_LOG2      = 2,
    parameter  int unsigned JOBS         = CFG_DEFAULT.jobs_max,
    localparam int unsigned RESULT_PORTS = 2,
    localparam int unsigned IDX_W        = $clog2(JOBS)
) (
    input logic clk,
    input logic rst_n,

    // Host
    input logic       [RINGS-1:0] ring_enable,
    input logic       [     63:0] ring_base       [       RINGS],
    input logic       [RINGS-1:0] post,
    input logic       [RINGS-1:0] consume,
    input logic                   cq_consume,
    input logic       [     63:0] cq_base,
    input logic       [RINGS-1:0] clear_request,
    input logic                   cq_clear_request,
    input logic                   abort_req_valid,
    input logic                   abort_req_ring,
    input ring_idx_t              abort_req_slot,
    input offset_t                offset_table    [OFFSET_BANKS][OFFSET_FIELDS][OFFSET_NM_MAX+1],
    input ct_lookup_t             lookup,

    // DMA
    input logic                  desc_cmd_ready,
    input logic                  desc_beat,
    input logic                  desc_err,
    input logic [AXI_DATA_W-1:0] desc_word,
    input logic                  cpl_cmd_ready,
    input logic                  cpl_data_ready,
    input logic                  cpl_rsp_valid,
    input logic                  cpl_rsp_err,

    // Engines
    input logic                           job_ready,
    input logic        [RESULT_PORTS-1:0] result_valid,
    input result_t                        result          [RESULT_PORTS],
    input logic                           enc_job_ready,
    input logic                           enc_result_valid,
    input enc_result_t                    enc_result
);

  localparam cfg_t CFG = '{
      lanes: CFG_DEFAULT.lanes,
      ports: CFG_DEFAULT.ports,
      nm_max: CFG_DEFAULT.nm_max,
      n_max: CFG_DEFAULT.n_max,
      edge_max: CFG_DEFAULT.edge_max,
      mb_max: CFG_DEFAULT.mb_max,
      nb_max: CFG_DEFAULT.nb_max,
      iter_max: CFG_DEFAULT.iter_max,
      codes: CFG_DEFAULT.codes,
      ecn_bubbles: CFG_DEFAULT.ecn_bubbles,
      jobs_max: JOBS
  };

  typedef logic [IDX_W-1:0] idx_t;

  // ==========================================================================
  // Reset at the first cycle only
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Immediate, so that it holds at every step of the multiclock model too
  always_comb begin
    assume_reset : assume (rst_n == started);
  end

  // ==========================================================================
  // Ring sizes and host pointers
  // ==========================================================================
  ring_log2_t             ring_log2       [RINGS];
  ring_idx_t              ring_prod       [RINGS];
  ring_idx_t              host_cons       [RINGS];
  ring_idx_t              cq_cons;
  ring_idx_t              cq_prod;
  ring_idx_t              ring_cons       [RINGS];
  logic       [RINGS-1:0] ring_active;
  logic       [      2:0] in_flight;
  logic       [RINGS-1:0] ring_clear;
  logic                   cq_clear;
  logic       [     63:0] ring_base_held  [RINGS];
  logic       [     63:0] cq_base_held;
  logic       [RINGS-1:0] consume_allowed;

  // The host takes a slot back only once its job has completed
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_consume
    assign consume_allowed[ring] = (host_cons[ring] != ring_cons[ring]);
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
      .ring_busy       (ring_active),
      .any_busy        (in_flight != '0),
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

  // ==========================================================================
  // Descriptor reads: four beats per accepted read, in order
  // ==========================================================================
  logic             desc_cmd_valid;
  dma_cmd_t         desc_cmd;
  logic             desc_data_valid;
  logic             desc_data_ready;
  dma_rdata_t       desc_data;
  logic       [2:0] reads_open;
  logic       [1:0] beat;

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

  // ==========================================================================
  // Completion writes: one response per record, after its command and data
  // ==========================================================================
  logic       cpl_cmd_valid;
  dma_cmd_t   cpl_cmd;
  logic       cpl_data_valid;
  dma_wdata_t cpl_data;
  logic       cpl_rsp_ready;
  dma_wrsp_t  cpl_rsp;
  logic       writes_open;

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

  // ==========================================================================
  // Engines: a result only for a job handed to that engine and not answered
  // ==========================================================================
  logic                 job_valid;
  job_t                 job;
  logic                 enc_job_valid;
  enc_job_t             enc_job;
  logic                 enc_result_ready;
  logic     [ JOBS-1:0] in_decoder;
  logic     [ JOBS-1:0] in_encoder;
  logic     [SEQ_W-1:0] engine_seq       [JOBS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_decoder <= '0;
      in_encoder <= '0;
      for (int entry = 0; entry < JOBS; entry++) begin
        engine_seq[entry] <= '0;
      end
    end else begin
      for (int port = 0; port < RESULT_PORTS; port++) begin
        if (result_valid[port]) begin
          in_decoder[idx_t'(result[port].seq)] <= 1'b0;
        end
      end
      if (enc_result_valid) begin
        in_encoder[idx_t'(enc_result.seq)] <= 1'b0;
      end
      if (job_valid && job_ready) begin
        in_decoder[idx_t'(job.seq)] <= 1'b1;
        engine_seq[idx_t'(job.seq)] <= job.seq;
      end
      if (enc_job_valid && enc_job_ready) begin
        in_encoder[idx_t'(enc_job.seq)] <= 1'b1;
        engine_seq[idx_t'(enc_job.seq)] <= enc_job.seq;
      end
    end
  end

  for (genvar port = 0; port < RESULT_PORTS; port++) begin : g_result
    assume_result :
    assume property (@(posedge clk)
        !result_valid[port] || (in_decoder[idx_t'(result[port].seq)]
                                && (engine_seq[idx_t'(result[port].seq)] == result[port].seq)));

    if (port > 0) begin : g_other
      assume_result_apart :
      assume property (@(posedge clk)
          !result_valid[port] || !result_valid[0] || (result[port].seq != result[0].seq));
    end
  end

  assume_enc_result :
  assume property (@(posedge clk)
      !enc_result_valid || (in_encoder[idx_t'(enc_result.seq)]
                            && (engine_seq[idx_t'(enc_result.seq)] == enc_result.seq)));

  // ==========================================================================
  // Job table under proof
  // ==========================================================================
  bxb_regs_jobs #(
      .CFG         (CFG),
      .RESULT_PORTS(RESULT_PORTS)
  ) u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_enable     (ring_enable),
      .ring_base       (ring_base_held),
      .ring_log2       (ring_log2),
      .ring_prod       (ring_prod),
      .ring_clear      (ring_clear),
      .cq_base         (cq_base_held),
      .cq_log2         (CQ_LOG2),
      .cq_cons         (cq_cons),
      .cq_clear        (cq_clear),
      .offset_table    (offset_table),
      .abort_req_valid (abort_req_valid),
      .abort_req_ring  (abort_req_ring),
      .abort_req_slot  (abort_req_slot),
      .ring_cons       (ring_cons),
      .ring_active     (ring_active),
      .in_flight       (in_flight),
      .idle            (),
      .cq_prod         (cq_prod),
      .cq_full         (),
      .global_err      (),
      .cpl_event       (),
      .cpl_status      (),
      .cpl_error_event (),
      .lookup_code     (),
      .lookup          (lookup),
      .hold_valid      (),
      .hold_code       (),
      .hold_slot       (),
      .release_valid   (),
      .release_code    (),
      .release_slot    (),
      .desc_cmd_valid  (desc_cmd_valid),
      .desc_cmd_ready  (desc_cmd_ready),
      .desc_cmd        (desc_cmd),
      .desc_data_valid (desc_data_valid),
      .desc_data_ready (desc_data_ready),
      .desc_data       (desc_data),
      .cpl_cmd_valid   (cpl_cmd_valid),
      .cpl_cmd_ready   (cpl_cmd_ready),
      .cpl_cmd         (cpl_cmd),
      .cpl_data_valid  (cpl_data_valid),
      .cpl_data_ready  (cpl_data_ready),
      .cpl_data        (cpl_data),
      .cpl_rsp_valid   (cpl_rsp_valid),
      .cpl_rsp_ready   (cpl_rsp_ready),
      .cpl_rsp         (cpl_rsp),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .result_valid    (result_valid),
      .result          (result),
      .abort_valid     (),
      .abort_seq       (),
      .enc_job_valid   (enc_job_valid),
      .enc_job_ready   (enc_job_ready),
      .enc_job         (enc_job),
      .enc_job_aborted (),
      .enc_result_valid(enc_result_valid),
      .enc_result_ready(enc_result_ready),
      .enc_result      (enc_result)
  );

  // ==========================================================================
  // Fetched jobs complete once, in order
  // ==========================================================================
  // The fetch and completion rules are proved on their own units by the
  // tasks fetch and cpl.
  bxb_regs_jobs_checker #(
      .JOBS(JOBS)
  ) u_jobs_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_log2     (ring_log2),
      .ring_clear    (ring_clear),
      .ring_prod     (ring_prod),
      .ring_cons     (ring_cons),
      .fetch_idx     (u_jobs.fetch_idx),
      .alloc         (u_jobs.alloc),
      .alloc_ring    (u_jobs.alloc_ring),
      .alloc_slot    (u_jobs.alloc_slot),
      .seq_alloc     (u_jobs.seq_alloc),
      .retired       (u_jobs.cpl_ok),
      .retire_ring   (u_jobs.rob_ring[u_jobs.retire_idx]),
      .retire_slot   (u_jobs.rob_slot[u_jobs.retire_idx]),
      .retire_seq    (u_jobs.rob_seq[u_jobs.retire_idx]),
      .cpl_data_valid(cpl_data_valid),
      .cpl_data      (cpl_data),
      .live          (u_jobs.rob_live)
  );

  // Every slot that the host may reuse has been fetched
  p_host_reuse :
  assert property (@(posedge clk) !rst_n || (((u_jobs.fetch_idx[0] - host_cons[0]) & ring_mask(
      ring_log2[0]
  )) <= ((ring_prod[0] - host_cons[0]) & ring_mask(
      ring_log2[0]
  ))) && (((u_jobs.fetch_idx[1] - host_cons[1]) & ring_mask(
      ring_log2[1]
  )) <= ((ring_prod[1] - host_cons[1]) & ring_mask(
      ring_log2[1]
  ))));

  // ==========================================================================
  // Inductive invariants
  // ==========================================================================
  // With these, every rule above follows by induction over one cycle. They
  // are immediate assertions over the job table, its completion unit and
  // the checker's record of fetched jobs.
  localparam int unsigned SLOT_SUM_W = RING_IDX_W + 2;

  // States of the completion unit, as bxb_regs_cpl numbers them
  localparam logic [1:0] CPL_IDLE = 2'd0;
  localparam logic [1:0] CPL_SEND = 2'd1;
  localparam logic [1:0] CPL_WAIT = 2'd2;

  typedef logic [SLOT_SUM_W-1:0] span_t;

  logic [SEQ_W-1:0] completed;
  logic [SEQ_W-1:0] open_jobs;
  logic [JOBS-1:0] open_mask;
  logic [JOBS-1:0] job_ring;
  ring_idx_t job_slot[JOBS];
  ring_idx_t next_done[RINGS];
  span_t ring_jobs[RINGS];
  span_t jobs_before[JOBS];
  logic [1:0] cpl_state;
  cpl_t cpl_record;

  assign completed  = u_jobs_checker.completed;
  assign open_jobs  = u_jobs_checker.open_jobs;
  assign open_mask  = u_jobs_checker.open_mask;
  assign job_ring   = u_jobs_checker.job_ring;
  assign job_slot   = u_jobs_checker.job_slot;
  assign next_done  = u_jobs_checker.next_done;
  assign cpl_state  = u_jobs.u_cpl.cpl_state;
  assign cpl_record = cpl_t'(cpl_data.data);

  // Open jobs per ring, and for each entry the open jobs of its ring ahead of it
  always_comb begin
    idx_t entry;
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_jobs[ring] = '0;
    end
    for (int slot = 0; slot < JOBS; slot++) begin
      jobs_before[slot] = '0;
    end
    for (int age = 0; age < JOBS; age++) begin
      entry = idx_t'(completed + SEQ_W'(age));
      if (SEQ_W'(age) < open_jobs) begin
        jobs_before[entry]         = ring_jobs[job_ring[entry]];
        ring_jobs[job_ring[entry]] = ring_jobs[job_ring[entry]] + 1'b1;
      end
    end
  end

  // Sequence numbers, entries and records
  always_comb begin
    if (rst_n) begin
      h_counts :
      assert ((u_jobs.seq_alloc == u_jobs_checker.fetched) && (u_jobs.seq_retire == completed)
              && (open_jobs <= SEQ_W'(JOBS)));

      h_live : assert (u_jobs.rob_live == open_mask);
    end
  end

  for (genvar entry = 0; entry < JOBS; entry++) begin : g_entry_inv
    always_comb begin
      if (rst_n && open_mask[entry]) begin
        h_entry :
        assert ((u_jobs.rob_ring[entry] == job_ring[entry])
                && (u_jobs.rob_slot[entry] == job_slot[entry])
                && (idx_t'(u_jobs.rob_seq[entry]) == idx_t'(entry))
                && (u_jobs.rob_seq[entry] - completed < open_jobs)
                && (job_slot[entry]
                    == ((next_done[job_ring[entry]] + RING_IDX_W'(jobs_before[entry]))
                        & ring_mask(
            ring_log2[job_ring[entry]]
        ))));
      end
    end
  end

  // Ring pointers: consumer, fetch and producer in that order from the
  // host's consumer copy, with the open jobs between consumer and fetch
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_inv
    span_t to_cons;
    span_t to_fetch;
    span_t to_prod;
    ring_idx_t mask;

    assign mask     = ring_mask(ring_log2[ring]);
    assign to_cons  = span_t'((ring_cons[ring] - host_cons[ring]) & mask);
    assign to_fetch = span_t'((u_jobs.fetch_idx[ring] - host_cons[ring]) & mask);
    assign to_prod  = span_t'((ring_prod[ring] - host_cons[ring]) & mask);

    always_comb begin
      if (rst_n) begin
        h_masked :
        assert (((ring_prod[ring] & ~mask) == '0) && ((host_cons[ring] & ~mask) == '0)
                && ((ring_cons[ring] & ~mask) == '0) && ((u_jobs.fetch_idx[ring] & ~mask) == '0)
                && ((next_done[ring] & ~mask) == '0));

        h_cons : assert (ring_cons[ring] == next_done[ring]);

        h_order : assert ((to_fetch == to_cons + ring_jobs[ring]) && (to_fetch <= to_prod));
      end
    end
  end

  // Completion unit: a record in progress belongs to the oldest open job
  always_comb begin
    if (rst_n) begin
      if (cpl_state == CPL_IDLE) begin
        h_cpl_idle : assert (!cpl_cmd_valid && !cpl_data_valid && !writes_open);
      end else begin
        h_cpl_busy :
        assert ((open_jobs != '0) && !u_jobs.global_err
                && (cpl_record.ring == 8'(job_ring[idx_t'(completed)]))
                && (cpl_record.slot == 16'(job_slot[idx_t'(completed)]))
                && (cpl_record.seq == 16'(completed)));
      end

      if (cpl_state == CPL_SEND) begin
        h_cpl_send : assert (cpl_cmd_valid ? !writes_open : (writes_open && cpl_data_valid));
      end

      if (cpl_state == CPL_WAIT) begin
        h_cpl_wait : assert (!cpl_cmd_valid && !cpl_data_valid && writes_open);
      end

      h_cpl_state :
      assert ((cpl_state == CPL_IDLE) || (cpl_state == CPL_SEND) || (cpl_state == CPL_WAIT));
    end
  end

endmodule
