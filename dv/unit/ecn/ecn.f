rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_ecn.sv
dv/common/bxb_tb_ecn_ref_pkg.sv
dv/unit/ecn/tb_ecn.sv
