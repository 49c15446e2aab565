// ============================================================================
// bxb_enc_gates.sv : encoder ports around its synthesized netlist
// ============================================================================

// The netlist module is renamed bxb_enc_gates when it is copied into the
// build, so that the unit testbench instantiates this shell unchanged. The
// netlist flattens every struct port into a vector of the same width.
module bxb_enc
  import bxb_pkg::*;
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

  bxb_enc_gates u_gates (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .job_aborted  (job_aborted),
      .abort_valid  (abort_valid),
      .abort_seq    (abort_seq),
      .ct_req_valid (ct_req_valid),
      .ct_req_ready (ct_req_ready),
      .ct_req       (ct_req),
      .ct_rsp_valid (ct_rsp_valid),
      .ct_rsp       (ct_rsp),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd       (rd_cmd),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .wr_cmd_valid (wr_cmd_valid),
      .wr_cmd_ready (wr_cmd_ready),
      .wr_cmd       (wr_cmd),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .wr_rsp       (wr_rsp),
      .result_valid (result_valid),
      .result_ready (result_ready),
      .result       (result)
  );

  // Control outputs after reset
  logic        [7:0] control;
  logic              reset_seen;
  logic              released;
  int unsigned       known_cycles;
  int unsigned       unknown_cycles;

  assign control = {
    job_ready,
    ct_req_valid,
    rd_cmd_valid,
    rd_data_ready,
    wr_cmd_valid,
    wr_data_valid,
    wr_rsp_ready,
    result_valid
  };

  initial begin
    reset_seen     = 1'b0;
    released       = 1'b0;
    known_cycles   = 0;
    unknown_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen = 1'b1;
    if (reset_seen && rst_n === 1'b1) released = 1'b1;
    if (released) begin
      if ($isunknown(control)) begin
        unknown_cycles++;
        $error("bxb_enc_gates: control output unknown after reset (%b)", control);
      end else begin
        known_cycles++;
      end
    end
  end

  final begin
    $display("bxb_enc_gates: control outputs known on %0d cycles after reset, unknown on %0d",
             known_cycles, unknown_cycles);
    if (known_cycles == 0 || unknown_cycles != 0) begin
      $error("bxb_enc_gates: control outputs not shown known after reset");
    end
  end

endmodule
