// ============================================================================
// tb_top.sv : top-level testbench of the decoder subsystem
// ============================================================================

module tb_top;
  import bxb_tb_pkg::*;

  // The reduced build keeps every limit but the lane count, so every job
  // decodes with the same results and the same vectors apply.
`ifdef BXB_TB_REDUCED
  localparam bxb_pkg::cfg_t CFG = bxb_pkg::CFG_REDUCED;
`else
  localparam bxb_pkg::cfg_t CFG = bxb_pkg::CFG_DEFAULT;
`endif

  localparam longint unsigned WATCHDOG_DEFAULT = 3_000_000;

  logic         clk;
  logic         rst_n;

  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  bxb_tb_axil_if axil (.clk(clk));

  assign rst_n = axil.rst_n;

  // ==========================================================================
  // Design and models
  // ==========================================================================
  bxb_top #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (axil.irq)
  );

  bxb_tb_axi_mem memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  bxb_tb_msg_mon #(
      .LANES(CFG.lanes)
  ) monitor (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Clock, watchdog and reset rules
  // ==========================================================================
  longint unsigned cycles;
  longint unsigned watchdog;
  string           test_name;
  logic            rst_q;
  logic            reset_seen;
  int unsigned     port_errors;
  int unsigned     stop_after_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) begin
      if (tb_env != null) tb_env.report();
      $display("FAIL top_%s: watchdog after %0d cycles", test_name, cycles);
      $fatal(1, "watchdog");
    end
    if (stop_after_errors != 0 && tb_env != null &&
        tb_env.error_count() + port_errors >= stop_after_errors) begin
      tb_env.report();
      $display("FAIL top_%s: stopped at %0d errors", test_name, tb_env.error_count() + port_errors);
      $fatal(1, "errors");
    end
  end

  function automatic void port_error(string what);
    port_errors++;
    $display("ERROR %0t %s", $time, what);
  endfunction

  // No channel ready, no request valid and no interrupt while reset is
  // asserted and in the cycle it is released
  always @(negedge rst_n) reset_seen = 1'b1;

  always @(negedge clk) begin
    rst_q <= rst_n;
    if (reset_seen && (!rst_n || !rst_q)) begin
      if (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0 ||
          m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 ||
          axil.irq !== 1'b0) begin
        port_error($sformatf(
                   "port active in reset: ready %b%b%b valid %b%b%b irq %b",
                   axil.awready,
                   axil.wready,
                   axil.arready,
                   m_axi_awvalid,
                   m_axi_wvalid,
                   m_axi_arvalid,
                   axil.irq
                   ));
      end
    end
  end

`ifndef SYNTHESIS
  // Test plan cover points
  c_early_stop :
  cover property (@(posedge clk) plan_hit[COV_EARLY_STOP]);
  c_limit_fail :
  cover property (@(posedge clk) plan_hit[COV_LIMIT_FAIL]);
  c_crc_check :
  cover property (@(posedge clk) plan_hit[COV_CRC_CHECK]);
  c_crc_fail :
  cover property (@(posedge clk) plan_hit[COV_CRC_FAIL]);
  c_short_msg :
  cover property (@(posedge clk) plan_hit[COV_SHORT_MSG]);
  c_field_gf16 :
  cover property (@(posedge clk) plan_hit[COV_FIELD_GF16]);
  c_field_gf64 :
  cover property (@(posedge clk) plan_hit[COV_FIELD_GF64]);
  c_field_gf256 :
  cover property (@(posedge clk) plan_hit[COV_FIELD_GF256]);
  c_abort_reads :
  cover property (@(posedge clk) plan_hit[COV_ABORT_READS]);
  c_slverr_met :
  cover property (@(posedge clk) plan_hit[COV_SLVERR_MET]);
  c_reset_decode :
  cover property (@(posedge clk) plan_hit[COV_RESET_DECODE]);
  c_ct_held :
  cover property (@(posedge clk) plan_hit[COV_CT_HELD]);
  c_enc_gf16 :
  cover property (@(posedge clk) plan_hit[COV_ENC_GF16]);
  c_enc_gf64 :
  cover property (@(posedge clk) plan_hit[COV_ENC_GF64]);
  c_enc_gf256 :
  cover property (@(posedge clk) plan_hit[COV_ENC_GF256]);
  c_enc_weight3 :
  cover property (@(posedge clk) plan_hit[COV_ENC_WEIGHT3]);
  c_enc_in_place :
  cover property (@(posedge clk) plan_hit[COV_ENC_IN_PLACE]);
  c_enc_not_encodable :
  cover property (@(posedge clk) plan_hit[COV_ENC_NOT_ENCODABLE]);
  c_enc_abort_read :
  cover property (@(posedge clk) plan_hit[COV_ENC_ABORT_READ]);
  c_enc_info_err :
  cover property (@(posedge clk) plan_hit[COV_ENC_INFO_ERR]);
  c_enc_cw_err :
  cover property (@(posedge clk) plan_hit[COV_ENC_CW_ERR]);
  c_enc_back_to_back :
  cover property (@(posedge clk) plan_hit[COV_ENC_BACK_TO_BACK]);
  c_minmax_gf16 :
  cover property (@(posedge clk) plan_hit[COV_MINMAX_GF16]);
  c_minmax_gf64 :
  cover property (@(posedge clk) plan_hit[COV_MINMAX_GF64]);
  c_minmax_gf256 :
  cover property (@(posedge clk) plan_hit[COV_MINMAX_GF256]);
  c_mode_switch :
  cover property (@(posedge clk) plan_hit[COV_MODE_SWITCH]);

  a_axil_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid, axil.irq}
  ))
  else port_error("X on an AXI4-Lite handshake or irq");

  a_axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
      axil.bresp
  ))
  else port_error("B response changed or dropped before BREADY");

  a_axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
      {axil.rdata, axil.rresp}
  ))
  else port_error("R response changed or dropped before RREADY");
`endif

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    bxb_tb_test  test;
    string       vector_dir;
    string       dump_path;
    int unsigned seed;
    int unsigned errors;

    cycles      = 0;
    port_errors = 0;
    rst_q       = 1'b0;
    reset_seen  = 1'b0;
    axil.rst_n  = 1'b1;

    // A flop whose asynchronous reset starts low sees no edge in simulation
    // and keeps its start value until the first clock edge, where silicon
    // holds it cleared by the level. From a random start the synchronizer's
    // output may already be low, so it is held high until the reset input
    // has fallen, before any clock edge, and its release is always an edge.
    force dut.rst_core_n = 1'b1;
    #1;
    axil.rst_n = 1'b0;
    #1;
    release dut.rst_core_n;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ref_ebn0";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = {"build/tb/vectors/", test_name};
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    if (!$value$plusargs("stop_after_errors=%d", stop_after_errors)) stop_after_errors = 0;

    tb_env    = new(axil, seed, test_name, vector_dir, CFG.lanes);
    tb_memory = tb_env.mem;
    if ($value$plusargs("dump=%s", dump_path)) tb_env.sb.open_dump(dump_path);
    tb_env.host.idle_outputs();
    test = make_test(test_name, tb_env);
    $display("top_%s: seed %0d, %0d lanes, vectors %s", test_name, seed, CFG.lanes, vector_dir);

    if (test == null) begin
      $display("FAIL top_%s: no such test", test_name);
      $fatal(1, "unknown test");
    end
    if (tb_env.error_count() != 0) begin
      $display("FAIL top_%s: vectors not loaded", test_name);
      $fatal(1, "vectors");
    end

    repeat (5) @(posedge clk);
    tb_env.reset_device(1);
    fork
      tb_env.tick();
      tb_env.service();
    join_none
    test.run();
    tb_env.wait_cycles(20);
    tb_env.report();
    tb_env.sb.close_dump();
    $display("codewords written: %0d", tb_env.sb.dumped);

    errors = tb_env.error_count() + port_errors;
    foreach (tb_env.sb.jobs[i]) begin
      if (!tb_env.sb.jobs[i].done) begin
        errors++;
        $display("ERROR %s left without a completion", tb_env.sb.jobs[i].name());
      end
    end
    if (tb_env.sb.jobs.size() == 0) begin
      errors++;
      $display("ERROR no job was submitted");
    end
    if (errors == 0) begin
      $display("PASS top_%s", test_name);
    end else begin
      $display("FAIL top_%s: %0d errors, %0d mismatching frames", test_name, errors,
               tb_env.sb.mismatch_list.size());
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
