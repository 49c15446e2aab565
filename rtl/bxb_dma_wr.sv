// ============================================================================
// bxb_dma_wr.sv : AXI4 write engine with per-command B tracking
// ============================================================================

module bxb_dma_wr #(
    parameter  int unsigned CLIENTS       = 4,
    parameter  int unsigned CLIENT_BURSTS = 8,
    parameter  int unsigned ORDER_DEPTH   = 8,
    parameter  type         CMD_T         = bxb_pkg::dma_cmd_t,
    parameter  type         WDATA_T       = bxb_pkg::dma_wdata_t,
    parameter  type         WRSP_T        = bxb_pkg::dma_wrsp_t,
    localparam int unsigned ID_W          = bxb_pkg::AXI_ID_W,
    localparam int unsigned ADDR_W        = bxb_pkg::AXI_ADDR_W,
    localparam int unsigned DATA_W        = bxb_pkg::AXI_DATA_W,
    localparam int unsigned STRB_W        = DATA_W / 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                live,
    // Clients
    input  logic                cmd_valid    [CLIENTS],
    output logic                cmd_ready    [CLIENTS],
    input  CMD_T                cmd          [CLIENTS],
    input  logic                data_valid   [CLIENTS],
    output logic                data_ready   [CLIENTS],
    input  WDATA_T              data         [CLIENTS],
    output logic                rsp_valid    [CLIENTS],
    input  logic                rsp_ready    [CLIENTS],
    output WRSP_T               rsp          [CLIENTS],
    input  logic                abort        [CLIENTS],
    output logic                drained      [CLIENTS],
    output logic                busy         [CLIENTS],
    // AXI4 write channels
    output logic   [  ID_W-1:0] m_axi_awid,
    output logic   [ADDR_W-1:0] m_axi_awaddr,
    output logic   [       7:0] m_axi_awlen,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic   [DATA_W-1:0] m_axi_wdata,
    output logic   [STRB_W-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic   [  ID_W-1:0] m_axi_bid,
    /* verilator lint_off UNUSEDSIGNAL */
    // OKAY and EXOKAY are both success, so bit 0 carries nothing
    input  logic   [       1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready
);

  localparam int unsigned BEAT_W = bxb_pkg::DMA_LEN_W;
  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned TRACK_COUNT_W = $clog2(CLIENT_BURSTS + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [BEAT_W-1:0]   len;
    logic                cmd_last;
  } order_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_t;

  // Burst issue
  logic                       no_hold        [CLIENTS];
  logic                       split_busy     [CLIENTS];
  logic                       issue_room     [CLIENTS];
  logic   [      CLIENTS-1:0] issue_grant;
  logic   [     CLIENT_W-1:0] issue_client;
  logic                       issue;
  logic   [       BEAT_W-1:0] issue_len;
  logic                       issue_last;

  // W ordering
  logic                       order_in_ready;
  order_t                     order_in;
  logic                       order_valid;
  logic                       order_pop;
  order_t                     order_head;
  logic   [ORDER_COUNT_W-1:0] order_count;
  logic   [       BEAT_W-1:0] w_beat;
  logic                       w_source_valid;
  logic                       w_in_valid;
  logic                       w_in_ready;
  logic                       w_push;
  w_t                         w_in;
  w_t                         w_out;
  logic   [ORDER_COUNT_W-1:0] w_pending      [CLIENTS];

  // B tracking
  logic                       b_valid_q;
  logic   [         ID_W-1:0] b_id_q;
  logic                       b_err_q;
  logic   [     CLIENT_W-1:0] b_client;
  logic                       b_known;
  logic                       track_push     [CLIENTS];
  logic                       track_pop      [CLIENTS];
  logic                       track_in_ready [CLIENTS];
  logic                       track_valid    [CLIENTS];
  logic                       track_last     [CLIENTS];
  logic   [TRACK_COUNT_W-1:0] track_count    [CLIENTS];
  logic                       err_sum        [CLIENTS];
  logic                       rsp_push       [CLIENTS];
  logic                       rsp_in_ready   [CLIENTS];
  logic                       rsp_out_valid  [CLIENTS];
  logic                       rsp_pop        [CLIENTS];
  WRSP_T                      rsp_in         [CLIENTS];
  logic   [TRACK_COUNT_W-1:0] rsp_count      [CLIENTS];

  // ==========================================================================
  // Burst issue
  // ==========================================================================
  // A burst is issued only when its client offers data, so W is rarely left
  // waiting on a slow client.
  for (genvar client = 0; client < CLIENTS; client++) begin : g_room
    assign no_hold[client] = 1'b0;
    assign issue_room[client] = data_valid[client] &&
        ((32'(track_count[client]) + 32'(rsp_count[client])) < CLIENT_BURSTS) && order_in_ready;
  end

  bxb_dma_issue #(
      .CLIENTS(CLIENTS),
      .CMD_T  (CMD_T)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .hold        (no_hold),
      .abort       (abort),
      .busy        (split_busy),
      .room        (issue_room),
      .issue       (issue),
      .issue_grant (issue_grant),
      .issue_client(issue_client),
      .issue_len   (issue_len),
      .issue_last  (issue_last),
      .m_axi_aid   (m_axi_awid),
      .m_axi_aaddr (m_axi_awaddr),
      .m_axi_alen  (m_axi_awlen),
      .m_axi_avalid(m_axi_awvalid),
      .m_axi_aready(m_axi_awready)
  );

  always_comb begin
    order_in.client   = issue_client;
    order_in.len      = issue_len;
    order_in.cmd_last = issue_last;
  end

  // ==========================================================================
  // W data in AW order
  // ==========================================================================
  bxb_fifo #(
      .T    (order_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // Beats of an aborted client are replaced by beats with no strobes
  always_comb begin
    w_source_valid = abort[order_head.client] || data_valid[order_head.client];
    w_in.data      = '0;
    w_in.strb      = '0;
    if (!abort[order_head.client]) begin
      w_in.data = data[order_head.client].data;
      w_in.strb = '1;
    end
    w_in.last = (w_beat == order_head.len);
  end

  assign w_in_valid = order_valid && w_source_valid;
  assign w_push     = w_in_valid && w_in_ready;
  assign order_pop  = w_push && w_in.last;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_w_ready
    assign data_ready[client] = abort[client] ? live :
        (order_valid && (order_head.client == CLIENT_W'(client)) && w_in_ready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= '0;
      for (int client = 0; client < CLIENTS; client++) begin
        w_pending[client] <= '0;
      end
    end else begin
      if (w_push) begin
        w_beat <= w_in.last ? '0 : w_beat + 1'b1;
      end
      for (int client = 0; client < CLIENTS; client++) begin
        if (issue_grant[client] && !(order_pop && order_head.client == CLIENT_W'(client))) begin
          w_pending[client] <= w_pending[client] + 1'b1;
        end else if (!issue_grant[client] && order_pop &&
                     order_head.client == CLIENT_W'(client)) begin
          w_pending[client] <= w_pending[client] - 1'b1;
        end
      end
    end
  end

  bxb_skid #(
      .T(w_t)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;

  // ==========================================================================
  // B responses
  // ==========================================================================
  // Room for every response is reserved at issue, so B is never stalled.
  assign m_axi_bready = live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q  <= m_axi_bid;
      b_err_q <= m_axi_bresp[1];
    end
  end

  assign b_client = CLIENT_W'(b_id_q);
  assign b_known  = (32'(b_id_q) < CLIENTS) && track_valid[b_client];

  for (genvar client = 0; client < CLIENTS; client++) begin : g_track
    logic track_in;
    logic err_next;

    assign track_in = issue_last;
    assign track_push[client] = issue_grant[client];
    assign track_pop[client] = b_valid_q && b_known && (b_client == CLIENT_W'(client));
    assign err_next = err_sum[client] || b_err_q;
    assign rsp_push[client] = track_pop[client] && track_last[client] && !abort[client];
    assign rsp_pop[client] = rsp_out_valid[client] && (rsp_ready[client] || abort[client]);
    assign rsp_valid[client] = rsp_out_valid[client] && !abort[client];
    assign busy[client] = split_busy[client] || (track_count[client] != '0);
    assign drained[client]    = abort[client] && !split_busy[client] &&
        (track_count[client] == '0) && (w_pending[client] == '0) && !rsp_out_valid[client];

    always_comb begin
      rsp_in[client]     = '0;
      rsp_in[client].err = err_next;
    end

    // Error of the command so far
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_sum[client] <= 1'b0;
      end else if (abort[client]) begin
        err_sum[client] <= 1'b0;
      end else if (track_pop[client]) begin
        err_sum[client] <= err_next && !track_last[client];
      end
    end

    bxb_fifo #(
        .WIDTH(1),
        .DEPTH(CLIENT_BURSTS)
    ) u_track (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (track_push[client]),
        .in_ready (track_in_ready[client]),
        .in_data  (track_in),
        .out_valid(track_valid[client]),
        .out_ready(track_pop[client]),
        .out_data (track_last[client]),
        .count    (track_count[client])
    );

    bxb_fifo #(
        .T    (WRSP_T),
        .DEPTH(CLIENT_BURSTS)
    ) u_rsp (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rsp_push[client]),
        .in_ready (rsp_in_ready[client]),
        .in_data  (rsp_in[client]),
        .out_valid(rsp_out_valid[client]),
        .out_ready(rsp_pop[client]),
        .out_data (rsp[client]),
        .count    (rsp_count[client])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  int unsigned pending_total;

  always_comb begin
    pending_total = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      pending_total += 32'(w_pending[client]);
    end
  end

  // Bursts per ID whose AW and last W beat were both accepted. W leaves in
  // issue order, so the clients of issued bursts name each WLAST.
  int unsigned aw_taken   [CLIENTS];
  int unsigned wlast_taken[CLIENTS];
  int unsigned b_taken    [CLIENTS];
  int unsigned w_clients  [      $];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_clients.delete();
      for (int client = 0; client < CLIENTS; client++) begin
        aw_taken[client]    <= 0;
        wlast_taken[client] <= 0;
        b_taken[client]     <= 0;
      end
    end else begin
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast && (w_clients.size() != 0)) begin
        wlast_taken[w_clients[0]] <= wlast_taken[w_clients[0]] + 1;
        void'(w_clients.pop_front());
      end
      if (issue) begin
        w_clients.push_back(32'(issue_client));
      end
      if (m_axi_awvalid && m_axi_awready && (32'(m_axi_awid) < CLIENTS)) begin
        aw_taken[CLIENT_W'(m_axi_awid)] <= aw_taken[CLIENT_W'(m_axi_awid)] + 1;
      end
      if (m_axi_bvalid && m_axi_bready && (32'(m_axi_bid) < CLIENTS)) begin
        b_taken[CLIENT_W'(m_axi_bid)] <= b_taken[CLIENT_W'(m_axi_bid)] + 1;
      end
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_wlast_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && m_axi_wlast |-> (w_clients.size() != 0))
  else $error("bxb_dma_wr: WLAST with no burst issued");

  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready |->
      (32'(m_axi_bid) < CLIENTS) &&
      (aw_taken[CLIENT_W'(m_axi_bid)] > b_taken[CLIENT_W'(m_axi_bid)]) &&
      (wlast_taken[CLIENT_W'(m_axi_bid)] > b_taken[CLIENT_W'(m_axi_bid)]))
  else $error("bxb_dma_wr: B response before the AW and last W beat of a burst of its ID");

  a_bid_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> b_known)
  else $error("bxb_dma_wr: B response for a client with no burst tracked");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> order_in_ready)
  else $error("bxb_dma_wr: order queue overrun");

  a_client_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_push && !abort[order_head.client] |->
      (data[order_head.client].last == (w_in.last && order_head.cmd_last)))
  else $error("bxb_dma_wr: client last flag does not match the command length");

  a_order_pending :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) == pending_total)
  else $error("bxb_dma_wr: order queue differs from bursts awaiting data");

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_checks
    a_track_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_push[client] |-> track_in_ready[client])
    else $error("bxb_dma_wr: burst tracking overrun");

    a_rsp_room :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_push[client] |-> rsp_in_ready[client])
    else $error("bxb_dma_wr: response queue overrun");

    a_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[client] && !rsp_ready[client] && !abort[client] |=>
        rsp_valid[client] || abort[client])
    else $error("bxb_dma_wr: write response withdrawn");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
