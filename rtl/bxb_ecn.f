rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ecn.sv
