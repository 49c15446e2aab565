rtl/bxb_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_fifo.sv
rtl/bxb_perm_shift.sv
rtl/bxb_perm_matrix.sv
rtl/bxb_perm.sv
rtl/bxb_msgmem.sv
rtl/bxb_sched_table.sv
rtl/bxb_sched_hazard.sv
rtl/bxb_sched_soft.sv
rtl/bxb_sched_issue.sv
rtl/bxb_sched_write.sv
rtl/bxb_sched_synd.sv
rtl/bxb_sched_sym.sv
rtl/bxb_sched_out.sv
rtl/bxb_sched_frame.sv
rtl/bxb_sched.sv
rtl/bxb_dec_path.sv
dv/unit/sched/tb_sched.sv
