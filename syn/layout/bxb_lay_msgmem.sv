// ============================================================================
// bxb_lay_msgmem.sv : message memory at the layout configuration
// ============================================================================

module bxb_lay_msgmem
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    localparam cfg_t        CFG        = CFG_LAYOUT,
    localparam int unsigned LANES      = CFG.lanes,
    localparam int unsigned OUT_SYMS   = BEAT_ENTRIES,
    localparam int unsigned OUT_WORD_W = $clog2(CFG.n_max / OUT_SYMS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          half,
    input  logic                          out_half,
    input  logic                          dec_clear,
    input  logic                          rd_valid,
    input  mem_rd_req_t                   rd_req        [   LANES],
    output beat_t                         rd_v1         [   LANES],
    output beat_t                         rd_v2         [   LANES],
    output count_t                        rd_count1     [   LANES],
    output count_t                        rd_count2     [   LANES],
    output beat_t                         rd_intr       [   LANES],
    output chan_t                         rd_chan       [   LANES],
    input  logic                          wr_valid,
    input  mem_wr_req_t                   wr_req        [   LANES],
    input  cnp_beat_t                     wr_msg        [   LANES],
    output logic                          delta_valid,
    output sym_t                          delta         [   LANES],
    input  logic                          load_valid    [   LANES],
    input  load_beat_t                    load_beat     [   LANES],
    input  logic                          soft_busy,
    input  logic                          vnu_valid,
    input  msg_beat_t                     vnu_msg       [   LANES],
    input  ldr_t                          vnu_gamma     [   LANES],
    input  logic                          soft_wr_valid,
    input  soft_wr_req_t                  soft_wr_req,
    input  logic                          sym_rd_valid,
    input  sym_rd_req_t                   sym_rd_req,
    output beat_t                         sym_rd_entries,
    output soft_rec_t                     sym_rd_rec,
    input  logic                          out_rd_valid,
    input  logic         [OUT_WORD_W-1:0] out_rd_word,
    output sym_t                          out_rd_sym    [OUT_SYMS]
);

  bxb_msgmem #(
      .CFG(CFG)
  ) u_msgmem (
      .clk           (clk),
      .rst_n         (rst_n),
      .half          (half),
      .out_half      (out_half),
      .dec_clear     (dec_clear),
      .rd_valid      (rd_valid),
      .rd_req        (rd_req),
      .rd_v1         (rd_v1),
      .rd_v2         (rd_v2),
      .rd_count1     (rd_count1),
      .rd_count2     (rd_count2),
      .rd_intr       (rd_intr),
      .rd_chan       (rd_chan),
      .wr_valid      (wr_valid),
      .wr_req        (wr_req),
      .wr_msg        (wr_msg),
      .delta_valid   (delta_valid),
      .delta         (delta),
      .load_valid    (load_valid),
      .load_beat     (load_beat),
      .soft_busy     (soft_busy),
      .vnu_valid     (vnu_valid),
      .vnu_msg       (vnu_msg),
      .vnu_gamma     (vnu_gamma),
      .soft_wr_valid (soft_wr_valid),
      .soft_wr_req   (soft_wr_req),
      .sym_rd_valid  (sym_rd_valid),
      .sym_rd_req    (sym_rd_req),
      .sym_rd_entries(sym_rd_entries),
      .sym_rd_rec    (sym_rd_rec),
      .out_rd_valid  (out_rd_valid),
      .out_rd_word   (out_rd_word),
      .out_rd_sym    (out_rd_sym)
  );

endmodule
