// ============================================================================
// bxb_regs_cpl.sv : in-order completion record writer
// ============================================================================

module bxb_regs_cpl
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter type dma_cmd_t   = bxb_pkg::dma_cmd_t,
    parameter type dma_wdata_t = bxb_pkg::dma_wdata_t,
    parameter type dma_wrsp_t  = bxb_pkg::dma_wrsp_t
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input ring_log2_t             ring_log2 [RINGS],
    input logic       [RINGS-1:0] ring_clear,
    input logic       [     63:0] cq_base,
    input ring_log2_t             cq_log2,
    input ring_idx_t              cq_cons,
    input logic                   cq_clear,

    // Oldest job, selected by seq_retire
    output logic      [ SEQ_W-1:0] seq_retire,
    input  logic                   retire_ready,
    input  logic                   retire_ring,
    input  ring_idx_t              retire_slot,
    input  logic      [ SEQ_W-1:0] retire_seq,
    input  logic      [      31:0] retire_tag,
    input  status_e                retire_status,
    input  logic      [ITER_W-1:0] retire_iters,
    input  logic                   retire_crc_en,
    input  logic                   retire_crc_ok,
    input  logic                   retire_soft_full,
    output logic                   retired,

    // Status
    output ring_idx_t ring_cons      [RINGS],
    output ring_idx_t cq_prod,
    output logic      cq_full,
    output logic      global_err,
    output logic      cpl_event,
    output status_e   cpl_status,
    output logic      cpl_error_event,

    // Completion record writes
    output logic       cpl_cmd_valid,
    input  logic       cpl_cmd_ready,
    output dma_cmd_t   cpl_cmd,
    output logic       cpl_data_valid,
    input  logic       cpl_data_ready,
    output dma_wdata_t cpl_data,
    input  logic       cpl_rsp_valid,
    output logic       cpl_rsp_ready,
    input  dma_wrsp_t  cpl_rsp
);

  typedef enum logic [1:0] {
    CPL_IDLE,
    CPL_SEND,
    CPL_WAIT
  } cpl_state_e;

  cpl_state_e cpl_state;
  logic       retire_go;
  logic       cq_phase;
  ring_idx_t  cq_mask;
  cpl_t       record;

  assign cq_mask = ring_mask(cq_log2);
  assign cq_full = (((cq_prod + 1'b1) & cq_mask) == cq_cons);
  assign retire_go = (cpl_state == CPL_IDLE) && !global_err && !cq_full && retire_ready;
  assign cpl_rsp_ready = 1'b1;
  assign retired = cpl_rsp_valid && (cpl_state == CPL_WAIT) && !cpl_rsp.err;

  // ==========================================================================
  // Record
  // ==========================================================================
  always_comb begin
    record = '0;
    record.tag = retire_tag;
    record.status = 8'(retire_status);
    record.iterations = 8'(retire_iters);
    record.crc_checked   = retire_crc_en
                        && ((retire_status == ST_OK)
                         || (retire_status == ST_DECODE_FAIL)
                         || (retire_status == ST_CRC_FAIL));
    record.crc_ok = record.crc_checked && retire_crc_ok;
    record.soft_out_full = retire_soft_full;
    record.ring = 8'(retire_ring);
    record.slot = 16'(retire_slot);
    record.seq = 16'(retire_seq);
    record.phase = cq_phase;
  end

  // ==========================================================================
  // Write and pointers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_state       <= CPL_IDLE;
      cpl_cmd_valid   <= 1'b0;
      cpl_cmd         <= '0;
      cpl_data_valid  <= 1'b0;
      cpl_data        <= '0;
      cq_prod         <= '0;
      cq_phase        <= 1'b1;
      global_err      <= 1'b0;
      seq_retire      <= '0;
      cpl_event       <= 1'b0;
      cpl_status      <= ST_OK;
      cpl_error_event <= 1'b0;
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_cons[ring] <= '0;
      end
    end else begin
      cpl_event       <= retired;
      cpl_error_event <= 1'b0;
      if (cpl_cmd_ready) begin
        cpl_cmd_valid <= 1'b0;
      end
      if (cpl_data_ready) begin
        cpl_data_valid <= 1'b0;
      end

      case (cpl_state)
        CPL_IDLE: begin
          if (retire_go) begin
            cpl_cmd_valid  <= 1'b1;
            cpl_cmd.addr   <= cq_base + {52'd0, cq_prod, 4'd0};
            cpl_cmd.beats  <= DMA_BEATS_W'(1);
            cpl_data_valid <= 1'b1;
            cpl_data.data  <= record;
            cpl_data.last  <= 1'b1;
            cpl_status     <= retire_status;
            cpl_state      <= CPL_SEND;
          end
        end

        CPL_SEND: begin
          if ((!cpl_cmd_valid || cpl_cmd_ready) && (!cpl_data_valid || cpl_data_ready)) begin
            cpl_state <= CPL_WAIT;
          end
        end

        CPL_WAIT: begin
          if (cpl_rsp_valid) begin
            cpl_state <= CPL_IDLE;
            if (cpl_rsp.err) begin
              global_err      <= 1'b1;
              cpl_error_event <= 1'b1;
            end else begin
              seq_retire <= seq_retire + 1'b1;
              cq_prod    <= (cq_prod + 1'b1) & cq_mask;
              if (((cq_prod + 1'b1) & cq_mask) == '0) begin
                cq_phase <= !cq_phase;
              end
              ring_cons[retire_ring] <= (ring_cons[retire_ring] + 1'b1) & ring_mask(
                  ring_log2[retire_ring]
              );
            end
          end
        end

        default: cpl_state <= CPL_IDLE;
      endcase

      if (cq_clear) begin
        cq_prod  <= '0;
        cq_phase <= 1'b1;
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          ring_cons[ring] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_cpl_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cpl_cmd_valid && !cpl_cmd_ready) |=> (cpl_cmd_valid && $stable(
      cpl_cmd
  )))
  else $error("bxb_regs_cpl: record write changed while waiting");

  a_cpl_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_rsp_valid |-> (cpl_state == CPL_WAIT))
  else $error("bxb_regs_cpl: write response without a record");

  a_in_order_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retired |-> (retire_seq == seq_retire))
  else $error("bxb_regs_cpl: retirement out of order");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
