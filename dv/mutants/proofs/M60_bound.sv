// ============================================================================
// M60_bound.sv : uniform decision write of bxb_msgmem for the M60 proof
// ============================================================================

module bxb_msgmem_dec_bound
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    // Four lanes as in CFG_REDUCED, with 64 symbols and 128 edges
    parameter cfg_t CFG = '{
        lanes: 4,
        ports: 8,
        nm_max: 32,
        n_max: 64,
        edge_max: 128,
        mb_max: 12,
        nb_max: 36,
        iter_max: 32,
        codes: 16,
        ecn_bubbles: 9,
        jobs_max: 4
    },
    localparam int unsigned LANES = CFG.lanes,
    localparam int unsigned OUT_SYMS = BEAT_ENTRIES,
    localparam int unsigned OUT_WORDS = CFG.n_max / OUT_SYMS,
    localparam int unsigned OUT_WORD_W = $clog2(OUT_WORDS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         half,
    input  logic                         out_half,
    input  logic                         dec_clear,
    input  logic                         rd_valid,
    input  mem_rd_req_t                  rd_req      [   LANES],
    output beat_t                        rd_v1       [   LANES],
    output beat_t                        rd_v2       [   LANES],
    output count_t                       rd_count1   [   LANES],
    output count_t                       rd_count2   [   LANES],
    output beat_t                        rd_intr     [   LANES],
    output chan_t                        rd_chan     [   LANES],
    input  logic                         wr_valid,
    input  mem_wr_req_t                  wr_req      [   LANES],
    input  cnp_beat_t                    wr_msg      [   LANES],
    output logic                         delta_valid,
    output sym_t                         delta       [   LANES],
    input  logic                         load_valid  [   LANES],
    input  load_beat_t                   load_beat   [   LANES],
    input  logic                         out_rd_valid,
    input  logic        [OUT_WORD_W-1:0] out_rd_word,
    output sym_t                         out_rd_sym  [OUT_SYMS]
);

  // The bound that a_dec_en_uniform asserts in the tests
  mem_wr_req_t wr_bounded[LANES];

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      wr_bounded[b]        = wr_req[b];
      wr_bounded[b].dec_en = wr_req[0].dec_en;
    end
  end

  bxb_msgmem #(
      .CFG(CFG)
  ) u_msgmem (
      .clk         (clk),
      .rst_n       (rst_n),
      .half        (half),
      .out_half    (out_half),
      .dec_clear   (dec_clear),
      .rd_valid    (rd_valid),
      .rd_req      (rd_req),
      .rd_v1       (rd_v1),
      .rd_v2       (rd_v2),
      .rd_count1   (rd_count1),
      .rd_count2   (rd_count2),
      .rd_intr     (rd_intr),
      .rd_chan     (rd_chan),
      .wr_valid    (wr_valid),
      .wr_req      (wr_bounded),
      .wr_msg      (wr_msg),
      .delta_valid (delta_valid),
      .delta       (delta),
      .load_valid  (load_valid),
      .load_beat   (load_beat),
      .out_rd_valid(out_rd_valid),
      .out_rd_word (out_rd_word),
      .out_rd_sym  (out_rd_sym)
  );

endmodule
