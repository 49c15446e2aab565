rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_msgmem.sv
dv/unit/msgmem/tb_msgmem.sv
