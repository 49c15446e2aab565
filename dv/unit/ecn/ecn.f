rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ecn.sv
dv/common/bxb_tb_ecn_ref_pkg.sv
dv/formal/bxb_ecn_checker.sv
dv/formal/bxb_ecn_bind.sv
dv/unit/ecn/tb_ecn.sv
