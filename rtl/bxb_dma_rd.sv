// ============================================================================
// bxb_dma_rd.sv : AXI4 read engine with shared burst buffer
// ============================================================================

module bxb_dma_rd #(
    parameter  int unsigned CLIENTS       = 4,
    parameter  int unsigned SLOTS         = 8,
    parameter  int unsigned CLIENT_BURSTS = 4,
    parameter  int unsigned OUT_DEPTH     = 4,
    parameter  type         CMD_T         = bxb_pkg::dma_cmd_t,
    parameter  type         RDATA_T       = bxb_pkg::dma_rdata_t,
    localparam int unsigned ID_W          = bxb_pkg::AXI_ID_W,
    localparam int unsigned ADDR_W        = bxb_pkg::AXI_ADDR_W,
    localparam int unsigned DATA_W        = bxb_pkg::AXI_DATA_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                live,
    // Clients
    input  logic                cmd_valid    [CLIENTS],
    output logic                cmd_ready    [CLIENTS],
    input  CMD_T                cmd          [CLIENTS],
    input  logic                hold         [CLIENTS],
    output logic                data_valid   [CLIENTS],
    input  logic                data_ready   [CLIENTS],
    output RDATA_T              data         [CLIENTS],
    input  logic                abort        [CLIENTS],
    output logic                drained      [CLIENTS],
    // AXI4 read channels
    output logic   [  ID_W-1:0] m_axi_arid,
    output logic   [ADDR_W-1:0] m_axi_araddr,
    output logic   [       7:0] m_axi_arlen,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic   [  ID_W-1:0] m_axi_rid,
    input  logic   [DATA_W-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // OKAY and EXOKAY are both success, so bit 0 carries nothing
    input  logic   [       1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  localparam int unsigned BURST_BEATS = bxb_pkg::DMA_BURST_BEATS;
  localparam int unsigned BEAT_W = bxb_pkg::DMA_LEN_W;
  localparam int unsigned FILL_W = BEAT_W + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned RING_W = (CLIENT_BURSTS > 1) ? $clog2(CLIENT_BURSTS) : 1;
  localparam int unsigned ISSUED_W = $clog2(CLIENT_BURSTS + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RAM_W = DATA_W + 1;
  localparam int unsigned RAM_DEPTH = SLOTS * BURST_BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [RING_W-1:0] ring_ptr_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Burst issue
  logic                        split_busy    [CLIENTS];
  logic                        issue_room    [CLIENTS];
  logic      [    CLIENTS-1:0] issue_grant;
  logic      [   CLIENT_W-1:0] issue_client;
  logic                        issue;
  logic      [     BEAT_W-1:0] issue_len;
  logic                        issue_last;

  // Slot state, one slot per outstanding burst
  logic      [      SLOTS-1:0] slot_free;
  logic      [     BEAT_W-1:0] slot_len      [  SLOTS];
  logic                        slot_last     [  SLOTS];
  logic      [     FILL_W-1:0] slot_fill     [  SLOTS];
  logic      [     FILL_W-1:0] slot_drain    [  SLOTS];
  slot_t                       free_slot;

  // Per-client order of slots
  slot_t                       ring          [CLIENTS] [CLIENT_BURSTS];
  ring_ptr_t                   issue_ptr     [CLIENTS];
  ring_ptr_t                   fill_ptr      [CLIENTS];
  ring_ptr_t                   drain_ptr     [CLIENTS];
  logic      [   ISSUED_W-1:0] issued        [CLIENTS];

  // R input stage
  logic                        r_valid_q;
  logic      [       ID_W-1:0] r_id_q;
  logic      [     DATA_W-1:0] r_data_q;
  logic                        r_err_q;
  logic                        r_last_q;
  logic      [   CLIENT_W-1:0] fill_client;
  slot_t                       fill_slot;
  logic                        fill_known;
  logic                        fill_write;
  logic                        fill_done;

  // Drain to the clients
  slot_t                       head_slot     [CLIENTS];
  logic      [     FILL_W-1:0] head_beat     [CLIENTS];
  logic      [      SLOTS-1:0] head_select   [CLIENTS];
  logic      [ RAM_ADDR_W-1:0] head_addr     [CLIENTS];
  logic      [    CLIENTS-1:0] head_last;
  logic      [    CLIENTS-1:0] head_final;
  logic      [    CLIENTS-1:0] drain_request;
  logic      [    CLIENTS-1:0] drain_grant;
  logic      [   CLIENT_W-1:0] drain_client;
  logic                        drain_any;
  logic                        drain_done;
  logic      [      SLOTS-1:0] drain_step;
  logic      [      SLOTS-1:0] drain_release;
  logic                        read_valid_q;
  logic      [   CLIENT_W-1:0] read_client_q;
  logic                        read_last_q;
  logic      [      RAM_W-1:0] read_word;

  // Output queues
  logic                        out_push      [CLIENTS];
  logic                        out_in_ready  [CLIENTS];
  logic                        out_valid     [CLIENTS];
  logic                        out_pop       [CLIENTS];
  RDATA_T                      out_beat;
  RDATA_T                      out_head      [CLIENTS];
  logic      [OUT_COUNT_W-1:0] out_count     [CLIENTS];

  // ==========================================================================
  // Burst issue
  // ==========================================================================
  for (genvar client = 0; client < CLIENTS; client++) begin : g_room
    assign issue_room[client] = (issued[client] != ISSUED_W'(CLIENT_BURSTS)) && (slot_free != '0);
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
      .hold        (hold),
      .abort       (abort),
      .busy        (split_busy),
      .room        (issue_room),
      .issue       (issue),
      .issue_grant (issue_grant),
      .issue_client(issue_client),
      .issue_len   (issue_len),
      .issue_last  (issue_last),
      .m_axi_aid   (m_axi_arid),
      .m_axi_aaddr (m_axi_araddr),
      .m_axi_alen  (m_axi_arlen),
      .m_axi_avalid(m_axi_arvalid),
      .m_axi_aready(m_axi_arready)
  );

  // Lowest free slot
  always_comb begin
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        free_slot = slot_t'(slot);
      end
    end
  end

  // ==========================================================================
  // R input stage
  // ==========================================================================
  // Every burst owns a buffer slot before its AR is issued, so R is never
  // stalled and one client cannot block another.
  assign m_axi_rready = live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  logic r_beat_clk;

  bxb_clk_gate u_r_beat_gate (
      .clk        (clk),
      .enable     (m_axi_rvalid && m_axi_rready),
      .test_enable(1'b0),
      .clk_gated  (r_beat_clk)
  );

  always_ff @(posedge r_beat_clk) begin
    r_id_q   <= m_axi_rid;
    r_data_q <= m_axi_rdata;
    r_err_q  <= m_axi_rresp[1];
    r_last_q <= m_axi_rlast;
  end

  // Bursts of one ID return in issue order, so the fill pointer finds the slot
  assign fill_client = CLIENT_W'(r_id_q);
  assign fill_known  = (32'(r_id_q) < CLIENTS) && (issued[fill_client] != '0);
  assign fill_slot   = ring[fill_client][fill_ptr[fill_client]];
  assign fill_write  = r_valid_q && fill_known;
  assign fill_done   = fill_write && (slot_fill[fill_slot] == FILL_W'(slot_len[fill_slot]));

  // ==========================================================================
  // Drain arbitration
  // ==========================================================================
  for (genvar client = 0; client < CLIENTS; client++) begin : g_drain
    logic in_flight;
    logic has_beat;
    logic has_room;

    assign head_slot[client] = ring[client][drain_ptr[client]];
    assign head_beat[client] = slot_drain[head_slot[client]];
    assign in_flight = read_valid_q && (read_client_q == CLIENT_W'(client));
    assign has_beat = (issued[client] != '0) && (slot_fill[head_slot[client]] != head_beat[client]);
    assign has_room = abort[client] || ((32'(out_count[client]) + 32'(in_flight)) < OUT_DEPTH);
    assign drain_request[client] = has_beat && has_room;

    // The head burst's slot decode, buffer address and last-beat tests are
    // formed beside the request, so that only the one-hot grant and an
    // AND-OR follow the arbiter
    assign head_select[client] = SLOTS'(1) << head_slot[client];
    assign head_addr[client] = {head_slot[client], BEAT_W'(head_beat[client])};
    assign head_last[client] = (head_beat[client] == FILL_W'(slot_len[head_slot[client]]));
    assign head_final[client] = head_last[client] && slot_last[head_slot[client]];
  end

  bxb_dma_arb #(
      .REQUESTERS(CLIENTS)
  ) u_drain_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (drain_request),
      .advance    (1'b1),
      .grant      (drain_grant),
      .grant_index(drain_client),
      .granted    (drain_any)
  );

  assign drain_done = drain_any && ((drain_grant & head_last) != '0);

  // Slots stepped and released by the granted client
  always_comb begin
    drain_step    = '0;
    drain_release = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      drain_step |= head_select[client] & {SLOTS{drain_grant[client]}};
      drain_release |= head_select[client] & {SLOTS{drain_grant[client] && head_last[client]}};
    end
  end

  // ==========================================================================
  // Slot and ring state
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free <= '1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_fill[slot]  <= '0;
        slot_drain[slot] <= '0;
      end
      for (int client = 0; client < CLIENTS; client++) begin
        issue_ptr[client] <= '0;
        fill_ptr[client]  <= '0;
        drain_ptr[client] <= '0;
        issued[client]    <= '0;
      end
    end else begin
      if (issue) begin
        slot_free[free_slot] <= 1'b0;
        slot_fill[free_slot] <= '0;
        slot_drain[free_slot] <= '0;
        issue_ptr[issue_client] <= issue_ptr[issue_client] + 1'b1;
      end
      if (fill_write) begin
        slot_fill[fill_slot] <= slot_fill[fill_slot] + 1'b1;
      end
      if (fill_done) begin
        fill_ptr[fill_client] <= fill_ptr[fill_client] + 1'b1;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (drain_step[slot]) begin
          slot_drain[slot] <= slot_drain[slot] + 1'b1;
        end
        if (drain_release[slot]) begin
          slot_free[slot] <= 1'b1;
        end
      end
      for (int client = 0; client < CLIENTS; client++) begin
        if (drain_grant[client] && head_last[client]) begin
          drain_ptr[client] <= drain_ptr[client] + 1'b1;
        end
        if (issue_grant[client] && !(drain_done && drain_grant[client])) begin
          issued[client] <= issued[client] + 1'b1;
        end else if (!issue_grant[client] && drain_done && drain_grant[client]) begin
          issued[client] <= issued[client] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_len[free_slot]                         <= issue_len;
      slot_last[free_slot]                        <= issue_last;
      ring[issue_client][issue_ptr[issue_client]] <= free_slot;
    end
  end

  // ==========================================================================
  // Burst buffer
  // ==========================================================================
  bxb_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (fill_write),
      .wr_addr({fill_slot, BEAT_W'(slot_fill[fill_slot])}),
      .wr_data({r_err_q, r_data_q}),
      .rd_en  (drain_any),
      .rd_addr(head_addr[drain_client]),
      .rd_data(read_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= drain_any;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_any) begin
      read_client_q <= drain_client;
      read_last_q   <= (drain_grant & head_final) != '0;
    end
  end

  // ==========================================================================
  // Output queues
  // ==========================================================================
  always_comb begin
    out_beat      = '0;
    out_beat.data = read_word[DATA_W-1:0];
    out_beat.err  = read_word[DATA_W];
    out_beat.last = read_last_q;
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_out
    assign out_push[client] = read_valid_q && (read_client_q == CLIENT_W'(client)) &&
        !abort[client];
    assign out_pop[client] = out_valid[client] && (data_ready[client] || abort[client]);
    assign data_valid[client] = out_valid[client] && !abort[client];
    assign data[client] = out_head[client];
    assign drained[client] = abort[client] && !split_busy[client] &&
        (issued[client] == '0) && !out_valid[client] &&
        !(read_valid_q && (read_client_q == CLIENT_W'(client)));

    bxb_fifo #(
        .T    (RDATA_T),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[client]),
        .in_ready (out_in_ready[client]),
        .in_data  (out_beat),
        .out_valid(out_valid[client]),
        .out_ready(out_pop[client]),
        .out_data (out_head[client]),
        .count    (out_count[client])
    );
  end

  // ==========================================================================
  // Elaboration checks
  // ==========================================================================
  initial begin
    assert (CLIENT_BURSTS >= 2 && 2 ** $clog2(CLIENT_BURSTS) == CLIENT_BURSTS)
    else $fatal(1, "bxb_dma_rd: bursts per client must be a power of two, at least 2");
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  slot_t       drain_slot;
  int unsigned issued_total;

  assign drain_slot = head_slot[drain_client];

  always_comb begin
    issued_total = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      issued_total += 32'(issued[client]);
    end
  end

  // Bursts per ID whose AR was accepted and whose RLAST was not yet
  int unsigned ar_taken   [CLIENTS];
  int unsigned rlast_taken[CLIENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        ar_taken[client]    <= 0;
        rlast_taken[client] <= 0;
      end
    end else begin
      if (m_axi_arvalid && m_axi_arready && (32'(m_axi_arid) < CLIENTS)) begin
        ar_taken[CLIENT_W'(m_axi_arid)] <= ar_taken[CLIENT_W'(m_axi_arid)] + 1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && (32'(m_axi_rid) < CLIENTS)) begin
        rlast_taken[CLIENT_W'(m_axi_rid)] <= rlast_taken[CLIENT_W'(m_axi_rid)] + 1;
      end
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |->
      (32'(m_axi_rid) < CLIENTS) &&
      (ar_taken[CLIENT_W'(m_axi_rid)] > rlast_taken[CLIENT_W'(m_axi_rid)]))
  else $error("bxb_dma_rd: R beat for an ID with no burst outstanding");

  a_rid_filled :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> fill_known)
  else $error("bxb_dma_rd: R beat for a client with no slot to fill");

  a_rlast_matches :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> (r_last_q == fill_done))
  else $error("bxb_dma_rd: RLAST does not match the burst length");

  a_fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_write |-> !slot_free[fill_slot] && (slot_fill[fill_slot] <= FILL_W'(slot_len[fill_slot])))
  else $error("bxb_dma_rd: R beat past the end of its slot");

  a_drain_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_any |-> (drain_done == (slot_drain[drain_slot] == FILL_W'(slot_len[drain_slot]))))
  else $error("bxb_dma_rd: last beat of the granted burst misjudged");

  a_drain_behind_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_any |-> !slot_free[drain_slot] && (slot_drain[drain_slot] < slot_fill[drain_slot]))
  else $error("bxb_dma_rd: drain ahead of fill");

  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> slot_free[free_slot])
  else $error("bxb_dma_rd: burst issued without a free slot");

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_checks
    a_out_room :
    assert property (@(posedge clk) disable iff (!rst_n) out_push[client] |-> out_in_ready[client])
    else $error("bxb_dma_rd: output queue overrun");

    a_issued_range :
    assert property (@(posedge clk) disable iff (!rst_n) issued[client] <= ISSUED_W'(CLIENT_BURSTS))
    else $error("bxb_dma_rd: too many bursts for one client");

    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_valid[client] && !data_ready[client] && !abort[client] |=>
        data_valid[client] || abort[client])
    else $error("bxb_dma_rd: read data withdrawn");
  end

  a_slots_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(~slot_free) == issued_total))
  else $error("bxb_dma_rd: slots in use differ from bursts outstanding");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
