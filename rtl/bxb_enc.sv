// ============================================================================
// bxb_enc.sv : systematic encoder for dual-diagonal codes
// ============================================================================

module bxb_enc
  import bxb_pkg::*;
  import bxb_enc_pkg::*;
#(
    parameter cfg_t CFG         = CFG_DEFAULT,
    parameter type  job_t       = bxb_pkg::enc_job_t,
    parameter type  result_t    = bxb_pkg::enc_result_t,
    parameter type  ct_req_t    = bxb_pkg::enc_ct_req_t,
    parameter type  ct_rsp_t    = bxb_pkg::enc_ct_rsp_t,
    parameter type  dma_cmd_t   = bxb_pkg::dma_cmd_t,
    parameter type  dma_rdata_t = bxb_pkg::dma_rdata_t,
    parameter type  dma_wdata_t = bxb_pkg::dma_wdata_t,
    parameter type  dma_wrsp_t  = bxb_pkg::dma_wrsp_t
) (
    input logic clk,
    input logic rst_n,

    // Jobs and aborts
    input  logic             job_valid,
    output logic             job_ready,
    input  job_t             job,
    input  logic             job_aborted,
    input  logic             abort_valid,
    input  logic [SEQ_W-1:0] abort_seq,

    // Code table
    output logic    ct_req_valid,
    input  logic    ct_req_ready,
    output ct_req_t ct_req,
    input  logic    ct_rsp_valid,
    input  ct_rsp_t ct_rsp,

    // DMA read client
    output logic       rd_cmd_valid,
    input  logic       rd_cmd_ready,
    output dma_cmd_t   rd_cmd,
    input  logic       rd_data_valid,
    output logic       rd_data_ready,
    input  dma_rdata_t rd_data,

    // DMA write client
    output logic       wr_cmd_valid,
    input  logic       wr_cmd_ready,
    output dma_cmd_t   wr_cmd,
    output logic       wr_data_valid,
    input  logic       wr_data_ready,
    output dma_wdata_t wr_data,
    input  logic       wr_rsp_valid,
    output logic       wr_rsp_ready,
    input  dma_wrsp_t  wr_rsp,

    // Results
    output logic    result_valid,
    input  logic    result_ready,
    output result_t result
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned SETS = ENC_SETS;
  localparam int unsigned BEAT_SYMS = AXI_DATA_W / SYM_W;
  // Row weight <= ports and column weight >= 2 give K <= N (1 - 2 / ports)
  localparam int unsigned INFO_WORDS = (CFG.n_max / BEAT_SYMS) * (CFG.ports - 2) / CFG.ports;
  localparam int unsigned SUM_WORDS = CFG.n_max / BEAT_SYMS - 1;
  localparam int unsigned INFO_DEPTH = SETS * INFO_WORDS;
  localparam int unsigned SUM_DEPTH = SETS * SUM_WORDS;
  localparam int unsigned INFO_ADDR_W = $clog2(INFO_DEPTH);
  localparam int unsigned SUM_ADDR_W = $clog2(SUM_DEPTH);
  localparam int unsigned ROWS_MAX = CFG.mb_max;
  localparam int unsigned RESULTS = 4;
  localparam int unsigned RESULTS_W = $clog2(RESULTS + 1);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    status_e          status;
    logic             expect_rsp;
  } pending_t;

  // Pointers never pass SETS - 1, and the clamp lets synthesis see that
  function automatic set_t in_range(input set_t set);
    return (32'(set) < SETS) ? set : '0;
  endfunction

  function automatic set_t next_set(input set_t set);
    return (32'(set) == SETS - 1) ? '0 : set + 1'b1;
  endfunction

  // ==========================================================================
  // Per-set state
  // ==========================================================================
  logic                         live;
  job_t                         set_job       [SETS];
  logic       [DMA_BEATS_W-1:0] set_info_beats[SETS];
  logic       [DMA_BEATS_W-1:0] set_beats     [SETS];
  enc_solve_t                   set_parity    [SETS];
  coef_t                        set_coef      [SETS] [ROWS_MAX];
  logic       [       SETS-1:0] busy;
  logic       [       SETS-1:0] cmd_sent;
  logic       [       SETS-1:0] in_done;
  logic       [       SETS-1:0] read_err;
  logic       [       SETS-1:0] aborted;
  logic       [       SETS-1:0] no_read;
  logic       [       SETS-1:0] skip;
  logic       [       SETS-1:0] rows_taken;
  logic       [       SETS-1:0] pass1_done;
  logic       [       SETS-1:0] seed_done_q;
  logic       [       SETS-1:0] walk_done_q;
  logic       [       SETS-1:0] taken;
  set_t                         alloc_ptr;
  set_t                         cmd_ptr;
  set_t                         data_ptr;
  set_t                         rows_ptr;
  set_t                         pass1_ptr;
  set_t                         seed_ptr;
  set_t                         walk_ptr;
  set_t                         emit_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // Blocks of a circulant and information beats of a job
  logic [        GRP_W:0] job_groups;
  logic [DMA_BEATS_W-1:0] job_info_beats;
  logic [DMA_BEATS_W-1:0] job_beats;

  assign job_groups = groups(job.info.zsel);
  assign job_info_beats = DMA_BEATS_W'(job.info.nb - (COL_W + 1)'(job.info.mb))
                        * DMA_BEATS_W'(job_groups);
  assign job_beats = DMA_BEATS_W'(job.info.nb) * DMA_BEATS_W'(job_groups);
  assign job_ready = live && !busy[in_range(alloc_ptr)];

  // ==========================================================================
  // Input stage
  // ==========================================================================
  logic                     info_wr_en;
  logic   [INFO_ADDR_W-1:0] info_wr_addr;
  lanes_t                   info_wr_data;
  logic   [DMA_BEATS_W-1:0] data_beat;
  logic                     data_last;
  logic                     cmd_skip;
  set_t                     cmd_set;

  assign cmd_set = in_range(cmd_ptr);
  assign rd_cmd_valid = busy[cmd_set] && !cmd_sent[cmd_set] && !no_read[cmd_set];
  assign rd_data_ready = live;

  // A job aborted before its take passes both read pointers without a
  // command. It waits until every earlier beat has arrived, so that no beat
  // can be counted against it.
  assign cmd_skip = busy[cmd_set] && !cmd_sent[cmd_set] && no_read[cmd_set] && (data_ptr == cmd_ptr);

  always_comb begin
    rd_cmd       = '0;
    rd_cmd.addr  = set_job[in_range(cmd_ptr)].info_addr;
    rd_cmd.beats = set_info_beats[in_range(cmd_ptr)];
  end

  assign data_last = (data_beat == set_info_beats[in_range(data_ptr)] - 1'b1);
  assign info_wr_en = rd_data_valid && rd_data_ready;
  assign info_wr_addr = INFO_ADDR_W'(data_ptr) * INFO_ADDR_W'(INFO_WORDS) + INFO_ADDR_W'(data_beat);
  assign info_wr_data = mask_lanes(lanes_t'(rd_data.data), set_job[in_range(data_ptr)].info.field);

  // ==========================================================================
  // Code-table rows
  // ==========================================================================
  logic                   rows_start_valid;
  logic                   rows_start_ready;
  logic                   row_valid;
  logic                   row_ready;
  enc_row_t               row;
  logic                   coef_wr;
  set_t                   coef_wr_set;
  logic       [ROW_W-1:0] coef_wr_row;
  coef_t                  coef_wr_data;
  logic                   parity_wr;
  set_t                   parity_wr_set;
  enc_solve_t             parity_wr_data;

  assign rows_start_valid = busy[in_range(rows_ptr)] && !rows_taken[in_range(rows_ptr)];

  bxb_enc_rows #(
      .CFG     (CFG),
      .ct_req_t(ct_req_t),
      .ct_rsp_t(ct_rsp_t)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (rows_start_valid),
      .start_ready (rows_start_ready),
      .start_set   (rows_ptr),
      .start_code  (set_job[in_range(rows_ptr)].code),
      .start_slot  (set_job[in_range(rows_ptr)].slot),
      .start_mb    (set_job[in_range(rows_ptr)].info.mb),
      .start_nb    (set_job[in_range(rows_ptr)].info.nb),
      .ct_req_valid(ct_req_valid),
      .ct_req_ready(ct_req_ready),
      .ct_req      (ct_req),
      .ct_rsp_valid(ct_rsp_valid),
      .ct_rsp      (ct_rsp),
      .row_valid   (row_valid),
      .row_ready   (row_ready),
      .row         (row),
      .coef_wr     (coef_wr),
      .coef_set    (coef_wr_set),
      .coef_row    (coef_wr_row),
      .coef        (coef_wr_data),
      .parity_wr   (parity_wr),
      .parity_set  (parity_wr_set),
      .parity      (parity_wr_data)
  );

  // ==========================================================================
  // Information and sum memories
  // ==========================================================================
  logic                     pass1_rd_req;
  logic   [INFO_ADDR_W-1:0] pass1_rd_addr;
  logic                     emit_info_rd;
  logic   [INFO_ADDR_W-1:0] emit_info_addr;
  logic   [ SUM_ADDR_W-1:0] emit_sum_addr;
  logic                     emit_sum_rd;
  lanes_t                   info_rd_data;
  logic                     sum_wr_en;
  logic   [ SUM_ADDR_W-1:0] sum_wr_addr;
  lanes_t                   sum_wr_data;
  lanes_t                   sum_rd_data;

  bxb_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (info_wr_en),
      .wr_addr(info_wr_addr),
      .wr_data(info_wr_data),
      .rd_en  (emit_info_rd || pass1_rd_req),
      .rd_addr(emit_info_rd ? emit_info_addr : pass1_rd_addr),
      .rd_data(info_rd_data)
  );

  bxb_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SUM_DEPTH)
  ) u_sums (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (sum_wr_en),
      .wr_addr(sum_wr_addr),
      .wr_data(sum_wr_data),
      .rd_en  (emit_sum_rd),
      .rd_addr(emit_sum_addr),
      .rd_data(sum_rd_data)
  );

  // ==========================================================================
  // Weighted sum S and first parity block p0, flops
  // ==========================================================================
  lanes_t ws_mem[SETS][GRP_MAX];
  lanes_t p0_mem[SETS][GRP_MAX];
  logic ws_wr_en;
  set_t ws_set;
  grp_t ws_group;
  lanes_t ws_wr_data;
  set_t seed_rd_set;
  zidx_t seed_rd_index;
  set_t walk_rd_set;
  zidx_t walk_rd_index;
  logic p0_wr_en;
  set_t p0_wr_set;
  zidx_t p0_wr_index;
  sym_t p0_wr_data;
  set_t p0_rd_set;
  grp_t p0_lo_word;
  grp_t p0_hi_word;

  always_ff @(posedge clk) begin
    if (ws_wr_en) begin
      ws_mem[in_range(ws_set)][ws_group] <= ws_wr_data;
    end
    if (p0_wr_en) begin
      p0_mem[in_range(p0_wr_set)][p0_wr_index[ZIDX_W-1:LANE_W]][p0_wr_index[LANE_W-1:0]] <=
          p0_wr_data;
    end
  end

  // ==========================================================================
  // Pass 1
  // ==========================================================================
  logic pass1_active;
  logic pass1_start;
  logic pass1_done_pulse;
  logic pass1_grant;

  assign pass1_start = !pass1_active && in_done[in_range(
      pass1_ptr
  )] && !pass1_done[in_range(
      pass1_ptr
  )];
  assign pass1_grant = !emit_info_rd;

  bxb_enc_pass1 #(
      .INFO_WORDS(INFO_WORDS),
      .SUM_WORDS (SUM_WORDS)
  ) u_pass1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (pass1_start),
      .start_set    (pass1_ptr),
      .start_skip   (aborted[in_range(pass1_ptr)] || read_err[in_range(pass1_ptr)]),
      .start_field  (set_job[in_range(pass1_ptr)].info.field),
      .start_zsel   (set_job[in_range(pass1_ptr)].info.zsel),
      .done         (pass1_done_pulse),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row          (row),
      .info_rd_req  (pass1_rd_req),
      .info_rd_addr (pass1_rd_addr),
      .info_rd_grant(pass1_grant),
      .info_rd_data (info_rd_data),
      .sum_wr_en    (sum_wr_en),
      .sum_wr_addr  (sum_wr_addr),
      .sum_wr_data  (sum_wr_data),
      .ws_wr_en     (ws_wr_en),
      .ws_set       (ws_set),
      .ws_group     (ws_group),
      .ws_rd_data   (ws_mem[in_range(ws_set)][ws_group]),
      .ws_wr_data   (ws_wr_data)
  );

  // ==========================================================================
  // Seed and walk
  // ==========================================================================
  logic seed_active;
  logic seed_start;
  logic seed_done_pulse;
  logic walk_active;
  logic walk_start;
  logic walk_done_pulse;

  assign seed_start = !seed_active && pass1_done[in_range(
      seed_ptr
  )] && !seed_done_q[in_range(
      seed_ptr
  )];
  assign walk_start = !walk_active && pass1_done[in_range(
      walk_ptr
  )] && !walk_done_q[in_range(
      walk_ptr
  )];

  bxb_enc_solve u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .seed_start(seed_start),
      .seed_set(seed_ptr),
      .seed_skip(skip[in_range(seed_ptr)]),
      .seed_field(set_job[in_range(seed_ptr)].info.field),
      .seed_zsel(set_job[in_range(seed_ptr)].info.zsel),
      .seed_parity(set_parity[in_range(seed_ptr)]),
      .seed_done(seed_done_pulse),
      .seed_rd_set(seed_rd_set),
      .seed_rd_index(seed_rd_index),
      .seed_rd_data(ws_mem[in_range(
          seed_rd_set
      )][seed_rd_index[ZIDX_W-1:LANE_W]][seed_rd_index[LANE_W-1:0]]),
      .walk_start(walk_start),
      .walk_set(walk_ptr),
      .walk_skip(skip[in_range(walk_ptr)]),
      .walk_field(set_job[in_range(walk_ptr)].info.field),
      .walk_zsel(set_job[in_range(walk_ptr)].info.zsel),
      .walk_parity(set_parity[in_range(walk_ptr)]),
      .walk_done(walk_done_pulse),
      .walk_rd_set(walk_rd_set),
      .walk_rd_index(walk_rd_index),
      .walk_rd_data(ws_mem[in_range(
          walk_rd_set
      )][walk_rd_index[ZIDX_W-1:LANE_W]][walk_rd_index[LANE_W-1:0]]),
      .p0_wr_en(p0_wr_en),
      .p0_wr_set(p0_wr_set),
      .p0_wr_index(p0_wr_index),
      .p0_wr_data(p0_wr_data)
  );

  // ==========================================================================
  // Output stage
  // ==========================================================================
  logic                     emit_active;
  logic                     emit_start;
  logic                     emit_skip;
  logic                     emit_done;
  set_t                     emit_coef_set;
  logic     [    ROW_W-1:0] emit_coef_row;
  logic                     result_push;
  logic                     result_push_ready;
  pending_t                 result_in;
  logic                     result_head_valid;
  logic                     result_pop;
  pending_t                 result_head;
  logic     [RESULTS_W-1:0] result_count;
  pending_t                 emit_result;

  assign emit_skip = aborted[in_range(emit_ptr)] || read_err[in_range(emit_ptr)];
  // The result FIFO is checked at the start, as only the output stage pushes
  assign emit_start = !emit_active && walk_done_q[in_range(
      emit_ptr
  )] && !taken[in_range(
      emit_ptr
  )] && (32'(result_count) < RESULTS);

  bxb_enc_emit #(
      .INFO_WORDS (INFO_WORDS),
      .SUM_WORDS  (SUM_WORDS),
      .dma_cmd_t  (dma_cmd_t),
      .dma_wdata_t(dma_wdata_t)
  ) u_emit (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (emit_start),
      .start_set       (emit_ptr),
      .start_skip      (emit_skip),
      .start_field     (set_job[in_range(emit_ptr)].info.field),
      .start_zsel      (set_job[in_range(emit_ptr)].info.zsel),
      .start_mb        (set_job[in_range(emit_ptr)].info.mb),
      .start_info_beats(set_info_beats[in_range(emit_ptr)]),
      .start_beats     (set_beats[in_range(emit_ptr)]),
      .start_addr      (set_job[in_range(emit_ptr)].cw_addr),
      .done            (emit_done),
      .info_rd_en      (emit_info_rd),
      .info_rd_addr    (emit_info_addr),
      .info_rd_data    (info_rd_data),
      .sum_rd_en       (emit_sum_rd),
      .sum_rd_addr     (emit_sum_addr),
      .sum_rd_data     (sum_rd_data),
      .p0_set          (p0_rd_set),
      .p0_lo_word      (p0_lo_word),
      .p0_hi_word      (p0_hi_word),
      .p0_lo           (p0_mem[in_range(p0_rd_set)][p0_lo_word]),
      .p0_hi           (p0_mem[in_range(p0_rd_set)][p0_hi_word]),
      .coef_set        (emit_coef_set),
      .coef_row        (emit_coef_row),
      .coef            (set_coef[in_range(emit_coef_set)][emit_coef_row]),
      .wr_cmd_valid    (wr_cmd_valid),
      .wr_cmd_ready    (wr_cmd_ready),
      .wr_cmd          (wr_cmd),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data)
  );

  // ==========================================================================
  // Set bookkeeping
  // ==========================================================================
  logic [SETS-1:0] abort_hit;
  logic            intake_aborted;

  assign intake_aborted = job_aborted || (abort_valid && (abort_seq == job.seq));

  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      abort_hit[set] = abort_valid && busy[set] && !taken[set] && (set_job[set].seq == abort_seq);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy         <= '0;
      cmd_sent     <= '0;
      in_done      <= '0;
      read_err     <= '0;
      aborted      <= '0;
      no_read      <= '0;
      skip         <= '0;
      rows_taken   <= '0;
      pass1_done   <= '0;
      seed_done_q  <= '0;
      walk_done_q  <= '0;
      taken        <= '0;
      alloc_ptr    <= '0;
      cmd_ptr      <= '0;
      data_ptr     <= '0;
      rows_ptr     <= '0;
      pass1_ptr    <= '0;
      seed_ptr     <= '0;
      walk_ptr     <= '0;
      emit_ptr     <= '0;
      data_beat    <= '0;
      pass1_active <= 1'b0;
      seed_active  <= 1'b0;
      walk_active  <= 1'b0;
      emit_active  <= 1'b0;
      emit_result  <= '0;
      for (int unsigned set = 0; set < SETS; set++) begin
        set_job[set]        <= '0;
        set_info_beats[set] <= '0;
        set_beats[set]      <= '0;
        set_parity[set]     <= '0;
      end
    end else begin
      aborted <= aborted | abort_hit;

      // Job intake
      if (job_valid && job_ready) begin
        busy[in_range(alloc_ptr)]           <= 1'b1;
        aborted[in_range(alloc_ptr)]        <= intake_aborted;
        no_read[in_range(alloc_ptr)]        <= job_aborted;
        set_job[in_range(alloc_ptr)]        <= job;
        set_info_beats[in_range(alloc_ptr)] <= job_info_beats;
        set_beats[in_range(alloc_ptr)]      <= job_beats;
        alloc_ptr                           <= next_set(alloc_ptr);
      end

      // Information read
      if (rd_cmd_valid && rd_cmd_ready) begin
        cmd_sent[in_range(cmd_ptr)] <= 1'b1;
        cmd_ptr                     <= next_set(cmd_ptr);
      end
      if (rd_data_valid && rd_data_ready) begin
        if (rd_data.err) begin
          read_err[in_range(data_ptr)] <= 1'b1;
        end
        if (data_last) begin
          in_done[in_range(data_ptr)] <= 1'b1;
          data_ptr                    <= next_set(data_ptr);
          data_beat                   <= '0;
        end else begin
          data_beat <= data_beat + 1'b1;
        end
      end
      if (cmd_skip) begin
        cmd_sent[in_range(cmd_ptr)] <= 1'b1;
        in_done[in_range(cmd_ptr)]  <= 1'b1;
        cmd_ptr                     <= next_set(cmd_ptr);
        data_ptr                    <= next_set(data_ptr);
      end

      // Rows
      if (rows_start_valid && rows_start_ready) begin
        rows_taken[in_range(rows_ptr)] <= 1'b1;
        rows_ptr                       <= next_set(rows_ptr);
      end
      if (parity_wr) begin
        set_parity[in_range(parity_wr_set)] <= parity_wr_data;
      end

      // Pass 1, the skip decision is taken once here
      if (pass1_start) begin
        pass1_active    <= 1'b1;
        skip[in_range(pass1_ptr)] <= aborted[in_range(pass1_ptr)] || read_err[in_range(pass1_ptr)];
      end
      if (pass1_done_pulse) begin
        pass1_active                    <= 1'b0;
        pass1_done[in_range(pass1_ptr)] <= 1'b1;
        pass1_ptr                       <= next_set(pass1_ptr);
      end

      // Solve
      if (seed_start) begin
        seed_active <= 1'b1;
      end
      if (seed_done_pulse) begin
        seed_active                     <= 1'b0;
        seed_done_q[in_range(seed_ptr)] <= 1'b1;
        seed_ptr                        <= next_set(seed_ptr);
      end
      if (walk_start) begin
        walk_active <= 1'b1;
      end
      if (walk_done_pulse) begin
        walk_active                     <= 1'b0;
        walk_done_q[in_range(walk_ptr)] <= 1'b1;
        walk_ptr                        <= next_set(walk_ptr);
      end

      // Output, then the set is free
      if (emit_start) begin
        emit_active <= 1'b1;
        taken[in_range(emit_ptr)] <= 1'b1;
        emit_result.seq <= set_job[in_range(emit_ptr)].seq;
        emit_result.expect_rsp <= !emit_skip;
        emit_result.status <= aborted[in_range(
            emit_ptr
        )] ? ST_ABORTED : read_err[in_range(
            emit_ptr
        )] ? ST_BUS_ERR : ST_OK;
      end
      if (emit_done) begin
        emit_active                     <= 1'b0;
        busy[in_range(emit_ptr)]        <= 1'b0;
        cmd_sent[in_range(emit_ptr)]    <= 1'b0;
        in_done[in_range(emit_ptr)]     <= 1'b0;
        read_err[in_range(emit_ptr)]    <= 1'b0;
        aborted[in_range(emit_ptr)]     <= 1'b0;
        no_read[in_range(emit_ptr)]     <= 1'b0;
        skip[in_range(emit_ptr)]        <= 1'b0;
        rows_taken[in_range(emit_ptr)]  <= 1'b0;
        pass1_done[in_range(emit_ptr)]  <= 1'b0;
        seed_done_q[in_range(emit_ptr)] <= 1'b0;
        walk_done_q[in_range(emit_ptr)] <= 1'b0;
        taken[in_range(emit_ptr)]       <= 1'b0;
        emit_ptr                        <= next_set(emit_ptr);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coef_wr) begin
      set_coef[in_range(coef_wr_set)][coef_wr_row] <= coef_wr_data;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  logic result_load;

  assign result_push = emit_done;
  assign result_in   = emit_result;

  bxb_fifo #(
      .T    (pending_t),
      .DEPTH(RESULTS)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_push),
      .in_ready (result_push_ready),
      .in_data  (result_in),
      .out_valid(result_head_valid),
      .out_ready(result_pop),
      .out_data (result_head),
      .count    (result_count)
  );

  assign result_load  = result_head_valid && (!result_head.expect_rsp || wr_rsp_valid)
                     && (!result_valid || result_ready);
  assign result_pop = result_load;
  assign wr_rsp_ready = result_load && result_head.expect_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result       <= '0;
    end else begin
      if (result_valid && result_ready) begin
        result_valid <= 1'b0;
      end
      if (result_load) begin
        result_valid  <= 1'b1;
        result.seq    <= result_head.seq;
        result.status <= (result_head.expect_rsp && wr_rsp.err) ? ST_BUS_ERR : result_head.status;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        job_valid,
        job_aborted,
        abort_valid,
        ct_req_ready,
        ct_rsp_valid,
        rd_cmd_ready,
        rd_data_valid,
        wr_cmd_ready,
        wr_data_ready,
        wr_rsp_valid,
        result_ready
      }
  ))
  else $error("bxb_enc: unknown control input");

  a_job_encodable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_valid && job_ready) |-> (job.info.valid && job.info.encodable))
  else $error("bxb_enc: job on a code that is not encodable");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> (busy[in_range(
      data_ptr
  )] && cmd_sent[in_range(
      data_ptr
  )] && !in_done[in_range(
      data_ptr
  )]))
  else $error("bxb_enc: information beat without a read command");

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_data_valid |-> (rd_data.last == data_last))
  else $error("bxb_enc: read command length and last beat disagree");

  logic [SETS-1:0] alloc_set;

  assign alloc_set = SETS'(1) << in_range(alloc_ptr);

  a_abort_before_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (job_valid && job_ready && job_aborted)
                   |=> ((aborted & no_read & $past(
      alloc_set
  )) != '0))
  else $error("bxb_enc: job aborted before its take did not start aborted");

  a_no_read_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) (no_read & ~aborted) == '0)
  else $error("bxb_enc: set without a read is not marked aborted");

  a_skip_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_skip |-> !rd_data_valid)
  else $error("bxb_enc: information beat while an aborted job passes the read stage");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_rsp_valid |-> (result_head_valid || emit_active))
  else $error("bxb_enc: write response without a codeword");

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_push_ready)
  else $error("bxb_enc: result FIFO overflow");

  a_rd_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rd_cmd_valid && !rd_cmd_ready) |=> (rd_cmd_valid && $stable(
      rd_cmd
  )))
  else $error("bxb_enc: read command withdrawn");

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (result_valid && !result_ready) |=> (result_valid && $stable(
      result
  )))
  else $error("bxb_enc: result changed while stalled");

  a_ports_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !live |-> !(job_ready || rd_data_ready || wr_rsp_ready
                                              || result_valid || rd_cmd_valid))
  else $error("bxb_enc: handshake in the first cycle after reset");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
