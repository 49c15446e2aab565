rtl/bxb_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_fifo.sv
rtl/bxb_skid.sv
rtl/bxb_intrinsic_lane.sv
rtl/bxb_intrinsic.sv
dv/unit/intrinsic/tb_intrinsic_ref_pkg.sv
dv/unit/intrinsic/tb_intrinsic.sv
