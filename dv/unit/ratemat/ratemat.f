rtl/bxb_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_fifo.sv
rtl/bxb_skid.sv
rtl/bxb_ratemat_unpack.sv
rtl/bxb_ratemat_pack.sv
rtl/bxb_ratemat.sv
dv/unit/ratemat/tb_ratemat.sv
