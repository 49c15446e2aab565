// ============================================================================
// bxb_sched_write.sv : CNP output acceptance and write slot control
// ============================================================================

module bxb_sched_write
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_DEFAULT,
    parameter  type         wr_req_t = bxb_sched_pkg::mem_wr_req_t,
    parameter  type         tag_t    = bxb_sched_pkg::dec_tag_t,
    localparam int unsigned LANES    = CFG.lanes,
    localparam int unsigned LANE_W   = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    squash,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit takes the settings it needs
    input  frame_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_info_t               row_table   [CFG.mb_max],
    // CNP output
    input  logic                    cnp_valid,
    output logic                    cnp_ready,
    input  logic       [PORT_W-1:0] cnp_port,
    input  tag_t                    cnp_tag,
    input  logic                    cnp_first,
    input  logic                    cnp_last,
    // Divide and shift in bxb_perm
    output logic                    div_valid,
    output sym_t                    div_h,
    output logic       [LANE_W-1:0] div_rot,
    // Write slot, aligned with the divided data
    output logic                    mem_wr_valid,
    output wr_req_t                 mem_wr_req  [     LANES],
    output logic                    clear_valid,
    output port_addr_t              clear_addr,
    output logic                    group_done,
    // Syndrome update of the same write
    output logic                    upd_valid,
    output port_addr_t              upd_addr,
    output logic       [ COL_W-1:0] upd_col,
    output logic       [       1:0] upd_dv,
    output logic                    upd_mark,
    // Zero test of the iteration just written
    input  logic                    zero_valid,
    output logic                    zero_wait
);

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================
  // W1 to W3, which meet the divide output
  localparam int unsigned WRITE_STAGES = 3;

  if (WRITE_STAGES != PERM_DIV_LATENCY) begin : g_bad_stages
    $error(
        "bxb_sched_write: %0d write stages, the divide takes %0d cycles",
        WRITE_STAGES,
        PERM_DIV_LATENCY
    );
  end

  // ==========================================================================
  // Row table
  // ==========================================================================
  // The CNP tag is read without its valid, so layer indices past the table
  // read its last row, which clamps them without logic on the index
  localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

  row_info_t rows[ROW_SLOTS];

  for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
    if (r < CFG.mb_max) begin : g_used
      assign rows[r] = row_table[r];
    end else begin : g_clamp
      assign rows[r] = row_table[CFG.mb_max-1];
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // The first write of an iteration waits for the zero test of the one
  // before, so that an early stop keeps the decisions of the stopping
  // iteration.
  logic                  accept;
  port_info_t            info0;
  logic       [DC_W-1:0] ports_done;
  logic                  group_end;
  logic                  iter_end;
  logic       [     1:0] tests;

  assign cnp_ready = !(zero_wait && cfg.early_stop);
  assign accept    = cnp_valid && cnp_ready;
  assign info0     = rows[cnp_tag.layer].port[cnp_port];
  assign group_end = cnp_last && (ports_done + 1'b1 == cnp_tag.dc);
  assign iter_end  = accept && group_end && cnp_tag.iter_last && !squash;

  assign div_valid = accept;
  assign div_h     = info0.h;
  assign div_rot   = LANE_W'(info0.shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_done <= '0;
      tests      <= '0;
    end else begin
      if (accept && cnp_last) begin
        ports_done <= group_end ? '0 : ports_done + 1'b1;
      end
      tests <= tests + 2'(iter_end) - 2'(zero_valid);
    end
  end

  // Without early stop the tests of short iterations can overlap
  assign zero_wait = (tests != '0);

  // ==========================================================================
  // Write pipeline
  // ==========================================================================
  // W1 holds the port fields, W2 the placement and W3 the bank requests,
  // which meet the data from the divide three cycles after acceptance.
  typedef struct packed {
    logic               squash;
    logic               beat;
    logic               last;
    logic               group_end;
    logic               mark;
    logic [GROUP_W-1:0] group;
  } wr_ctl_t;

  logic        w1_valid;
  wr_ctl_t     w1_ctl;
  port_info_t  w1_info;
  logic        w2_valid;
  wr_ctl_t     w2_ctl;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write slot needs the slot, weight and column of the port, and the
  // last stage only the flags that leave the unit
  port_info_t  w2_info;
  port_edges_t w2_edges;
  port_addr_t  w2_addr;
  logic        w3_valid;
  wr_ctl_t     w3_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
      w3_valid <= 1'b0;
    end else begin
      w1_valid <= accept;
      w2_valid <= w1_valid;
      w3_valid <= w2_valid;
    end
  end

  logic w1_clk;

  bxb_clk_gate u_w1_gate (
      .clk        (clk),
      .enable     (accept),
      .test_enable(1'b0),
      .clk_gated  (w1_clk)
  );

  always_ff @(posedge w1_clk) begin
    w1_info          <= info0;
    w1_ctl.squash    <= squash;
    w1_ctl.beat      <= !cnp_first;
    w1_ctl.last      <= cnp_last;
    w1_ctl.group_end <= group_end;
    w1_ctl.mark      <= iter_end;
    w1_ctl.group     <= cnp_tag.group;
  end

  // A local copy of the circulant size keeps the wide fan-out of the frame
  // configuration off the placement. The configuration changes only at a
  // frame start, long before the first CNP output of that frame.
  zsel_e w1_zsel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_zsel <= Z16;
    end else begin
      w1_zsel <= cfg.zsel;
    end
  end

  logic w2_clk;

  bxb_clk_gate u_w2_gate (
      .clk        (clk),
      .enable     (w1_valid),
      .test_enable(1'b0),
      .clk_gated  (w2_clk)
  );

  always_ff @(posedge w2_clk) begin
    w2_edges <= port_edges(w1_info, w1_ctl.group, w1_zsel, LANE_W);
    w2_info  <= w1_info;
    w2_ctl   <= w1_ctl;
  end

  // Edge indices are split into row and bank after the register, because
  // the whole placement did not fit one cycle
  assign w2_addr = port_place(w2_edges);

  logic w3_clk;

  bxb_clk_gate u_w3_gate (
      .clk        (clk),
      .enable     (w2_valid),
      .test_enable(1'b0),
      .clk_gated  (w3_clk)
  );

  always_ff @(posedge w3_clk) begin
    for (int unsigned b = 0; b < LANES; b++) begin
      slot_loc_t base;
      logic      upper;
      upper     = (32'(w2_addr.wrap) <= b);
      base.row  = upper ? w2_addr.row_upper : w2_addr.row_lower;
      base.bank = upper ? w2_addr.bank_upper : w2_addr.bank_lower;
      mem_wr_req[b]        <= '0;
      mem_wr_req[b].node   <= upper ? w2_addr.node_upper : w2_addr.node_lower;
      mem_wr_req[b].beat   <= w2_ctl.beat;
      mem_wr_req[b].slot   <= slot_step(base, w2_info.slot);
      mem_wr_req[b].dec_en <= !w2_ctl.beat;
    end
    clear_addr <= w2_addr;
    upd_addr   <= w2_addr;
    upd_col    <= w2_info.col;
    upd_dv     <= w2_info.dv;
    w3_ctl     <= w2_ctl;
  end

  assign mem_wr_valid = w3_valid && !w3_ctl.squash;
  assign clear_valid  = w3_valid && w3_ctl.last;
  assign group_done   = w3_valid && w3_ctl.last && w3_ctl.group_end;
  assign upd_valid    = w3_valid && !w3_ctl.squash && !w3_ctl.beat;
  assign upd_mark     = w3_valid && w3_ctl.mark;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Iteration marks that reached the syndrome and wait for their zero test.
  // This counts at the write slot, apart from the acceptance count that
  // drives the hold.
  localparam int unsigned MARK_COUNT_W = 2;

  logic [MARK_COUNT_W-1:0] marks_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_open <= '0;
    end else begin
      marks_open <= marks_open + MARK_COUNT_W'(upd_mark) - MARK_COUNT_W'(zero_valid);
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cnp_valid, zero_valid}))
  else $error("bxb_sched_write: unknown control");

  a_port_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnp_valid |-> (32'(cnp_port) < 32'(cnp_tag.dc)))
  else $error("bxb_sched_write: CNP port outside the row");

  a_stable_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cnp_valid && !cnp_ready) |=> (cnp_valid && $stable(
      cnp_port
  ) && $stable(
      cnp_tag
  )))
  else $error("bxb_sched_write: CNP output changed while held");

  a_zsel_settled :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid |-> (w1_zsel == cfg.zsel))
  else $error("bxb_sched_write: circulant size changed with writes in flight");

  a_zero_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) zero_valid |-> zero_wait)
  else $error("bxb_sched_write: zero test answered with none pending");

  a_tests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) iter_end |-> (tests != 2'd3))
  else $error("bxb_sched_write: too many zero tests in flight");

  a_hold_until_tested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg.early_stop && marks_open != '0) |-> !upd_valid)
  else $error("bxb_sched_write: update written before the zero test of the iteration answered");

  a_answer_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) zero_valid |-> (marks_open != '0))
  else $error("bxb_sched_write: zero test answered before its mark reached the syndrome");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
