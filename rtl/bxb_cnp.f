rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_cnp_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ecn.sv
rtl/bxb_cnp_ring.sv
rtl/bxb_cnp_dec.sv
rtl/bxb_cnp_port.sv
rtl/bxb_cnp_front.sv
rtl/bxb_cnp_beat.sv
rtl/bxb_cnp_lane.sv
rtl/bxb_cnp_ctl.sv
rtl/bxb_cnp.sv
