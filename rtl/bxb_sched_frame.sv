// ============================================================================
// bxb_sched_frame.sv : frame control, halves, stopping and drain
// ============================================================================

module bxb_sched_frame
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter cfg_t CFG   = CFG_DEFAULT,
    parameter type  job_t = bxb_pkg::job_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Jobs and the load half
    input  logic                    job_valid,
    output logic                    job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Buffer addresses and rate ranges belong to the load path
    input  job_t                    job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    load_claim,
    input  logic                    load_release,
    input  logic                    load_done,
    output logic                    load_free,
    output logic                    load_free_idle,
    output logic       [SYMIDX_W:0] load_limit,
    input  logic                    abort_valid,
    input  logic       [ SEQ_W-1:0] abort_seq,
    // Frame settings and halves
    output frame_cfg_t              cfg,
    output logic                    half,
    output logic                    frame_start,
    output logic                    frame_clear,
    output logic                    run,
    output logic                    stop,
    // Code table sweep
    output logic                    table_start,
    output logic       [CODE_W-1:0] table_code,
    output logic                    table_slot,
    input  logic                    table_done,
    // Progress
    input  logic                    issue,
    input  logic                    group_done,
    input  logic                    zero_valid,
    input  logic                    zero_all,
    input  logic                    zero_wait,
    input  logic                    synd_busy,
    input  logic                    tracker_empty,
    // Soft pass
    output logic                    soft_start,
    output logic                    soft_abort,
    input  logic                    soft_done,
    // Output stage
    output logic                    rec_valid,
    input  logic                    rec_ready,
    output frame_rec_t              rec,
    input  logic       [       1:0] out_half_busy,
    input  logic                    readout_end,
    input  logic                    sym_active,
    input  logic                    sym_half,
    input  logic       [SYMIDX_W:0] sym_pos
);

  // Groups in flight, one per CNP credit and up to two more whose credit is
  // back before their write slot has passed
  localparam int unsigned WRITE_GROUPS = 2;
  localparam int unsigned FLIGHT_MAX = CNP_CHECKS + WRITE_GROUPS;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_MAX + 1);

  typedef enum logic [2:0] {
    FR_IDLE,
    FR_SWEEP,
    FR_RUN,
    FR_DRAIN,
    FR_SOFT,
    FR_DONE
  } frame_state_e;

  typedef enum logic [1:0] {
    LOAD_NONE,
    LOAD_LOADING,
    LOAD_FULL
  } load_owner_e;

  frame_state_e                  state;
  load_owner_e                   load_owner        [2];
  logic         [           1:0] readout_busy;
  logic         [           1:0] readout_busy_next;
  logic                          start;
  logic                          load_half;
  logic         [    ITER_W-1:0] iters_done;
  logic         [  FLIGHT_W-1:0] in_flight;
  logic         [     SEQ_W-1:0] seq;
  logic         [AXI_ADDR_W-1:0] dec_addr;
  logic                          crc_check;
  logic                          sym_out;
  logic         [      NM_W-1:0] sym_k;
  logic         [AXI_ADDR_W-1:0] sym_addr;
  logic                          success;
  logic                          aborted;
  logic                          abort_match;
  logic                          abort_hit;
  logic                          soft_abort_hit;
  logic                          drain_abort_hit;
  logic                          soft_end;
  logic                          soft_kept;
  logic                          last_test;
  logic                          drained;

  // ==========================================================================
  // Frame start
  // ==========================================================================
  // The new decode half must be loaded in full and no longer read out, and
  // the output stage must be done with the decisions of two frames back that
  // live in the same half.
  assign load_half = !half;
  assign start = (state == FR_IDLE) && job_valid && (load_owner[load_half] == LOAD_FULL) &&
                 !readout_busy[load_half] && !out_half_busy[load_half];
  assign job_ready = start;

  assign abort_match = abort_valid && (abort_seq == seq);
  assign last_test = zero_valid && (iters_done + 1'b1 == cfg.iters);
  assign abort_hit = abort_match && (state == FR_SWEEP || state == FR_RUN) && !stop;
  assign drained = (in_flight == '0) && !zero_wait && !synd_busy;

  assign run = (state == FR_RUN) || (state == FR_DRAIN);
  assign table_start = start;
  assign table_code = job.code;
  assign table_slot = job.slot;

  // ==========================================================================
  // Soft pass
  // ==========================================================================
  // An abort in the cycle of soft_done is not sent to the soft unit, which is
  // already idle, but it still lands in the record. The aborted bit and the
  // readout claim below come from the same decision, so the half is never
  // left marked for a readout that will not run.
  // A frame with symbol output still takes an abort between its stop and
  // its soft pass, because its output has not been formed yet.
  assign drain_abort_hit = abort_match && (state == FR_DRAIN) && sym_out && !aborted;
  assign soft_start = (state == FR_DRAIN) && drained && sym_out && !aborted && !drain_abort_hit;
  assign soft_abort_hit = abort_match && (state == FR_SOFT) && !aborted;
  assign soft_abort = soft_abort_hit && !soft_done;
  assign soft_end = (state == FR_SOFT) && soft_done;
  assign soft_kept = soft_end && !aborted && !soft_abort_hit;

  // ==========================================================================
  // Half owners
  // ==========================================================================
  // Each flag has its own writers, so a claim or release of the load half and
  // the end of a readout on that half in one cycle both take effect.
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      readout_busy_next[h] = readout_busy[h];
      if (readout_end && (sym_half == 1'(h))) begin
        readout_busy_next[h] = 1'b0;
      end
      if (soft_kept && (half == 1'(h))) begin
        readout_busy_next[h] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_owner[0] <= LOAD_NONE;
      load_owner[1] <= LOAD_NONE;
      readout_busy  <= '0;
    end else begin
      readout_busy <= readout_busy_next;
      for (int unsigned h = 0; h < 2; h++) begin
        if (load_half == 1'(h)) begin
          case (load_owner[h])
            LOAD_NONE: begin
              if (load_claim) begin
                load_owner[h] <= LOAD_LOADING;
              end
            end
            LOAD_LOADING: begin
              if (load_release) begin
                load_owner[h] <= LOAD_NONE;
              end else if (load_done) begin
                load_owner[h] <= LOAD_FULL;
              end
            end
            default: begin
              if (start) begin
                load_owner[h] <= LOAD_NONE;
              end
            end
          endcase
        end
      end
    end
  end

  assign load_free      = (load_owner[load_half] == LOAD_NONE);
  assign load_free_idle = load_free && !readout_busy[load_half];

  // The limit is registered from the owner flags of the next cycle, so it
  // follows the half flip of a frame start at once. The readout position it
  // takes may lag by a cycle, which only holds the load back.
  logic next_half;

  assign next_half = start ? !half : half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_limit <= '1;
    end else if (!readout_busy_next[!next_half]) begin
      load_limit <= '1;
    end else if (sym_active && (sym_half == !next_half)) begin
      load_limit <= sym_pos;
    end else begin
      load_limit <= '0;
    end
  end

  // ==========================================================================
  // Frame sequence
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= FR_IDLE;
      half        <= 1'b0;
      frame_start <= 1'b0;
      frame_clear <= 1'b0;
      cfg         <= '0;
      seq         <= '0;
      dec_addr    <= '0;
      crc_check   <= 1'b0;
      sym_out     <= 1'b0;
      sym_k       <= '0;
      sym_addr    <= '0;
      iters_done  <= '0;
      in_flight   <= '0;
      stop        <= 1'b0;
      success     <= 1'b0;
      aborted     <= 1'b0;
    end else begin
      frame_start <= start;
      frame_clear <= start;

      in_flight   <= in_flight + FLIGHT_W'(issue) - FLIGHT_W'(group_done);

      if (zero_valid) begin
        iters_done <= iters_done + 1'b1;
      end

      case (state)
        FR_IDLE: begin
          if (start) begin
            half           <= !half;
            cfg.field      <= job.info.field;
            cfg.zsel       <= job.info.zsel;
            cfg.nm         <= job.nm;
            cfg.offset     <= job.offset;
            cfg.minmax     <= job.minmax;
            cfg.mb         <= job.info.mb;
            cfg.nb         <= job.info.nb;
            cfg.iters      <= job.iters;
            cfg.early_stop <= job.flags.early_stop;
            seq            <= job.seq;
            dec_addr       <= job.dec_addr;
            crc_check      <= job.flags.crc_check;
            sym_out        <= job.flags.sym_out;
            sym_k          <= job.sym_k;
            sym_addr       <= job.sym_addr;
            iters_done     <= '0;
            stop           <= 1'b0;
            success        <= 1'b0;
            aborted        <= 1'b0;
            state          <= FR_SWEEP;
          end
        end
        FR_SWEEP: begin
          if (abort_hit) begin
            stop    <= 1'b1;
            aborted <= 1'b1;
          end
          if (table_done) begin
            state <= FR_RUN;
          end
        end
        FR_RUN: begin
          if (abort_hit) begin
            stop    <= 1'b1;
            aborted <= 1'b1;
            state   <= FR_DRAIN;
          end else if (zero_valid && (last_test || (zero_all && cfg.early_stop))) begin
            stop    <= 1'b1;
            success <= zero_all;
            state   <= FR_DRAIN;
          end else if (stop) begin
            state <= FR_DRAIN;
          end
        end
        FR_DRAIN: begin
          if (drain_abort_hit) begin
            aborted <= 1'b1;
          end
          if (soft_start) begin
            state <= FR_SOFT;
          end else if (drained) begin
            state <= FR_DONE;
          end
        end
        FR_SOFT: begin
          if (soft_abort_hit) begin
            aborted <= 1'b1;
          end
          if (soft_end) begin
            state <= FR_DONE;
          end
        end
        default: begin
          if (rec_ready) begin
            state <= FR_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Record for the output stage
  // ==========================================================================
  assign rec_valid = (state == FR_DONE);

  always_comb begin
    rec           = '0;
    rec.seq       = seq;
    rec.dec_addr  = dec_addr;
    rec.crc_check = crc_check;
    rec.field     = cfg.field;
    rec.zsel      = cfg.zsel;
    rec.mb        = cfg.mb;
    rec.nb        = cfg.nb;
    rec.half      = half;
    rec.iters     = iters_done;
    rec.success   = success;
    rec.aborted   = aborted;
    rec.sym_out   = sym_out;
    rec.sym_k     = sym_k;
    rec.sym_addr  = sym_addr;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Load owner and limit of the cycle before
  logic              was_loading;
  logic [SYMIDX_W:0] limit_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_loading <= 1'b0;
      limit_last  <= '1;
    end else begin
      was_loading <= (load_owner[load_half] == LOAD_LOADING);
      limit_last  <= load_limit;
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        job_valid,
        load_claim,
        load_release,
        load_done,
        abort_valid,
        rec_ready,
        soft_done,
        readout_end,
        sym_active
      }
  ))
  else $error("bxb_sched_frame: unknown control");

  a_job_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (job.iters != '0 && 32'(job.iters) <= CFG.iter_max && 32'(job.nm) <= CFG.nm_max))
  else $error("bxb_sched_frame: job outside the build limits");

  // Load half owner
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_claim |-> (load_owner[load_half] == LOAD_NONE))
  else $error("bxb_sched_frame: load half claimed while owned");

  a_done_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_done |-> (load_owner[load_half] == LOAD_LOADING && !load_release))
  else $error("bxb_sched_frame: load done without a load in progress");

  a_release_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_release |-> (load_owner[load_half] == LOAD_LOADING))
  else $error("bxb_sched_frame: load released without a load in progress");

  a_owner_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_owner[0] inside {LOAD_NONE, LOAD_LOADING, LOAD_FULL}) &&
      (load_owner[1] inside {LOAD_NONE, LOAD_LOADING, LOAD_FULL}))
  else $error("bxb_sched_frame: load owner out of range");

  // The decode half has no load, and a load half is never read out by the
  // decoder
  a_decode_half_unloaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state != FR_IDLE) |-> (load_owner[half] == LOAD_NONE))
  else $error("bxb_sched_frame: decode half owned by a load");

  // Readout owner
  a_start_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (!readout_busy[load_half] && load_owner[load_half] == LOAD_FULL))
  else $error("bxb_sched_frame: frame started on a half not loaded or still read out");

  a_readout_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (readout_end || sym_active) |-> readout_busy[sym_half])
  else $error("bxb_sched_frame: readout of a half without a readout claim");

  a_readout_set_once :
  assert property (@(posedge clk) disable iff (!rst_n) soft_kept |-> !readout_busy[half])
  else $error("bxb_sched_frame: readout claimed twice on one half");

  a_readout_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_valid && rec_ready) |-> (readout_busy[half] == (rec.sym_out && !rec.aborted)))
  else $error("bxb_sched_frame: record and readout claim disagree");

  // The limit is registered, so it may trail the readout position by a cycle
  // and still hold the value of the cycle before readout_end
  a_limit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      readout_busy[load_half] |-> (load_limit == '0) ||
      (sym_active && sym_half == load_half && load_limit <= sym_pos) ||
      (readout_end && sym_half == load_half))
  else $error("bxb_sched_frame: load limit past the readout of its half");

  // The load trails a readout that only moves forward, so the limit of a
  // load in progress never falls
  a_limit_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
      (was_loading && load_owner[load_half] == LOAD_LOADING) |-> (load_limit >= limit_last))
  else $error("bxb_sched_frame: load limit fell during a load");

  // Soft pass
  a_soft_done_in_soft :
  assert property (@(posedge clk) disable iff (!rst_n) soft_done |-> (state == FR_SOFT))
  else $error("bxb_sched_frame: soft pass done outside the soft state");

  a_soft_start_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) soft_start |-> (sym_out && !aborted))
  else $error("bxb_sched_frame: soft pass started for a frame without symbol output");

  a_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (tracker_empty && in_flight == '0 && !zero_wait && !synd_busy))
  else $error("bxb_sched_frame: frame started with groups of the last one in flight");

  a_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(group_done && !issue && in_flight == '0) && (32'(in_flight) <= FLIGHT_MAX))
  else $error("bxb_sched_frame: group count out of range");

  a_issue_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (state == FR_RUN && !stop))
  else $error("bxb_sched_frame: group issued outside a running frame");

  a_zero_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) zero_valid |-> run)
  else $error("bxb_sched_frame: zero test outside a frame");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
