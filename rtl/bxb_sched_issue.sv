// ============================================================================
// bxb_sched_issue.sv : group order, issue decision and read sequencer
// ============================================================================

module bxb_sched_issue
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_DEFAULT,
    parameter  type         rd_req_t = bxb_sched_pkg::mem_rd_req_t,
    parameter  type         tag_t    = bxb_sched_pkg::dec_tag_t,
    localparam int unsigned LANES    = CFG.lanes,
    localparam int unsigned LANE_W   = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    frame_start,
    input  logic                    run,
    input  logic                    stop,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit takes the settings it needs
    input  frame_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_info_t               row_table   [CFG.mb_max],
    input  logic                    cnp_credit,
    output logic                    issue,
    output logic                    all_issued,
    // Hazard tracker
    output logic                    need_load,
    output port_addr_t              need_addr   [ CFG.ports],
    output logic       [  DC_W-1:0] need_dc,
    input  logic                    conflict,
    // Message memory reads
    output logic                    mem_rd_valid,
    output rd_req_t                 mem_rd_req  [     LANES],
    // Read control, aligned with the memory data
    output logic                    rd_valid,
    output logic       [LANE_W-1:0] rd_rot,
    output rd_ctl_t                 rd_ctl,
    output tag_t                    rd_tag
);

  localparam int unsigned CREDIT_W = $clog2(CNP_CHECKS + 1);
  localparam int unsigned CNP_ENTRY_W = $clog2(CNP_ENTRIES + 1);
  localparam int unsigned GAP_W = NM_W + 1;

  // A check takes nm + 4 cycles in the CNP, and the next may start no sooner
  localparam int unsigned CHECK_EXTRA = 4;

  // Candidate preparation after an issue, one stage a cycle
  typedef enum logic [1:0] {
    CAND_ROW,
    CAND_PLACE,
    CAND_MASK,
    CAND_READY
  } cand_stage_e;

  // ==========================================================================
  // Row table
  // ==========================================================================
  // Layer indices past the table read its last row, which clamps them
  // without logic on the index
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
  // Candidate group
  // ==========================================================================
  logic        [ ITER_W-1:0] cand_iter;
  logic        [  ROW_W-1:0] cand_layer;
  logic        [GROUP_W-1:0] cand_group;
  cand_stage_e               cand_stage;
  logic        [  GROUP_W:0] blocks;
  logic                      cand_iter_last;
  logic                      cand_layer_last;
  logic                      cand_group_last;
  row_info_t                 cand_row;

  assign blocks          = circulant_blocks(cfg.zsel, LANE_W);
  assign cand_group_last = ({1'b0, cand_group} == blocks - 1'b1);
  assign cand_layer_last = ({1'b0, cand_layer} == cfg.mb - 1'b1);
  assign cand_iter_last  = cand_group_last && cand_layer_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_iter  <= '0;
      cand_layer <= '0;
      cand_group <= '0;
      cand_stage <= CAND_ROW;
      all_issued <= 1'b0;
    end else if (frame_start) begin
      cand_iter  <= '0;
      cand_layer <= '0;
      cand_group <= '0;
      cand_stage <= CAND_ROW;
      all_issued <= 1'b0;
    end else if (issue) begin
      cand_stage <= CAND_ROW;
      cand_group <= cand_group + 1'b1;
      if (cand_group_last) begin
        cand_group <= '0;
        cand_layer <= cand_layer + 1'b1;
        if (cand_layer_last) begin
          cand_layer <= '0;
          cand_iter  <= cand_iter + 1'b1;
          if (cand_iter + 1'b1 == cfg.iters) begin
            all_issued <= 1'b1;
          end
        end
      end
    end else if (run && cand_stage != CAND_READY) begin
      cand_stage <= cand_stage_e'(cand_stage + 1'b1);
    end
  end

  // Row fields, then placement of every port, then the node mask
  logic row_load;
  logic row_clk;
  logic addr_load;
  logic addr_clk;

  assign row_load  = (cand_stage == CAND_ROW);
  assign addr_load = (cand_stage == CAND_PLACE);

  bxb_clk_gate u_row_gate (
      .clk        (clk),
      .enable     (row_load),
      .test_enable(1'b0),
      .clk_gated  (row_clk)
  );

  always_ff @(posedge row_clk) begin
    cand_row <= rows[cand_layer];
  end

  bxb_clk_gate u_addr_gate (
      .clk        (clk),
      .enable     (addr_load),
      .test_enable(1'b0),
      .clk_gated  (addr_clk)
  );

  always_ff @(posedge addr_clk) begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      need_addr[p] <= port_addr(cand_row.port[p], cand_group, cfg.zsel, LANE_W);
    end
    need_dc <= cand_row.dc;
  end

  assign need_load = run && (cand_stage == CAND_MASK) && !issue;

  // ==========================================================================
  // Issue decision
  // ==========================================================================
  // The CNP takes a table entry and a block of its input rings per check.
  // The nm of a frame is fixed and a frame starts drained, so every credit
  // returns the block of the current nm.
  logic [   CREDIT_W-1:0] credits;
  logic [CNP_ENTRY_W-1:0] entries;
  logic [CNP_ENTRY_W-1:0] block;
  logic [      GAP_W-1:0] gap;
  logic                   seq_free;

  assign block = CNP_ENTRY_W'(cnp_block(cfg.nm));
  assign issue = run && !stop && !all_issued && (cand_stage == CAND_READY) && (credits != '0) &&
                 (entries >= block) && (gap == '0) && !conflict && seq_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(CNP_CHECKS);
      entries <= CNP_ENTRY_W'(CNP_ENTRIES);
      gap     <= '0;
    end else begin
      credits <= credits - CREDIT_W'(issue) + CREDIT_W'(cnp_credit);
      entries <= entries - (issue ? block : '0) + (cnp_credit ? block : '0);
      // The issue cycle is the first of the interval
      if (issue) begin
        gap <= GAP_W'(cfg.nm) + GAP_W'(CHECK_EXTRA - 1);
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read sequencer, one port beat a cycle
  // ==========================================================================
  logic               seq_active;
  logic [  ROW_W-1:0] seq_layer;
  logic [GROUP_W-1:0] seq_group;
  logic               seq_first_iter;
  logic               seq_iter_last;
  logic [   DC_W-1:0] seq_dc;
  logic [ PORT_W-1:0] seq_port;
  logic               seq_beat;
  logic               seq_two_beats;
  logic               seq_port_end;
  logic               seq_end;

  assign seq_port_end = !seq_two_beats || seq_beat;
  assign seq_end      = seq_active && seq_port_end && ({1'b0, seq_port} == seq_dc - 1'b1);
  assign seq_free     = !seq_active || seq_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active     <= 1'b0;
      seq_layer      <= '0;
      seq_group      <= '0;
      seq_first_iter <= 1'b0;
      seq_iter_last  <= 1'b0;
      seq_dc         <= '0;
      seq_port       <= '0;
      seq_beat       <= 1'b0;
      seq_two_beats  <= 1'b0;
    end else if (issue) begin
      seq_active     <= 1'b1;
      seq_layer      <= cand_layer;
      seq_group      <= cand_group;
      seq_first_iter <= (cand_iter == '0);
      seq_iter_last  <= cand_iter_last;
      seq_dc         <= cand_row.dc;
      seq_port       <= '0;
      seq_beat       <= 1'b0;
      seq_two_beats  <= (cfg.nm > NM_W'(BEAT_ENTRIES));
    end else if (seq_active) begin
      seq_beat <= seq_two_beats && !seq_beat;
      if (seq_port_end) begin
        seq_port <= seq_port + 1'b1;
      end
      if (seq_end) begin
        seq_active <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read pipeline
  // ==========================================================================
  // R1 holds the port fields, R2 the placement, R3 the bank requests and R4
  // the control that meets the memory data.
  logic                     r1_valid;
  port_info_t               r1_info;
  logic                     r1_beat;
  logic                     r1_first_iter;
  tag_t                     r1_tag;

  logic                     r2_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Block indices serve the syndrome only
  port_edges_t              r2_edges;
  port_addr_t               r2_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       1:0] r2_slot;
  logic        [       1:0] r2_dv;
  logic                     r2_beat;
  logic                     r2_first_iter;
  tag_t                     r2_tag;

  rd_ctl_t                  r3_ctl;
  tag_t                     r3_tag;
  logic        [LANE_W-1:0] r3_rot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid     <= 1'b0;
      r2_valid     <= 1'b0;
      mem_rd_valid <= 1'b0;
      rd_valid     <= 1'b0;
    end else begin
      r1_valid     <= seq_active;
      r2_valid     <= r1_valid;
      mem_rd_valid <= r2_valid;
      rd_valid     <= mem_rd_valid;
    end
  end

  logic r1_clk;

  bxb_clk_gate u_r1_gate (
      .clk        (clk),
      .enable     (seq_active),
      .test_enable(1'b0),
      .clk_gated  (r1_clk)
  );

  always_ff @(posedge r1_clk) begin
    r1_info          <= rows[seq_layer].port[seq_port];
    r1_beat          <= seq_beat;
    r1_first_iter    <= seq_first_iter;
    r1_tag           <= '0;
    r1_tag.layer     <= seq_layer;
    r1_tag.group     <= seq_group;
    r1_tag.port      <= seq_port;
    r1_tag.dc        <= seq_dc;
    r1_tag.h         <= rows[seq_layer].port[seq_port].h;
    r1_tag.iter_last <= seq_iter_last;
  end

  // A local copy of the circulant size keeps the wide fan-out of the frame
  // configuration off the placement. The configuration changes only at a
  // frame start, long before the first issue of that frame.
  zsel_e r1_zsel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_zsel <= Z16;
    end else begin
      r1_zsel <= cfg.zsel;
    end
  end

  logic r2_clk;

  bxb_clk_gate u_r2_gate (
      .clk        (clk),
      .enable     (r1_valid),
      .test_enable(1'b0),
      .clk_gated  (r2_clk)
  );

  always_ff @(posedge r2_clk) begin
    r2_edges      <= port_edges(r1_info, r1_tag.group, r1_zsel, LANE_W);
    r2_slot       <= r1_info.slot;
    r2_dv         <= r1_info.dv;
    r2_beat       <= r1_beat;
    r2_first_iter <= r1_first_iter;
    r2_tag        <= r1_tag;
  end

  // Edge indices are split into row and bank after the register, because
  // the whole placement did not fit one cycle
  assign r2_addr = port_place(r2_edges);

  // Slots of a later block row are absent in the first iteration
  logic [1:0] r2_other1;
  logic [1:0] r2_other2;
  logic       r2_three;

  assign r2_other1 = other_slot(r2_slot, 1'b0);
  assign r2_other2 = other_slot(r2_slot, 1'b1);
  assign r2_three  = (r2_dv == 2'd3);

  logic r3_clk;

  bxb_clk_gate u_r3_gate (
      .clk        (clk),
      .enable     (r2_valid),
      .test_enable(1'b0),
      .clk_gated  (r3_clk)
  );

  always_ff @(posedge r3_clk) begin
    for (int unsigned b = 0; b < LANES; b++) begin
      slot_loc_t base;
      logic      upper;
      upper     = (32'(r2_addr.wrap) <= b);
      base.row  = upper ? r2_addr.row_upper : r2_addr.row_lower;
      base.bank = upper ? r2_addr.bank_upper : r2_addr.bank_lower;
      mem_rd_req[b]       <= '0;
      mem_rd_req[b].node  <= upper ? r2_addr.node_upper : r2_addr.node_lower;
      mem_rd_req[b].beat  <= r2_beat;
      mem_rd_req[b].v1    <= slot_step(base, r2_other1);
      mem_rd_req[b].v2_en <= r2_three;
      mem_rd_req[b].v2    <= slot_step(base, r2_other2);
    end
    r3_ctl.first     <= !r2_beat;
    r3_ctl.last      <= r2_beat || (cfg.nm <= NM_W'(BEAT_ENTRIES));
    r3_ctl.dv        <= r2_dv;
    r3_ctl.absent1   <= r2_first_iter && (r2_other1 > r2_slot);
    r3_ctl.absent2   <= r2_first_iter && r2_three && (r2_other2 > r2_slot);
    r3_ctl.soft_pass <= 1'b0;
    r3_ctl.pass2     <= 1'b0;
    r3_tag           <= r2_tag;
    r3_rot           <= LANE_W'(r2_addr.wrap);
  end

  logic rd_clk;

  bxb_clk_gate u_rd_gate (
      .clk        (clk),
      .enable     (mem_rd_valid),
      .test_enable(1'b0),
      .clk_gated  (rd_clk)
  );

  always_ff @(posedge rd_clk) begin
    rd_ctl <= r3_ctl;
    rd_tag <= r3_tag;
    rd_rot <= r3_rot;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Cycles since the last issue
  localparam int unsigned SINCE_W = NM_W + 2;

  logic [SINCE_W-1:0] since_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_issue <= '1;
    end else if (issue) begin
      since_issue <= SINCE_W'(1);
    end else if (since_issue != '1) begin
      since_issue <= since_issue + 1'b1;
    end
  end

  // Port reads owed by the issued group, dc ports of one or two beats
  localparam int unsigned READ_COUNT_W = DC_W + 2;

  logic [READ_COUNT_W-1:0] reads_owed;
  logic [READ_COUNT_W-1:0] group_reads;

  assign group_reads = READ_COUNT_W'(rows[cand_layer].dc) << (32'(cfg.nm) > BEAT_ENTRIES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_owed <= '0;
    end else begin
      reads_owed <= reads_owed - READ_COUNT_W'(seq_active) + (issue ? group_reads : '0);
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(credits) <= CNP_CHECKS) && !(cnp_credit && !issue && 32'(credits) == CNP_CHECKS))
  else $error("bxb_sched_issue: credit returned that was never taken");

  a_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(entries) <= CNP_ENTRIES) && ((credits == CREDIT_W'(CNP_CHECKS)) == (entries == CNP_ENTRY_W'(
      CNP_ENTRIES))))
  else $error("bxb_sched_issue: CNP ring credit out of step with the check credits");

  a_start_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start |-> (credits == CREDIT_W'(CNP_CHECKS)) && (entries == CNP_ENTRY_W'(CNP_ENTRIES)))
  else $error("bxb_sched_issue: frame started with CNP credits out");

  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (32'(since_issue) >= 32'(cfg.nm) + CHECK_EXTRA))
  else $error("bxb_sched_issue: issue sooner than nm + %0d cycles after the last", CHECK_EXTRA);

  a_reads_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (reads_owed == READ_COUNT_W'(seq_active)))
  else $error("bxb_sched_issue: group issued before the last one read all its ports");

  a_reads_owed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_active |-> (reads_owed != '0))
  else $error("bxb_sched_issue: more port reads than the row has");

  a_zsel_settled :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid |-> (r1_zsel == cfg.zsel))
  else $error("bxb_sched_issue: circulant size changed with reads in flight");

  a_mode_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> (cfg.nm >= NM_W'(4) && 32'(cfg.nm) <= CFG.nm_max && cfg.iters != '0 && cfg.mb != '0))
  else $error("bxb_sched_issue: frame settings outside the build");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
