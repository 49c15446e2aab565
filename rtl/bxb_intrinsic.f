rtl/bxb_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_fifo.sv
rtl/bxb_skid.sv
rtl/bxb_intrinsic_lane.sv
rtl/bxb_intrinsic.sv
