// ============================================================================
// bxb_tb_host.svh : AXI4-Lite host, registers, rings and code table
// ============================================================================

// ============================================================================
// Register map
// ============================================================================
localparam bit [31:0] REG_ID = 'h000;
localparam bit [31:0] REG_VERSION = 'h004;
localparam bit [31:0] REG_CTRL = 'h008;
localparam bit [31:0] REG_STATUS = 'h00c;
localparam bit [31:0] REG_RING_BASE = 'h020;  // ring n at + 0x20 * n
localparam bit [31:0] REG_CQ_BASE_LO = 'h060;
localparam bit [31:0] REG_CQ_BASE_HI = 'h064;
localparam bit [31:0] REG_CQ_SIZE = 'h068;
localparam bit [31:0] REG_CQ_PROD = 'h06c;
localparam bit [31:0] REG_CQ_CONS = 'h070;
localparam bit [31:0] REG_IRQ_STATUS = 'h080;
localparam bit [31:0] REG_IRQ_ENABLE = 'h084;
localparam bit [31:0] REG_IRQ_COUNT = 'h088;
localparam bit [31:0] REG_IRQ_TIMER = 'h08c;
localparam bit [31:0] REG_ABORT = 'h090;
localparam bit [31:0] REG_CT_SEL = 'h0a0;
localparam bit [31:0] REG_CT_DATA = 'h0a4;
localparam bit [31:0] REG_CT_COMMIT = 'h0a8;
localparam bit [31:0] REG_CT_ACTIVE = 'h0ac;
localparam bit [31:0] REG_CT_VALID = 'h0b0;
localparam bit [31:0] REG_CT_ENCODABLE = 'h0b4;
localparam bit [31:0] REG_CT_BUSY = 'h0b8;
localparam bit [31:0] REG_CNT_DONE = 'h0c0;
localparam bit [31:0] REG_OFFSET = 'h100;
localparam bit [31:0] REG_OFFSET_MM = 'h180;

// Identification registers as the interface specification gives them
localparam bit [31:0] ID_EXPECTED = 32'h4e42_4c44;
localparam bit [31:0] VERSION_EXPECTED = 32'h0001_0002;

localparam bit [1:0] AXI_OKAY = 2'b00;
localparam bit [1:0] AXI_SLVERR = 2'b10;
localparam bit [1:0] AXI_DROPPED = 2'b11;  // access cut by reset

// Ring register offsets within a ring block
localparam bit [31:0] RING_BASE_LO = 'h0;
localparam bit [31:0] RING_BASE_HI = 'h4;
localparam bit [31:0] RING_SIZE = 'h8;
localparam bit [31:0] RING_PROD = 'hc;
localparam bit [31:0] RING_CONS = 'h10;

class bxb_tb_host;
  virtual bxb_tb_axil_if vif;
  bxb_tb_rng             rng;
  bit                    busy;
  int unsigned           delay_pct;
  int unsigned           errors;
  int unsigned           accesses;

  function new(virtual bxb_tb_axil_if vif, int unsigned seed);
    this.vif  = vif;
    rng       = new(seed ^ 32'h686f_7374);
    delay_pct = 30;
  endfunction

  function void fail(string what);
    errors++;
    $display("ERROR %0t host: %s", $time, what);
  endfunction

  // ==========================================================================
  // Channel handshakes
  // ==========================================================================
  task idle_outputs();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready  = 1'b0;
    vif.rready  = 1'b0;
    vif.awprot  = 3'b000;
    vif.arprot  = 3'b000;
    vif.awaddr  = '0;
    vif.araddr  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
  endtask

  task lock();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  task unlock();
    busy = 0;
  endtask

  // Outputs change one time unit after the rising edge, and inputs are
  // sampled at the falling edge. Both ports are then stable, so the sample
  // is the value the design sees at the next rising edge in every simulator.
  task next_edge();
    @(posedge vif.clk);
    #1;
  endtask

  task random_gap();
    while (rng.chance(delay_pct)) next_edge();
  endtask

  // A write whose address, data and response phases start at random times.
  // The access returns AXI_DROPPED when reset cuts it.
  task write(bit [31:0] address, bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strb = 4'hf);
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_first = rng.chance(50);
    bit b_done = 0;
    lock();
    accesses++;
    resp = AXI_DROPPED;
    next_edge();
    vif.awaddr = address;
    vif.wdata  = data;
    vif.wstrb  = strb;
    if (!aw_first) vif.wvalid = 1'b1;
    else vif.awvalid = 1'b1;
    while (!(aw_done && w_done)) begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        drop();
        return;
      end
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      next_edge();
      if (aw_done) vif.awvalid = 1'b0;
      if (w_done) vif.wvalid = 1'b0;
      if (!aw_done && !vif.awvalid && !rng.chance(delay_pct)) vif.awvalid = 1'b1;
      if (!w_done && !vif.wvalid && !rng.chance(delay_pct)) vif.wvalid = 1'b1;
    end
    random_gap();
    vif.bready = 1'b1;
    while (!b_done) begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        drop();
        return;
      end
      if (vif.bvalid) begin
        resp   = vif.bresp;
        b_done = 1;
      end
    end
    next_edge();
    idle_outputs();
    unlock();
  endtask

  task read(bit [31:0] address, output bit [31:0] data, output bit [1:0] resp);
    bit ar_done = 0;
    bit r_done = 0;
    lock();
    accesses++;
    resp = AXI_DROPPED;
    data = '0;
    next_edge();
    vif.araddr  = address;
    vif.arvalid = 1'b1;
    while (!ar_done) begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        drop();
        return;
      end
      ar_done = vif.arready;
    end
    next_edge();
    vif.arvalid = 1'b0;
    random_gap();
    vif.rready = 1'b1;
    while (!r_done) begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        drop();
        return;
      end
      if (vif.rvalid) begin
        data   = vif.rdata;
        resp   = vif.rresp;
        r_done = 1;
      end
    end
    next_edge();
    idle_outputs();
    unlock();
  endtask

  task drop();
    next_edge();
    idle_outputs();
    unlock();
  endtask

  task write_ok(bit [31:0] address, bit [31:0] data);
    bit [1:0] resp;
    write(address, data, resp);
    if (resp != AXI_OKAY && resp != AXI_DROPPED)
      fail($sformatf("write %h to %03h answered %0d", data, address, resp));
  endtask

  task read_ok(bit [31:0] address, output bit [31:0] data);
    bit [1:0] resp;
    read(address, data, resp);
    if (resp != AXI_OKAY && resp != AXI_DROPPED) begin
      fail($sformatf("read of %03h answered %0d", address, resp));
    end
  endtask

  task expect_read(bit [31:0] address, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    bit [ 1:0] resp;
    read(address, data, resp);
    if (resp != AXI_OKAY) fail($sformatf("read of %03h answered %0d", address, resp));
    else if ((data & mask) != (expected & mask)) begin
      fail($sformatf("register %03h reads %h, expected %h (mask %h)", address, data, expected, mask
           ));
    end
  endtask

  task expect_slverr_write(bit [31:0] address, bit [31:0] data, string why, bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    write(address, data, resp, strb);
    if (resp != AXI_SLVERR)
      fail($sformatf("write to %03h (%s) answered %0d, not SLVERR", address, why, resp));
  endtask

  task expect_slverr_read(bit [31:0] address, string why);
    bit [ 1:0] resp;
    bit [31:0] data;
    read(address, data, resp);
    if (resp != AXI_SLVERR || data != 0) begin
      fail($sformatf(
           "read of %03h (%s) answered %0d with %h, not SLVERR with 0", address, why, resp, data));
    end
  endtask

  // ==========================================================================
  // Code table and offsets
  // ==========================================================================
  task write_window(int unsigned entry, bxb_tb_code code);
    write_ok(REG_CT_SEL, 32'(entry));
    for (int unsigned word = 0; word <= code.blocks(); word++) begin
      write_ok(REG_CT_DATA, 32'(code.window_word(word)));
    end
    write_ok(REG_CT_SEL, 32'(entry));
    for (int unsigned word = 0; word <= code.blocks(); word++) begin
      expect_read(REG_CT_DATA, 32'(code.window_word(word)), 32'hff_ffff);
    end
  endtask

  // Commit, then wait for the active bit to turn so that every later
  // descriptor takes the new slot
  task commit(bit [15:0] mask, bit [15:0] expect_valid);
    bit [31:0] active_before;
    bit [31:0] active;
    bit [31:0] valid;
    int unsigned polls = 0;
    read_ok(REG_CT_ACTIVE, active_before);
    write_ok(REG_CT_COMMIT, 32'(mask));
    do begin
      read_ok(REG_CT_ACTIVE, active);
      polls++;
    end while ((((active ^ active_before) & 32'(mask)) != 32'(mask)) && polls < 2000);
    if (polls >= 2000) fail($sformatf("commit of mask %h never switched the active slots", mask));
    read_ok(REG_CT_VALID, valid);
    if ((valid[15:0] & mask) != (expect_valid & mask)) begin
      fail($sformatf(
           "CT_VALID %h after committing %h, expected %h", valid[15:0], mask, expect_valid & mask));
    end
  endtask

  task program_code(int unsigned entry, bxb_tb_code code);
    write_window(entry, code);
    commit(16'(1 << entry), 16'(1 << entry));
  endtask

  task set_offset(int unsigned field, int unsigned nm, int unsigned value, bit min_max = 0);
    bit [31:0] address = (min_max ? REG_OFFSET_MM : REG_OFFSET) + 32'(32 * field + 4 * (nm / 8));
    bit [31:0] word;
    read_ok(address, word);
    word[4*(nm%8)+:4] = 4'(value);
    write_ok(address, word);
    expect_read(address, word, 32'(4'hf) << (4 * (nm % 8)));
  endtask

  // ==========================================================================
  // Rings
  // ==========================================================================
  task setup_ring(int unsigned ring, longint unsigned base, int unsigned log2);
    bit [31:0] block = REG_RING_BASE + 32'(32 * ring);
    write_ok(block + RING_BASE_LO, base[31:0]);
    write_ok(block + RING_BASE_HI, base[63:32]);
    write_ok(block + RING_SIZE, 32'(log2));
    expect_read(block + RING_PROD, 0);
    expect_read(block + RING_CONS, 0);
  endtask

  task setup_cq(longint unsigned base, int unsigned log2);
    write_ok(REG_CQ_BASE_LO, base[31:0]);
    write_ok(REG_CQ_BASE_HI, base[63:32]);
    write_ok(REG_CQ_SIZE, 32'(log2));
    expect_read(REG_CQ_PROD, 0);
  endtask
endclass
