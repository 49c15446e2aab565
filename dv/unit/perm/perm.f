rtl/bxb_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_perm_shift.sv
rtl/bxb_perm_matrix.sv
rtl/bxb_perm.sv
dv/unit/perm/tb_perm.sv
