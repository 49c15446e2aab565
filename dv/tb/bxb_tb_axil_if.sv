// ============================================================================
// bxb_tb_axil_if.sv : AXI4-Lite signals driven by the host model
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */  // class members are set by $fscanf and read through handles
/* verilator lint_off UNDRIVEN */  // interface signals are driven from the host class
/* verilator lint_off VARHIDDEN */  // constructor arguments carry the names of the members they set
/* verilator lint_off DECLFILENAME */  // a class file holds a few small related classes

interface bxb_tb_axil_if (
    input logic clk
);
  logic [31:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [31:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
  logic        irq;
  logic        rst_n;
endinterface
