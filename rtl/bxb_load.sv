// ============================================================================
// bxb_load.sv : load stage control, abort and result merge
// ============================================================================

module bxb_load
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG          = CFG_DEFAULT,
    parameter  int unsigned RESULT_PORTS = 2,
    parameter  type         job_t        = bxb_pkg::job_t,
    parameter  type         result_t     = bxb_pkg::result_t,
    localparam int unsigned JOBS         = CFG.jobs_max,
    localparam int unsigned IDX_W        = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the dispatcher
    input  logic             job_valid,
    output logic             job_ready,
    input  job_t             job,
    input  logic             abort_valid,
    input  logic [SEQ_W-1:0] abort_seq,

    // Results to the dispatcher, decoder on port 0 and load stage on port 1
    output logic    [RESULT_PORTS-1:0] result_valid,
    output result_t                    result      [RESULT_PORTS],

    // Rate matcher job and outcomes
    output logic             rm_job_valid,
    input  logic             rm_job_ready,
    output job_t             rm_job,
    output logic             rm_job_abort,
    input  logic             rm_done_valid,
    output logic             rm_done_ready,
    input  logic [SEQ_W-1:0] rm_done_seq,
    input  logic             rm_done_read_err,
    input  logic             rm_done_aborted,
    input  logic             rm_soft_valid,
    output logic             rm_soft_ready,
    // Jobs in flight never share an entry, so the entry bits name the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SEQ_W-1:0] rm_soft_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             rm_soft_written_full,
    input  logic             rm_soft_write_err,

    // Intrinsic unit and symbol gate
    output mode_t                intr_mode,
    input  logic                 intr_idle,
    input  logic                 sym_valid,
    input  logic                 sym_ready,
    // Index of the assertions only
    input  logic  [SYMIDX_W-1:0] sym_index,
    output logic                 sym_open,

    // Decoder
    input  logic                 load_free,
    input  logic                 load_free_idle,
    input  logic    [SYMIDX_W:0] load_limit,
    output logic                 load_claim,
    output logic                 load_release,
    output logic                 load_done,
    output logic                 dec_job_valid,
    input  logic                 dec_job_ready,
    output job_t                 dec_job,
    output logic                 dec_abort_valid,
    output logic    [ SEQ_W-1:0] dec_abort_seq,
    input  logic                 dec_result_valid,
    output logic                 dec_result_ready,
    input  result_t              dec_result
);

  localparam int unsigned PORT_DEC = 0;
  localparam int unsigned PORT_LOAD = 1;

  typedef logic [IDX_W-1:0] idx_t;

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_RUN,
    LD_FLUSH,
    LD_REPORT,
    LD_HANDOFF
  } load_state_e;

  load_state_e             state;
  job_t                    held;
  logic                    held_aborted;
  logic                    held_read_err;
  logic                    abort_hit;
  logic                    offer_hit;
  logic                    offer_aborted;
  logic                    take;
  logic                    flush_done;
  logic                    load_failed;
  logic                    reissue_valid;
  logic        [SEQ_W-1:0] reissue_seq;

  // ==========================================================================
  // Job intake
  // ==========================================================================
  // A job starts only on a free load half with the intrinsic pipeline empty,
  // so the beats of the last job never mix with those of the next.
  // A job with HARQ_OUT also waits until no readout trails on that half,
  // because its soft output bursts could otherwise hold the W channel while
  // their data waits on the readout.
  logic                    start_ok;
  logic                    half_ok;

  assign half_ok       = job.flags.harq_out ? load_free_idle : load_free;
  assign start_ok      = (state == LD_IDLE) && half_ok && intr_idle;
  assign rm_job_valid  = job_valid && start_ok;
  assign job_ready     = rm_job_ready && start_ok;
  assign rm_job        = job;
  assign take          = job_valid && job_ready;

  // ==========================================================================
  // Stage control
  // ==========================================================================
  assign abort_hit     = abort_valid && (abort_seq == held.seq) && (state != LD_IDLE);
  assign offer_hit     = abort_valid && job_valid && (abort_seq == job.seq);
  assign rm_job_abort  = held_aborted;
  assign rm_done_ready = (state == LD_RUN);
  assign flush_done    = (state == LD_FLUSH) && intr_idle;
  assign load_failed   = held_aborted || abort_hit || held_read_err;

  assign dec_job_valid = (state == LD_HANDOFF);
  assign dec_job       = held;

  always_comb begin
    intr_mode        = '0;
    intr_mode.field  = held.info.field;
    intr_mode.nm     = held.nm;
    intr_mode.offset = held.offset;
    intr_mode.minmax = held.minmax;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= LD_IDLE;
      held          <= '0;
      held_aborted  <= 1'b0;
      held_read_err <= 1'b0;
      offer_aborted <= 1'b0;
      load_claim    <= 1'b0;
      load_release  <= 1'b0;
      load_done     <= 1'b0;
      reissue_valid <= 1'b0;
      reissue_seq   <= '0;
    end else begin
      load_claim    <= take;
      load_release  <= 1'b0;
      load_done     <= 1'b0;
      reissue_valid <= 1'b0;
      if (abort_hit) begin
        held_aborted <= 1'b1;
      end

      // The dispatcher sends the abort of an offered job before the take,
      // and the job then starts the rate matcher aborted, so no read is issued.
      if (take) begin
        offer_aborted <= 1'b0;
      end else if (offer_hit) begin
        offer_aborted <= 1'b1;
      end

      unique case (state)
        LD_IDLE: begin
          if (take) begin
            held          <= job;
            held_aborted  <= offer_aborted || offer_hit;
            held_read_err <= 1'b0;
            state         <= LD_RUN;
          end
        end
        LD_RUN: begin
          if (rm_done_valid) begin
            held_read_err <= rm_done_read_err;
            if (rm_done_aborted) begin
              held_aborted <= 1'b1;
            end
            state <= LD_FLUSH;
          end
        end
        LD_FLUSH: begin
          if (flush_done) begin
            if (load_failed) begin
              load_release <= 1'b1;
              state        <= LD_REPORT;
            end else begin
              load_done <= 1'b1;
              state     <= LD_HANDOFF;
            end
          end
        end
        LD_REPORT: begin
          if (result_valid[PORT_LOAD]) begin
            state <= LD_IDLE;
          end
        end
        default: begin
          // A loaded job aborted before the decoder took it still starts its
          // frame, because the load half is full, and the abort follows one
          // cycle later when the frame is running.
          if (dec_job_ready) begin
            if (held_aborted || abort_hit) begin
              reissue_valid <= 1'b1;
              reissue_seq   <= held.seq;
            end
            state <= LD_IDLE;
          end
        end
      endcase
    end
  end

  // Only the running frame can take the reissued abort in that cycle, so a
  // dispatcher abort in the same cycle cannot be meant for the decoder.
  assign dec_abort_valid = reissue_valid || abort_valid;
  assign dec_abort_seq   = reissue_valid ? reissue_seq : abort_seq;

  // ==========================================================================
  // Symbol gate
  // ==========================================================================
  // Symbol n enters the load half only below the limit, which trails the
  // readout of that half. Both compare inputs are registered. An offer
  // already shown stays open, so a limit that dips for a cycle cannot
  // withdraw it.
  logic [SYMIDX_W:0] sym_passed;
  logic [SYMIDX_W:0] limit_q;
  logic              sym_shown;
  logic              sym_pass;

  assign sym_open = sym_shown || (sym_passed < limit_q);
  assign sym_pass = sym_valid && sym_ready && sym_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_passed <= '0;
      limit_q    <= '0;
      sym_shown  <= 1'b0;
    end else begin
      limit_q   <= load_limit;
      sym_shown <= sym_valid && sym_open && !sym_ready;
      if (take) begin
        sym_passed <= '0;
      end else if (sym_pass) begin
        sym_passed <= sym_passed + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Soft output outcomes, one entry per job in flight
  // ==========================================================================
  logic [JOBS-1:0] soft_known;
  logic [JOBS-1:0] soft_full;
  logic [JOBS-1:0] soft_err;
  idx_t            soft_idx;
  idx_t            dec_idx;
  idx_t            held_idx;

  assign rm_soft_ready = 1'b1;
  assign soft_idx      = idx_t'(rm_soft_seq);
  assign dec_idx       = idx_t'(dec_result.seq);
  assign held_idx      = idx_t'(held.seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_known <= '0;
      soft_full  <= '0;
      soft_err   <= '0;
    end else begin
      if (result_valid[PORT_DEC]) begin
        soft_known[dec_idx] <= 1'b0;
      end
      if (result_valid[PORT_LOAD]) begin
        soft_known[held_idx] <= 1'b0;
      end
      if (rm_soft_valid) begin
        soft_known[soft_idx] <= 1'b1;
        soft_full[soft_idx]  <= rm_soft_written_full;
        soft_err[soft_idx]   <= rm_soft_write_err;
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  // A result waits for the soft output outcome of its job, so every data
  // write of the job has its response before the record is written.
  assign dec_result_ready = soft_known[dec_idx];

  always_comb begin
    result_valid = '0;
    for (int unsigned port = 0; port < RESULT_PORTS; port++) begin
      result[port] = '0;
    end

    result_valid[PORT_DEC]        = dec_result_valid && soft_known[dec_idx];
    result[PORT_DEC]              = dec_result;
    result[PORT_DEC].soft_written = soft_full[dec_idx];
    if ((dec_result.status != ST_ABORTED) && soft_err[dec_idx]) begin
      result[PORT_DEC].status = ST_BUS_ERR;
    end

    result_valid[PORT_LOAD]        = (state == LD_REPORT) && soft_known[held_idx];
    result[PORT_LOAD].seq          = held.seq;
    result[PORT_LOAD].status       = held_aborted ? ST_ABORTED : ST_BUS_ERR;
    result[PORT_LOAD].iters        = '0;
    result[PORT_LOAD].crc_ok       = 1'b0;
    result[PORT_LOAD].soft_written = soft_full[held_idx];
  end

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (RESULT_PORTS != 2) begin : g_bad_ports
    $fatal(1, "bxb_load: the decoder and the load stage need one result port each");
  end

  if (JOBS != (1 << IDX_W)) begin : g_bad_jobs
    $fatal(1, "bxb_load: jobs in flight must be a power of two");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_done_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rm_done_valid |-> (state == LD_RUN) && (rm_done_seq == held.seq))
  else $error("bxb_load: load outcome for a job not in the stage");

  a_soft_free :
  assert property (@(posedge clk) disable iff (!rst_n) rm_soft_valid |-> !soft_known[soft_idx])
  else $error("bxb_load: second soft outcome for one job");

  a_result_seqs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (result_valid[PORT_DEC] && result_valid[PORT_LOAD]) |-> (dec_idx != held_idx))
  else $error("bxb_load: two results for one job entry");

  a_offer_abort_kept :
  assert property (@(posedge clk) disable iff (!rst_n) offer_aborted |-> job_valid)
  else $error("bxb_load: aborted job withdrawn before it was taken");

  a_offer_abort_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (take && (offer_aborted || offer_hit)) |=> ((state == LD_RUN) && rm_job_abort))
  else $error("bxb_load: job aborted before its load started the rate matcher without the abort");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> (load_free && (!job.flags.harq_out || load_free_idle)))
  else $error("bxb_load: job taken into a load half that is not free");

  a_sym_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sym_pass |-> ((state == LD_RUN) || (state == LD_FLUSH)))
  else $error("bxb_load: symbol passed with no load in the stage");

  // The gate counts passed symbols, which holds only for a rate matcher that
  // sends the symbols of a codeword in order
  a_sym_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sym_pass |-> (sym_passed == (SYMIDX_W + 1)'(sym_index)))
  else $error("bxb_load: symbol passed out of codeword order");

  a_claim_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_release && (load_claim || load_done)))
  else $error("bxb_load: load half claimed or filled in the cycle it is released");

  a_dec_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (dec_job_valid && !dec_job_ready) |=> (dec_job_valid && $stable(
      dec_job
  )))
  else $error("bxb_load: decoder job changed while waiting");

  a_dec_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (dec_result_valid && !dec_result_ready) |=> dec_result_valid)
  else $error("bxb_load: decoder result dropped before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
