// ============================================================================
// bxb_dma_issue.sv : client commands to arbitrated AXI4 bursts
// ============================================================================

module bxb_dma_issue #(
    parameter  int unsigned CLIENTS  = 4,
    parameter  type         CMD_T    = bxb_pkg::dma_cmd_t,
    localparam int unsigned ID_W     = bxb_pkg::AXI_ID_W,
    localparam int unsigned ADDR_W   = bxb_pkg::AXI_ADDR_W,
    localparam int unsigned BEAT_W   = bxb_pkg::DMA_LEN_W,
    localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                live,
    // Clients
    input  logic                cmd_valid   [CLIENTS],
    output logic                cmd_ready   [CLIENTS],
    input  CMD_T                cmd         [CLIENTS],
    input  logic                hold        [CLIENTS],
    input  logic                abort       [CLIENTS],
    output logic                busy        [CLIENTS],
    // Issue, allowed per client by the engine
    input  logic                room        [CLIENTS],
    output logic                issue,
    output logic [ CLIENTS-1:0] issue_grant,
    output logic [CLIENT_W-1:0] issue_client,
    output logic [  BEAT_W-1:0] issue_len,
    output logic                issue_last,
    // AXI4 address channel
    output logic [    ID_W-1:0] m_axi_aid,
    output logic [  ADDR_W-1:0] m_axi_aaddr,
    output logic [         7:0] m_axi_alen,
    output logic                m_axi_avalid,
    input  logic                m_axi_aready
);

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [BEAT_W-1:0] len;
  } a_t;

  logic               burst_valid   [CLIENTS];
  logic               burst_take    [CLIENTS];
  logic [ ADDR_W-1:0] burst_addr    [CLIENTS];
  logic [ BEAT_W-1:0] burst_len     [CLIENTS];
  logic               burst_last    [CLIENTS];
  logic [CLIENTS-1:0] issue_request;
  logic               a_in_ready;
  a_t                 a_in;
  a_t                 a_out;

  // ==========================================================================
  // Bursts per client
  // ==========================================================================
  for (genvar client = 0; client < CLIENTS; client++) begin : g_split
    bxb_dma_split #(
        .CMD_T(CMD_T)
    ) u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .live       (live),
        .cmd_valid  (cmd_valid[client]),
        .cmd_ready  (cmd_ready[client]),
        .cmd        (cmd[client]),
        .hold       (hold[client]),
        .cancel     (abort[client]),
        .busy       (busy[client]),
        .burst_valid(burst_valid[client]),
        .burst_take (burst_take[client]),
        .burst_addr (burst_addr[client]),
        .burst_len  (burst_len[client]),
        .burst_last (burst_last[client])
    );

    assign issue_request[client] = burst_valid[client] && room[client] && a_in_ready;
    assign burst_take[client]    = issue_grant[client];
  end

  // ==========================================================================
  // Arbitration and address channel
  // ==========================================================================
  bxb_dma_arb #(
      .REQUESTERS(CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (1'b1),
      .grant      (issue_grant),
      .grant_index(issue_client),
      .granted    (issue)
  );

  assign issue_len  = burst_len[issue_client];
  assign issue_last = burst_last[issue_client];

  always_comb begin
    a_in.id   = ID_W'(issue_client);
    a_in.addr = burst_addr[issue_client];
    a_in.len  = issue_len;
  end

  bxb_skid #(
      .T(a_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (a_in_ready),
      .in_data  (a_in),
      .out_valid(m_axi_avalid),
      .out_ready(m_axi_aready),
      .out_data (a_out)
  );

  assign m_axi_aid   = a_out.id;
  assign m_axi_aaddr = a_out.addr;
  assign m_axi_alen  = 8'(a_out.len);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_issue_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue |-> (burst_valid[issue_client] && room[issue_client] && a_in_ready))
  else $error("bxb_dma_issue: burst issued without room or data");

  a_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (m_axi_avalid && !m_axi_aready)
                   |=> (m_axi_avalid && $stable(
      {m_axi_aid, m_axi_aaddr, m_axi_alen}
  )))
  else $error("bxb_dma_issue: address request changed while waiting");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
