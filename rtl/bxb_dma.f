rtl/bxb_pkg.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_clk_gate.sv
rtl/bxb_fifo.sv
rtl/bxb_skid.sv
rtl/bxb_dma_arb.sv
rtl/bxb_dma_split.sv
rtl/bxb_dma_issue.sv
rtl/bxb_dma_rd.sv
rtl/bxb_dma_wr.sv
rtl/bxb_dma.sv
