// ============================================================================
// bxb_sched_soft.sv : soft pass group issue and write timing
// ============================================================================

module bxb_sched_soft
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG           = CFG_DEFAULT,
    parameter  type         rd_req_t      = bxb_sched_pkg::mem_rd_req_t,
    parameter  type         soft_wr_req_t = bxb_sched_pkg::soft_wr_req_t,
    parameter  type         tag_t         = bxb_sched_pkg::dec_tag_t,
    localparam int unsigned LANES         = CFG.lanes,
    localparam int unsigned LANE_W        = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Frame control
    input  logic                        soft_start,
    input  logic                        soft_abort,
    output logic                        soft_done,
    output logic                        busy,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit takes the settings it needs
    input  frame_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Column table
    input  logic         [         1:0] col_dv       [CFG.nb_max],
    input  logic         [SYMIDX_W-1:0] col_node_base[CFG.nb_max],
    input  logic         [SYMIDX_W-1:0] col_edge_base[CFG.nb_max],
    // Hazard tracker
    output logic                        need_load,
    output port_addr_t                  need_addr,
    input  logic                        conflict,
    output logic                        issue,
    output logic                        clear_valid,
    output port_addr_t                  clear_addr,
    input  logic                        tracker_empty,
    // Message memory reads
    output logic                        mem_rd_valid,
    output rd_req_t                     mem_rd_req   [     LANES],
    output logic                        rd_valid,
    output rd_ctl_t                     rd_ctl,
    output tag_t                        rd_tag,
    // Soft write into the decode half
    output logic                        soft_wr_valid,
    output soft_wr_req_t                soft_wr_req
);

  localparam int unsigned COLS = CFG.nb_max;
  localparam int unsigned BASE_SHIFT = LANE_W_MAX - LANE_W;

  // Memory read, read shifter, VNU and the output register of bxb_dec_path
  localparam int unsigned WRITE_DELAY = 1 + PERM_RD_LATENCY + VNU_LATENCY + 1;

  // ==========================================================================
  // Pass control
  // ==========================================================================
  logic stopped;
  logic walk_valid;
  logic cand_valid;
  logic seq_active;
  logic line_busy;
  logic idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      stopped <= 1'b0;
    end else if (soft_start) begin
      busy    <= 1'b1;
      stopped <= soft_abort;
    end else if (soft_done) begin
      busy    <= 1'b0;
      stopped <= 1'b0;
    end else if (soft_abort) begin
      stopped <= 1'b1;
    end
  end

  assign idle      = (stopped || (!walk_valid && !cand_valid)) && !seq_active && !mem_rd_valid &&
                     !line_busy;
  assign soft_done = busy && !soft_start && idle && tracker_empty;

  // ==========================================================================
  // Column walker
  // ==========================================================================
  // Pass 1 visits every column, pass 2 only the columns of weight 3. Within a
  // column the node index steps by one and the edge index of slot 0 by the
  // column weight.
  logic [     GROUP_W:0] blocks;
  logic [      COLS-1:0] weight3;
  logic [      COLS-1:0] later;
  logic [      COLS-1:0] search;
  logic                  found;
  logic [     COL_W-1:0] found_col;
  logic                  walk_take;
  logic                  walk_pass2;
  logic [     COL_W-1:0] walk_col;
  logic [   GROUP_W-1:0] walk_block;
  logic [  SYMIDX_W-1:0] walk_node;
  logic [EDGE_IDX_W-1:0] walk_edge;
  logic [           1:0] walk_dv;
  logic                  block_last;
  logic                  col_last;

  assign blocks     = circulant_blocks(cfg.zsel, LANE_W);
  assign block_last = ({1'b0, walk_block} == blocks - 1'b1);
  assign col_last   = ({1'b0, walk_col} == cfg.nb - 1'b1);

  for (genvar col = 0; col < COLS; col++) begin : g_weight
    assign weight3[col] = (col_dv[col] == 2'd3) && (col < 32'(cfg.nb));
  end

  // Columns after the current one, none after the last column of the table
  assign later  = ~((COLS'(2) << walk_col) - 1'b1);

  // First weight-3 column, after the current one in pass 2
  assign search = walk_pass2 ? (weight3 & later) : weight3;

  always_comb begin
    found     = 1'b0;
    found_col = '0;
    for (int col = COLS - 1; col >= 0; col--) begin
      if (search[col]) begin
        found     = 1'b1;
        found_col = COL_W'(col);
      end
    end
  end

  // Column entered next and its bases
  logic [   COL_W-1:0] enter_col;
  logic [SYMIDX_W-1:0] enter_node;
  logic [EDGE_IDX_W-1:0] enter_edge;

  always_comb begin
    if (soft_start) begin
      enter_col = '0;
    end else if (!walk_pass2 && !col_last) begin
      enter_col = walk_col + 1'b1;
    end else begin
      enter_col = found_col;
    end
  end

  // In range, because pass 1 stops at column nb - 1 (nb <= 36) and the search spans the table
  assign enter_node = col_node_base[enter_col] << BASE_SHIFT;
  assign enter_edge = EDGE_IDX_W'(col_edge_base[enter_col]) << BASE_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid <= 1'b0;
      walk_pass2 <= 1'b0;
      walk_col   <= '0;
      walk_block <= '0;
      walk_node  <= '0;
      walk_edge  <= '0;
      walk_dv    <= '0;
    end else if (soft_start || (walk_take && block_last)) begin
      walk_valid <= soft_start ? !soft_abort : (!walk_pass2 && !col_last) || found;
      walk_pass2 <= !soft_start && (walk_pass2 || col_last);
      walk_col   <= enter_col;
      walk_block <= '0;
      walk_node  <= enter_node;
      walk_edge  <= enter_edge;
      walk_dv    <= col_dv[enter_col];
    end else if (soft_abort) begin
      walk_valid <= 1'b0;
    end else if (walk_take) begin
      walk_block <= walk_block + 1'b1;
      walk_node  <= walk_node + 1'b1;
      walk_edge  <= walk_edge + EDGE_IDX_W'(walk_dv);
    end
  end

  // ==========================================================================
  // Candidate group and issue
  // ==========================================================================
  // The node of the candidate enters the tracker as a one-port group that
  // names node index a in every bank.
  logic                     cand_pass2;
  logic      [SYMIDX_W-1:0] cand_node;
  slot_loc_t                cand_loc;
  logic                     seq_free;

  assign walk_take = walk_valid && !stopped && !soft_abort && (!cand_valid || issue);
  assign need_load = walk_take;
  assign issue     = cand_valid && !stopped && !soft_abort && !conflict && seq_free;

  always_comb begin
    need_addr            = '0;
    need_addr.node_upper = walk_node;
    need_addr.node_lower = walk_node;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_pass2 <= 1'b0;
      cand_node  <= '0;
      cand_loc   <= '0;
    end else if (soft_start || soft_abort) begin
      cand_valid <= 1'b0;
    end else if (walk_take) begin
      cand_valid <= 1'b1;
      cand_pass2 <= walk_pass2;
      cand_node  <= walk_node;
      cand_loc   <= div3(walk_edge);
    end else if (issue) begin
      cand_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Read sequencer, one beat a cycle
  // ==========================================================================
  logic                     seq_pass2;
  logic      [SYMIDX_W-1:0] seq_node;
  slot_loc_t                seq_loc;
  logic                     seq_beat;
  logic                     seq_two_beats;
  logic                     seq_end;

  assign seq_end  = seq_active && (!seq_two_beats || seq_beat);
  assign seq_free = !seq_active || seq_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active    <= 1'b0;
      seq_pass2     <= 1'b0;
      seq_node      <= '0;
      seq_loc       <= '0;
      seq_beat      <= 1'b0;
      seq_two_beats <= 1'b0;
    end else if (issue) begin
      seq_active    <= 1'b1;
      seq_pass2     <= cand_pass2;
      seq_node      <= cand_node;
      seq_loc       <= cand_loc;
      seq_beat      <= 1'b0;
      seq_two_beats <= (cfg.nm > NM_W'(BEAT_ENTRIES));
    end else if (seq_active) begin
      seq_beat <= seq_two_beats && !seq_beat;
      if (seq_end) begin
        seq_active <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bank requests and read control
  // ==========================================================================
  // Pass 1 reads slots 0 and 1. Pass 2 takes V1 from the intrinsic word,
  // which pass 1 has overwritten, and reads slot 2 as V2.
  rd_ctl_t mem_ctl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_valid <= 1'b0;
      rd_valid     <= 1'b0;
    end else begin
      mem_rd_valid <= seq_active;
      rd_valid     <= mem_rd_valid;
    end
  end

  logic mem_clk;

  bxb_clk_gate u_mem_gate (
      .clk        (clk),
      .enable     (seq_active),
      .test_enable(1'b0),
      .clk_gated  (mem_clk)
  );

  always_ff @(posedge mem_clk) begin
    for (int unsigned b = 0; b < LANES; b++) begin
      mem_rd_req[b]       <= '0;
      mem_rd_req[b].node  <= seq_node;
      mem_rd_req[b].beat  <= seq_beat;
      mem_rd_req[b].v1    <= seq_loc;
      mem_rd_req[b].v2_en <= 1'b1;
      mem_rd_req[b].v2    <= slot_step(seq_loc, seq_pass2 ? 2'd2 : 2'd1);
    end
    mem_ctl.first     <= !seq_beat;
    mem_ctl.last      <= seq_end;
    mem_ctl.dv        <= 2'd3;
    mem_ctl.absent1   <= 1'b0;
    mem_ctl.absent2   <= 1'b0;
    mem_ctl.soft_pass <= 1'b1;
    mem_ctl.pass2     <= seq_pass2;
  end

  logic rd_clk;

  bxb_clk_gate u_rd_gate (
      .clk        (clk),
      .enable     (mem_rd_valid),
      .test_enable(1'b0),
      .clk_gated  (rd_clk)
  );

  // A soft beat has no check, and h is set only so that every VNU beat
  // carries a coefficient
  always_ff @(posedge rd_clk) begin
    rd_ctl   <= mem_ctl;
    rd_tag   <= '0;
    rd_tag.h <= sym_t'(1);
  end

  // ==========================================================================
  // Write delay line
  // ==========================================================================
  logic         line_valid[WRITE_DELAY];
  logic         line_last [WRITE_DELAY];
  soft_wr_req_t line_req  [WRITE_DELAY];
  logic         mem_last;

  assign mem_last = mem_ctl.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '{default: 1'b0};
      line_last  <= '{default: 1'b0};
      line_req   <= '{default: '0};
    end else begin
      line_valid[0]    <= mem_rd_valid;
      line_last[0]     <= mem_rd_valid && mem_last;
      line_req[0].node <= mem_rd_req[0].node;
      line_req[0].beat <= mem_rd_req[0].beat;
      for (int unsigned k = 1; k < WRITE_DELAY; k++) begin
        line_valid[k] <= line_valid[k-1];
        line_last[k]  <= line_last[k-1];
        line_req[k]   <= line_req[k-1];
      end
    end
  end

  always_comb begin
    line_busy = 1'b0;
    for (int unsigned k = 0; k < WRITE_DELAY; k++) begin
      line_busy = line_busy || line_valid[k];
    end
  end

  assign soft_wr_valid = line_valid[WRITE_DELAY-1];
  assign soft_wr_req   = line_req[WRITE_DELAY-1];

  // The last beat of a group frees its node
  assign clear_valid   = soft_wr_valid && line_last[WRITE_DELAY-1];

  always_comb begin
    clear_addr            = '0;
    clear_addr.node_upper = soft_wr_req.node;
    clear_addr.node_lower = soft_wr_req.node;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Groups issued per pass
  int unsigned issued_pass1;
  int unsigned issued_pass2;
  int unsigned nodes;
  int unsigned weight3_nodes;

  always_comb begin
    nodes         = 32'(cfg.nb) * 32'(blocks);
    weight3_nodes = 0;
    for (int unsigned col = 0; col < COLS; col++) begin
      if (weight3[col]) begin
        weight3_nodes += 32'(blocks);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_pass1 <= 0;
      issued_pass2 <= 0;
    end else if (soft_start) begin
      issued_pass1 <= 0;
      issued_pass2 <= 0;
    end else if (issue) begin
      if (cand_pass2) begin
        issued_pass2 <= issued_pass2 + 1;
      end else begin
        issued_pass1 <= issued_pass1 + 1;
      end
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) soft_start |-> !busy)
  else $error("bxb_sched_soft: soft pass started while one runs");

  a_enter_col_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (soft_start || (walk_take && block_last)) |-> (32'(enter_col) < COLS))
  else $error("bxb_sched_soft: column %0d entered past the table", $sampled(enter_col));

  a_walk_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid |-> (32'(walk_edge) == (32'(col_edge_base[walk_col]) << BASE_SHIFT) +
      32'(walk_block) * 32'(col_dv[walk_col])) &&
      (32'(walk_node) == (32'(col_node_base[walk_col]) << BASE_SHIFT) + 32'(walk_block)))
  else $error("bxb_sched_soft: walker off the slot placement in column %0d", $sampled(walk_col));

  a_walk_pass2_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_valid && walk_pass2) |-> (walk_dv == 2'd3))
  else $error("bxb_sched_soft: pass 2 on a column of weight %0d", $sampled(walk_dv));

  a_node_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (32'(cand_node) < nodes))
  else $error("bxb_sched_soft: node index %0d outside the code", $sampled(cand_node));

  a_issue_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (issue || seq_active) |-> busy)
  else $error("bxb_sched_soft: soft read outside the soft pass");

  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) soft_wr_valid |-> busy)
  else $error("bxb_sched_soft: soft write outside the soft pass");

  a_groups_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (soft_done && !stopped) |-> (issued_pass1 == nodes && issued_pass2 == weight3_nodes))
  else
    $error(
        "bxb_sched_soft: soft pass done after %0d and %0d groups of %0d and %0d",
        $sampled(
            issued_pass1
        ),
        $sampled(
            issued_pass2
        ),
        $sampled(
            nodes
        ),
        $sampled(
            weight3_nodes
        )
    );

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue && cand_pass2) |-> (issued_pass1 == nodes))
  else $error("bxb_sched_soft: pass 2 issued before the last group of pass 1");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
