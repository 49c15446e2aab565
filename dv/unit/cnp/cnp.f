rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_cnp_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ecn.sv
dv/formal/bxb_ecn_checker.sv
dv/formal/bxb_ecn_bind.sv
rtl/bxb_cnp_ring.sv
rtl/bxb_cnp_dec.sv
rtl/bxb_cnp_port.sv
rtl/bxb_cnp_front.sv
rtl/bxb_cnp_beat.sv
rtl/bxb_cnp_lane.sv
rtl/bxb_cnp_ctl.sv
rtl/bxb_cnp.sv
dv/common/bxb_tb_ecn_ref_pkg.sv
dv/unit/cnp/tb_cnp.sv
