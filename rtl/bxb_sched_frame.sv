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
    input  logic                    load_done,
    output logic                    load_free,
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
    // Output stage
    output logic                    rec_valid,
    input  logic                    rec_ready,
    output frame_rec_t              rec,
    input  logic       [       1:0] out_half_busy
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
    FR_DONE
  } frame_state_e;

  frame_state_e                  state;
  logic                          load_full;
  logic                          start;
  logic         [    ITER_W-1:0] iters_done;
  logic         [  FLIGHT_W-1:0] in_flight;
  logic         [     SEQ_W-1:0] seq;
  logic         [AXI_ADDR_W-1:0] dec_addr;
  logic                          crc_check;
  logic                          success;
  logic                          aborted;
  logic                          abort_hit;
  logic                          last_test;
  logic                          drained;

  // ==========================================================================
  // Frame start
  // ==========================================================================
  // The new decode half must not still feed the output stage, whose decisions
  // of two frames back live there.
  assign start = (state == FR_IDLE) && job_valid && load_full && !out_half_busy[!half];
  assign job_ready = start;
  assign load_free = !load_full;

  assign last_test = zero_valid && (iters_done + 1'b1 == cfg.iters);
  assign abort_hit = abort_valid && (abort_seq == seq) &&
                     (state == FR_SWEEP || state == FR_RUN) && !stop;
  assign drained = (in_flight == '0) && !zero_wait && !synd_busy;

  assign run = (state == FR_RUN) || (state == FR_DRAIN);
  assign table_start = start;
  assign table_code = job.code;
  assign table_slot = job.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= FR_IDLE;
      load_full   <= 1'b0;
      half        <= 1'b0;
      frame_start <= 1'b0;
      frame_clear <= 1'b0;
      cfg         <= '0;
      seq         <= '0;
      dec_addr    <= '0;
      crc_check   <= 1'b0;
      iters_done  <= '0;
      in_flight   <= '0;
      stop        <= 1'b0;
      success     <= 1'b0;
      aborted     <= 1'b0;
    end else begin
      frame_start <= start;
      frame_clear <= start;
      if (load_done) begin
        load_full <= 1'b1;
      end else if (start) begin
        load_full <= 1'b0;
      end

      in_flight <= in_flight + FLIGHT_W'(issue) - FLIGHT_W'(group_done);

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
          if (drained) begin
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
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_valid, load_done, abort_valid, rec_ready}
  ))
  else $error("bxb_sched_frame: unknown control");

  a_job_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (job.iters != '0 && 32'(job.iters) <= CFG.iter_max && 32'(job.nm) <= CFG.nm_max))
  else $error("bxb_sched_frame: job outside the build limits");

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> !load_full)
  else $error("bxb_sched_frame: load half completed twice");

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
