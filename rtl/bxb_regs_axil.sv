// ============================================================================
// bxb_regs_axil.sv : AXI4-Lite channel registers and responses
// ============================================================================

module bxb_regs_axil
  import bxb_pkg::*;
  import bxb_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave without the protection fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Write performed, with the held address and data
    output logic                        wr_go,
    output reg_addr_t                   aw_addr,
    output logic      [AXIL_DATA_W-1:0] w_data,
    output logic      [            3:0] w_strb,
    input  logic                        wr_ok,

    // Read performed, and the read of the next cycle
    output logic                        rd_go,
    output reg_addr_t                   ar_addr,
    output logic                        rd_go_next,
    output reg_addr_t                   ar_addr_next,
    input  logic      [AXIL_DATA_W-1:0] rd_value,
    input  logic                        rd_ok,
    input  logic                        rd_window,
    input  logic      [  CT_WORD_W-1:0] win_rd_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic logic write_go(input logic aw_held, input logic w_held, input logic bvalid);
    return aw_held && w_held && !bvalid;
  endfunction

  function automatic logic read_go(input logic ar_held, input logic pending, input logic rvalid,
                                   input logic write);
    return ar_held && !pending && !rvalid && !write;
  endfunction

  // ==========================================================================
  // Channel registers
  // ==========================================================================
  // Ready outputs come from this flop so no channel is ready during reset
  // or in the cycle reset is released.
  logic                   live;
  logic                   aw_full;
  logic                   w_full;
  logic                   ar_full;
  logic                   aw_full_next;
  logic                   w_full_next;
  logic                   ar_full_next;
  logic                   bvalid_next;
  logic                   rvalid_next;
  logic                   aw_take;
  logic                   w_take;
  logic                   ar_take;
  logic                   rd_pending;
  logic [AXIL_DATA_W-1:0] rd_value_q;
  logic                   rd_window_q;
  logic                   rd_refused_q;

  assign s_axil_awready = live && !aw_full;
  assign s_axil_wready = live && !w_full;
  assign s_axil_arready = live && !ar_full;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign wr_go = write_go(aw_full, w_full, s_axil_bvalid);
  assign rd_go = read_go(ar_full, rd_pending, s_axil_rvalid, wr_go);

  always_comb begin
    aw_full_next = aw_full;
    w_full_next  = w_full;
    ar_full_next = ar_full;
    bvalid_next  = s_axil_bvalid;
    rvalid_next  = s_axil_rvalid;
    ar_addr_next = ar_addr;
    if (aw_take) begin
      aw_full_next = 1'b1;
    end else if (wr_go) begin
      aw_full_next = 1'b0;
    end
    if (w_take) begin
      w_full_next = 1'b1;
    end else if (wr_go) begin
      w_full_next = 1'b0;
    end
    if (ar_take) begin
      ar_full_next = 1'b1;
      ar_addr_next = reg_addr_t'({s_axil_araddr[REG_ADDR_W-1:2], 2'b00});
    end else if (rd_go) begin
      ar_full_next = 1'b0;
    end
    if (wr_go) begin
      bvalid_next = 1'b1;
    end else if (s_axil_bready) begin
      bvalid_next = 1'b0;
    end
    if (rd_pending) begin
      rvalid_next = 1'b1;
    end else if (s_axil_rready) begin
      rvalid_next = 1'b0;
    end
  end

  // The code table registers its RAM read address, so the read of the next
  // cycle is given from the next state of the channel registers
  assign rd_go_next = read_go(
      ar_full_next, rd_go, rvalid_next, write_go(aw_full_next, w_full_next, bvalid_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live          <= 1'b0;
      aw_full       <= 1'b0;
      w_full        <= 1'b0;
      ar_full       <= 1'b0;
      ar_addr       <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else begin
      live          <= 1'b1;
      aw_full       <= aw_full_next;
      w_full        <= w_full_next;
      ar_full       <= ar_full_next;
      ar_addr       <= ar_addr_next;
      s_axil_bvalid <= bvalid_next;
      s_axil_rvalid <= rvalid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr <= '0;
    end else if (aw_take) begin
      aw_addr <= reg_addr_t'({s_axil_awaddr[REG_ADDR_W-1:2], 2'b00});
    end
  end

  // Write data, behind its own clock gate
  logic w_clk;

  bxb_clk_gate u_w_gate (
      .clk        (clk),
      .enable     (w_take),
      .test_enable(1'b0),
      .clk_gated  (w_clk)
  );

  always_ff @(posedge w_clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data <= '0;
      w_strb <= '0;
    end else begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  // Read value and read data, each behind its own clock gate
  logic value_clk;
  logic data_clk;

  bxb_clk_gate u_value_gate (
      .clk        (clk),
      .enable     (rd_go),
      .test_enable(1'b0),
      .clk_gated  (value_clk)
  );

  bxb_clk_gate u_data_gate (
      .clk        (clk),
      .enable     (rd_pending),
      .test_enable(1'b0),
      .clk_gated  (data_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bresp <= RESP_OKAY;
      rd_pending   <= 1'b0;
    end else begin
      if (wr_go) begin
        s_axil_bresp <= wr_ok ? RESP_OKAY : RESP_SLVERR;
      end
      rd_pending <= rd_go;
    end
  end

  always_ff @(posedge value_clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_value_q   <= '0;
      rd_window_q  <= 1'b0;
      rd_refused_q <= 1'b0;
    end else begin
      rd_value_q   <= rd_ok ? rd_value : '0;
      rd_window_q  <= rd_window;
      rd_refused_q <= !rd_ok;
    end
  end

  always_ff @(posedge data_clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
    end else begin
      s_axil_rresp <= rd_refused_q ? RESP_SLVERR : RESP_OKAY;
      s_axil_rdata <= rd_window_q ? 32'(win_rd_data) : rd_value_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it

  // Reset level at the previous edge, so the cycle of the release is covered
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  a_not_ready_in_reset :
  assert property (@(posedge clk)
                   !(rst_n && rst_n_q) |-> !(s_axil_awready || s_axil_wready || s_axil_arready))
  else $error("bxb_regs_axil: AXI4-Lite ready during reset or in the cycle it is released");

  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axil_bvalid && !s_axil_bready) |=> (s_axil_bvalid && $stable(
      s_axil_bresp
  )))
  else $error("bxb_regs_axil: write response dropped before ready");

  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axil_rvalid && !s_axil_rready)
                   |=> (s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  )))
  else $error("bxb_regs_axil: read data dropped before ready");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_go && rd_go))
  else $error("bxb_regs_axil: write and read performed in one cycle");

  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axil_rvalid && (s_axil_rresp == RESP_SLVERR)) |-> (s_axil_rdata == '0))
  else $error("bxb_regs_axil: refused read returned data");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
