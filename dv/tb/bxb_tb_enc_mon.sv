// ============================================================================
// bxb_tb_enc_mon.sv : encoder handshakes, bound into bxb_enc
// ============================================================================

module bxb_tb_enc_mon
  import bxb_pkg::*;
  import bxb_tb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_valid,
    input logic                  job_ready,
    input logic [     SEQ_W-1:0] job_seq,
    input logic                  abort_valid,
    input logic [     SEQ_W-1:0] abort_seq,
    input logic                  rd_cmd_valid,
    input logic                  rd_cmd_ready,
    input logic [AXI_ADDR_W-1:0] rd_cmd_addr,
    input logic                  rd_data_valid,
    input logic                  rd_data_ready,
    input logic                  rd_data_last,
    input logic                  wr_cmd_valid,
    input logic [AXI_ADDR_W-1:0] wr_cmd_addr,
    input logic                  result_valid,
    input logic                  result_ready,
    input logic [     SEQ_W-1:0] result_seq
);

  logic take_at_compare;

  always @(negedge clk) begin
    take_at_compare <= 1'b0;
    if (!rst_n) begin
      if (tb_env != null) tb_env.enc.device_reset();
    end else if (tb_env != null) begin
      if (job_valid) tb_env.enc.job_offered(32'(job_seq), tb_env.cycle);
      if (job_valid && job_ready) begin
        take_at_compare <= (tb_env.cycle == tb_env.enc.compare_cycle);
        tb_env.enc.job_taken(32'(job_seq), tb_env.cycle);
      end
      if (abort_valid) tb_env.enc.abort_cycle[32'(abort_seq)] = tb_env.cycle;
      if (rd_cmd_valid && rd_cmd_ready) tb_env.enc.read_command(64'(rd_cmd_addr), tb_env.cycle);
      if (rd_data_valid && rd_data_ready && rd_data_last) tb_env.enc.read_end(tb_env.cycle);
      if (wr_cmd_valid) tb_env.enc.write_command(64'(wr_cmd_addr), tb_env.cycle);
      if (result_valid && result_ready) tb_env.enc.result_cycle[32'(result_seq)] = tb_env.cycle;
    end
  end

`ifndef SYNTHESIS
  // Encode job taken by the encoder in the cycle in which the job table
  // compares an abort
  c_enc_job_take :
  cover property (@(posedge clk) take_at_compare);
`endif

endmodule

bind bxb_enc bxb_tb_enc_mon u_tb_enc_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_seq      (job.seq),
    .abort_valid  (abort_valid),
    .abort_seq    (abort_seq),
    .rd_cmd_valid (rd_cmd_valid),
    .rd_cmd_ready (rd_cmd_ready),
    .rd_cmd_addr  (rd_cmd.addr),
    .rd_data_valid(rd_data_valid),
    .rd_data_ready(rd_data_ready),
    .rd_data_last (rd_data.last),
    .wr_cmd_valid (wr_cmd_valid),
    .wr_cmd_addr  (wr_cmd.addr),
    .result_valid (result_valid),
    .result_ready (result_ready),
    .result_seq   (result.seq)
);
