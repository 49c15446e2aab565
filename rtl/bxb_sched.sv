// ============================================================================
// bxb_sched.sv : layered schedule, hazards, syndrome and frame control
// ============================================================================

module bxb_sched
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG           = CFG_DEFAULT,
    parameter  type         job_t         = bxb_pkg::job_t,
    parameter  type         result_t      = bxb_pkg::result_t,
    parameter  type         ct_req_t      = bxb_pkg::ct_req_t,
    parameter  type         ct_rsp_t      = bxb_pkg::ct_rsp_t,
    parameter  type         dma_cmd_t     = bxb_pkg::dma_cmd_t,
    parameter  type         dma_wdata_t   = bxb_pkg::dma_wdata_t,
    parameter  type         dma_wrsp_t    = bxb_pkg::dma_wrsp_t,
    parameter  type         rd_req_t      = bxb_sched_pkg::mem_rd_req_t,
    parameter  type         wr_req_t      = bxb_sched_pkg::mem_wr_req_t,
    parameter  type         soft_wr_req_t = bxb_sched_pkg::soft_wr_req_t,
    parameter  type         sym_rd_req_t  = bxb_sched_pkg::sym_rd_req_t,
    parameter  type         tag_t         = bxb_sched_pkg::dec_tag_t,
    localparam int unsigned LANES         = CFG.lanes,
    localparam int unsigned LANE_W        = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int unsigned OUT_SYMS      = BEAT_ENTRIES,
    localparam int unsigned OUT_WORD_W    = $clog2(CFG.n_max / OUT_SYMS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Jobs, results and abort
    input  logic                          job_valid,
    output logic                          job_ready,
    input  job_t                          job,
    output logic                          result_valid,
    input  logic                          result_ready,
    output result_t                       result,
    input  logic                          abort_valid,
    input  logic         [     SEQ_W-1:0] abort_seq,
    // Load half
    input  logic                          load_done,
    output logic                          load_free,
    input  logic                          load_claim,
    input  logic                          load_release,
    output logic         [    SYMIDX_W:0] load_limit,
    output logic                          load_free_idle,
    // Code table
    output logic                          ct_req_valid,
    output ct_req_t                       ct_req,
    input  logic                          ct_rsp_valid,
    input  ct_rsp_t                       ct_rsp,
    // Datapath mode and memory halves
    output mode_t                         mode,
    output logic                          half,
    output logic                          out_half,
    output logic                          dec_clear,
    // Read path
    output logic                          mem_rd_valid,
    output rd_req_t                       mem_rd_req         [   LANES],
    output logic                          rd_valid,
    output logic         [    LANE_W-1:0] rd_rot,
    output rd_ctl_t                       rd_ctl,
    output tag_t                          rd_tag,
    // Soft pass
    output logic                          soft_busy,
    output logic                          soft_wr_valid,
    output soft_wr_req_t                  soft_wr_req,
    // CNP credits and output
    input  logic                          cnp_credit,
    input  logic                          cnp_out_valid,
    output logic                          cnp_out_ready,
    input  logic         [    PORT_W-1:0] cnp_out_port,
    input  tag_t                          cnp_out_tag,
    input  logic                          cnp_out_first,
    input  logic                          cnp_out_last,
    // Write path
    output logic                          div_valid,
    output sym_t                          div_h,
    output logic         [    LANE_W-1:0] div_rot,
    output logic                          mem_wr_valid,
    output wr_req_t                       mem_wr_req         [   LANES],
    input  logic                          delta_valid,
    input  sym_t                          delta              [   LANES],
    // Output stage
    output logic                          out_rd_valid,
    output logic         [OUT_WORD_W-1:0] out_rd_word,
    input  sym_t                          out_rd_sym         [OUT_SYMS],
    output logic                          dma_cmd_valid,
    input  logic                          dma_cmd_ready,
    output dma_cmd_t                      dma_cmd,
    output logic                          dma_wdata_valid,
    input  logic                          dma_wdata_ready,
    output dma_wdata_t                    dma_wdata,
    input  logic                          dma_wrsp_valid,
    output logic                          dma_wrsp_ready,
    input  dma_wrsp_t                     dma_wrsp,
    // Symbol output
    output logic                          sym_rd_valid,
    output sym_rd_req_t                   sym_rd_req,
    input  beat_t                         sym_rd_entries,
    input  soft_rec_t                     sym_rd_rec,
    output logic                          sym_dma_cmd_valid,
    input  logic                          sym_dma_cmd_ready,
    output dma_cmd_t                      sym_dma_cmd,
    output logic                          sym_dma_wdata_valid,
    input  logic                          sym_dma_wdata_ready,
    output dma_wdata_t                    sym_dma_wdata,
    input  logic                          sym_dma_wrsp_valid,
    output logic                          sym_dma_wrsp_ready,
    input  dma_wrsp_t                     sym_dma_wrsp
);

  // ==========================================================================
  // Frame control
  // ==========================================================================
  frame_cfg_t              cfg;
  logic                    frame_start;
  logic                    frame_clear;
  logic                    run;
  logic                    stop;
  logic                    table_start;
  logic       [CODE_W-1:0] table_code;
  logic                    table_slot;
  logic                    table_done;
  logic                    issue;
  logic                    all_issued;
  logic                    group_done;
  logic                    zero_valid;
  logic                    zero_all;
  logic                    zero_wait;
  logic                    synd_busy;
  logic                    tracker_empty;
  logic                    rec_valid;
  logic                    rec_ready;
  frame_rec_t              rec;
  logic       [       1:0] out_half_busy;
  logic                    soft_start;
  logic                    soft_abort;
  logic                    soft_done;
  logic                    readout_end;
  logic                    sym_active;
  logic                    sym_half;
  logic       [SYMIDX_W:0] sym_pos;

  bxb_sched_frame #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .load_done     (load_done),
      .load_free     (load_free),
      .load_claim    (load_claim),
      .load_release  (load_release),
      .load_limit    (load_limit),
      .load_free_idle(load_free_idle),
      .abort_valid   (abort_valid),
      .abort_seq     (abort_seq),
      .cfg           (cfg),
      .half          (half),
      .frame_start   (frame_start),
      .frame_clear   (frame_clear),
      .run           (run),
      .stop          (stop),
      .table_start   (table_start),
      .table_code    (table_code),
      .table_slot    (table_slot),
      .table_done    (table_done),
      .issue         (issue),
      .group_done    (group_done),
      .zero_valid    (zero_valid),
      .zero_all      (zero_all),
      .zero_wait     (zero_wait),
      .synd_busy     (synd_busy),
      .tracker_empty (tracker_empty),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .out_half_busy (out_half_busy),
      .soft_start    (soft_start),
      .soft_abort    (soft_abort),
      .soft_done     (soft_done),
      .readout_end   (readout_end),
      .sym_active    (sym_active),
      .sym_half      (sym_half),
      .sym_pos       (sym_pos)
  );

  assign dec_clear   = frame_clear;
  assign mode.field  = cfg.field;
  assign mode.nm     = cfg.nm;
  assign mode.offset = cfg.offset;
  assign mode.minmax = cfg.minmax;

  // ==========================================================================
  // Code tables
  // ==========================================================================
  row_info_t                row_table    [CFG.mb_max];
  col_slot_t                col_table    [CFG.nb_max] [3];
  logic      [         1:0] col_dv       [CFG.nb_max];
  logic      [SYMIDX_W-1:0] col_node_base[CFG.nb_max];
  logic      [SYMIDX_W-1:0] col_edge_base[CFG.nb_max];

  bxb_sched_table #(
      .CFG     (CFG),
      .ct_req_t(ct_req_t),
      .ct_rsp_t(ct_rsp_t)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (table_start),
      .code         (table_code),
      .slot         (table_slot),
      .mb           (job.info.mb),
      .done         (table_done),
      .ct_req_valid (ct_req_valid),
      .ct_req       (ct_req),
      .ct_rsp_valid (ct_rsp_valid),
      .ct_rsp       (ct_rsp),
      .row_table    (row_table),
      .col_table    (col_table),
      .col_dv       (col_dv),
      .col_node_base(col_node_base),
      .col_edge_base(col_edge_base)
  );

  // ==========================================================================
  // Issue and hazards
  // ==========================================================================
  logic                    need_load;
  port_addr_t              need_addr          [CFG.ports];
  logic       [  DC_W-1:0] need_dc;
  logic                    conflict;
  logic                    clear_valid;
  port_addr_t              clear_addr;
  logic                    group_need_load;
  port_addr_t              group_need_addr    [CFG.ports];
  logic       [  DC_W-1:0] group_need_dc;
  logic                    group_mem_rd_valid;
  rd_req_t                 group_mem_rd_req   [    LANES];
  logic                    group_rd_valid;
  logic       [LANE_W-1:0] group_rd_rot;
  rd_ctl_t                 group_rd_ctl;
  tag_t                    group_rd_tag;
  logic                    write_clear_valid;
  port_addr_t              write_clear_addr;

  bxb_sched_issue #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .tag_t   (tag_t)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .frame_start (frame_start),
      .run         (run),
      .stop        (stop),
      .cfg         (cfg),
      .row_table   (row_table),
      .cnp_credit  (cnp_credit),
      .issue       (issue),
      .all_issued  (all_issued),
      .need_load   (group_need_load),
      .need_addr   (group_need_addr),
      .need_dc     (group_need_dc),
      .conflict    (conflict),
      .mem_rd_valid(group_mem_rd_valid),
      .mem_rd_req  (group_mem_rd_req),
      .rd_valid    (group_rd_valid),
      .rd_rot      (group_rd_rot),
      .rd_ctl      (group_rd_ctl),
      .rd_tag      (group_rd_tag)
  );

  // ==========================================================================
  // Soft pass
  // ==========================================================================
  logic       soft_need_load;
  port_addr_t soft_need_addr;
  logic       soft_issue;
  logic       soft_clear_valid;
  port_addr_t soft_clear_addr;
  logic       soft_mem_rd_valid;
  rd_req_t    soft_mem_rd_req   [LANES];
  logic       soft_rd_valid;
  rd_ctl_t    soft_rd_ctl;
  tag_t       soft_rd_tag;

  bxb_sched_soft #(
      .CFG          (CFG),
      .rd_req_t     (rd_req_t),
      .soft_wr_req_t(soft_wr_req_t),
      .tag_t        (tag_t)
  ) u_soft (
      .clk          (clk),
      .rst_n        (rst_n),
      .soft_start   (soft_start),
      .soft_abort   (soft_abort),
      .soft_done    (soft_done),
      .busy         (soft_busy),
      .cfg          (cfg),
      .col_dv       (col_dv),
      .col_node_base(col_node_base),
      .col_edge_base(col_edge_base),
      .need_load    (soft_need_load),
      .need_addr    (soft_need_addr),
      .conflict     (conflict),
      .issue        (soft_issue),
      .clear_valid  (soft_clear_valid),
      .clear_addr   (soft_clear_addr),
      .tracker_empty(tracker_empty),
      .mem_rd_valid (soft_mem_rd_valid),
      .mem_rd_req   (soft_mem_rd_req),
      .rd_valid     (soft_rd_valid),
      .rd_ctl       (soft_rd_ctl),
      .rd_tag       (soft_rd_tag),
      .soft_wr_valid(soft_wr_valid),
      .soft_wr_req  (soft_wr_req)
  );

  // The soft pass starts after the frame has drained, so the group issue is
  // idle for its whole length and the two share the tracker and the reads.
  assign need_load = group_need_load || soft_need_load;
  assign need_dc   = soft_busy ? DC_W'(1) : group_need_dc;

  always_comb begin
    need_addr = group_need_addr;
    if (soft_busy) begin
      need_addr[0] = soft_need_addr;
    end
  end

  assign clear_valid  = write_clear_valid || soft_clear_valid;
  assign clear_addr   = soft_clear_valid ? soft_clear_addr : write_clear_addr;

  assign mem_rd_valid = group_mem_rd_valid || soft_mem_rd_valid;
  assign mem_rd_req   = soft_busy ? soft_mem_rd_req : group_mem_rd_req;
  assign rd_valid     = group_rd_valid || soft_rd_valid;
  assign rd_rot       = soft_busy ? '0 : group_rd_rot;
  assign rd_ctl       = soft_busy ? soft_rd_ctl : group_rd_ctl;
  assign rd_tag       = soft_busy ? soft_rd_tag : group_rd_tag;

  bxb_sched_hazard #(
      .CFG(CFG)
  ) u_hazard (
      .clk        (clk),
      .rst_n      (rst_n),
      .need_load  (need_load),
      .need_addr  (need_addr),
      .need_dc    (need_dc),
      .conflict   (conflict),
      .set        (issue || soft_issue),
      .clear_valid(clear_valid),
      .clear_addr (clear_addr),
      .empty      (tracker_empty)
  );

  // ==========================================================================
  // Write slot
  // ==========================================================================
  logic                   upd_valid;
  port_addr_t             upd_addr;
  logic       [COL_W-1:0] upd_col;
  logic       [      1:0] upd_dv;
  logic                   upd_mark;

  bxb_sched_write #(
      .CFG     (CFG),
      .wr_req_t(wr_req_t),
      .tag_t   (tag_t)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .squash      (stop),
      .cfg         (cfg),
      .row_table   (row_table),
      .cnp_valid   (cnp_out_valid),
      .cnp_ready   (cnp_out_ready),
      .cnp_port    (cnp_out_port),
      .cnp_tag     (cnp_out_tag),
      .cnp_first   (cnp_out_first),
      .cnp_last    (cnp_out_last),
      .div_valid   (div_valid),
      .div_h       (div_h),
      .div_rot     (div_rot),
      .mem_wr_valid(mem_wr_valid),
      .mem_wr_req  (mem_wr_req),
      .clear_valid (write_clear_valid),
      .clear_addr  (write_clear_addr),
      .group_done  (group_done),
      .upd_valid   (upd_valid),
      .upd_addr    (upd_addr),
      .upd_col     (upd_col),
      .upd_dv      (upd_dv),
      .upd_mark    (upd_mark),
      .zero_valid  (zero_valid),
      .zero_wait   (zero_wait)
  );

  // ==========================================================================
  // Syndrome
  // ==========================================================================
  bxb_sched_synd #(
      .CFG(CFG)
  ) u_synd (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (frame_clear),
      .cfg        (cfg),
      .col_table  (col_table),
      .upd_valid  (upd_valid),
      .upd_addr   (upd_addr),
      .upd_col    (upd_col),
      .upd_dv     (upd_dv),
      .upd_mark   (upd_mark),
      .delta_valid(delta_valid),
      .delta      (delta),
      .zero_valid (zero_valid),
      .zero_all   (zero_all),
      .busy       (synd_busy)
  );

  // ==========================================================================
  // Output stage
  // ==========================================================================
  bxb_sched_out #(
      .CFG         (CFG),
      .result_t    (result_t),
      .dma_cmd_t   (dma_cmd_t),
      .dma_wdata_t (dma_wdata_t),
      .dma_wrsp_t  (dma_wrsp_t),
      .sym_rd_req_t(sym_rd_req_t)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .rec_valid          (rec_valid),
      .rec_ready          (rec_ready),
      .rec                (rec),
      .half_busy          (out_half_busy),
      .out_half           (out_half),
      .out_rd_valid       (out_rd_valid),
      .out_rd_word        (out_rd_word),
      .out_rd_sym         (out_rd_sym),
      .dma_cmd_valid      (dma_cmd_valid),
      .dma_cmd_ready      (dma_cmd_ready),
      .dma_cmd            (dma_cmd),
      .dma_wdata_valid    (dma_wdata_valid),
      .dma_wdata_ready    (dma_wdata_ready),
      .dma_wdata          (dma_wdata),
      .dma_wrsp_valid     (dma_wrsp_valid),
      .dma_wrsp_ready     (dma_wrsp_ready),
      .dma_wrsp           (dma_wrsp),
      .readout_end        (readout_end),
      .sym_active         (sym_active),
      .sym_half           (sym_half),
      .sym_pos            (sym_pos),
      .sym_rd_valid       (sym_rd_valid),
      .sym_rd_req         (sym_rd_req),
      .sym_rd_entries     (sym_rd_entries),
      .sym_rd_rec         (sym_rd_rec),
      .sym_dma_cmd_valid  (sym_dma_cmd_valid),
      .sym_dma_cmd_ready  (sym_dma_cmd_ready),
      .sym_dma_cmd        (sym_dma_cmd),
      .sym_dma_wdata_valid(sym_dma_wdata_valid),
      .sym_dma_wdata_ready(sym_dma_wdata_ready),
      .sym_dma_wdata      (sym_dma_wdata),
      .sym_dma_wrsp_valid (sym_dma_wrsp_valid),
      .sym_dma_wrsp_ready (sym_dma_wrsp_ready),
      .sym_dma_wrsp       (sym_dma_wrsp),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Groups issued in the frame
  int unsigned issued;
  int unsigned frame_groups;

  assign frame_groups = 32'(cfg.iters) * 32'(cfg.mb) * 32'(circulant_blocks(cfg.zsel, LANE_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= 0;
    end else if (frame_start) begin
      issued <= 0;
    end else if (issue) begin
      issued <= issued + 1;
    end
  end

  // Node owners, from the memory traffic alone
  // Each read beat of a node is owed a write beat. A first beat that reads a
  // node still owed by an earlier group reads a message before its update.
  // Squashed writes never come, so every frame and its soft pass start clear.
  localparam int unsigned NODES = CFG.n_max / LANES;
  localparam int unsigned NODE_W = $clog2(NODES);
  localparam int unsigned OWED_W = 2;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_owner
    logic [OWED_W-1:0] owed     [NODES];
    logic [NODE_W-1:0] rd_node;
    logic [NODE_W-1:0] wr_node;

    logic              wr_valid;

    // A soft write pays for the read of its beat as a decode write does
    assign wr_valid = mem_wr_valid || soft_wr_valid;
    assign rd_node  = NODE_W'(mem_rd_req[bank].node);
    assign wr_node  = NODE_W'(soft_wr_valid ? soft_wr_req.node : mem_wr_req[bank].node);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed <= '{default: '0};
      end else if (frame_start || soft_start) begin
        owed <= '{default: '0};
      end else begin
        if (mem_rd_valid) begin
          owed[rd_node] <= owed[rd_node] + 1'b1;
        end
        if (wr_valid) begin
          owed[wr_node] <= owed[wr_node] - 1'b1;
        end
        if (mem_rd_valid && wr_valid && rd_node == wr_node) begin
          owed[rd_node] <= owed[rd_node];
        end
      end
    end

    // Sampling the reset in disable iff is not a synchronous use of it
    /* verilator lint_off SYNCASYNCNET */
    a_node_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (mem_rd_valid && !mem_rd_req[bank].beat) |-> (owed[rd_node] == '0))
    else
      $error("bxb_sched: bank %0d reads node %0d before its last write", bank, $sampled(rd_node));

    a_write_owed :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (owed[wr_node] != '0))
    else $error("bxb_sched: bank %0d writes node %0d that was not read", bank, $sampled(wr_node));
    /* verilator lint_on SYNCASYNCNET */
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_drained_tracker_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid && job_ready) |-> tracker_empty)
  else $error("bxb_sched: new frame with pending nodes of the last one");

  a_groups_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (issued < frame_groups))
  else $error("bxb_sched: more than the %0d groups of the frame issued", $sampled(frame_groups));

  a_all_issued_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (all_issued && !frame_start) |-> (issued == frame_groups))
  else $error("bxb_sched: iteration limit reached after %0d groups", $sampled(issued));

  a_soft_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_busy |-> !(issue || group_need_load || group_mem_rd_valid || group_rd_valid ||
      write_clear_valid || mem_wr_valid))
  else $error("bxb_sched: group traffic during the soft pass");

  a_soft_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) soft_wr_valid |-> !mem_wr_valid)
  else $error("bxb_sched: soft write and decode write in one cycle");

  a_result_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_valid && !result_ready) |=> result_valid)
  else $error("bxb_sched: result withdrawn");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
