rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_enc_pkg.sv
rtl/bxb_offset_table_pkg.sv
rtl/bxb_host_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_fifo.sv
rtl/bxb_codetab_enc.sv
rtl/bxb_codetab_slot.sv
rtl/bxb_codetab_rows.sv
rtl/bxb_codetab.sv
rtl/bxb_regs_fetch.sv
rtl/bxb_regs_check.sv
rtl/bxb_regs_cpl.sv
rtl/bxb_regs_jobs.sv
rtl/bxb_regs_axil.sv
rtl/bxb_regs.sv
dv/formal/bxb_regs_fetch_checker.sv
dv/formal/bxb_regs_cpl_checker.sv
dv/formal/bxb_regs_jobs_checker.sv
dv/formal/bxb_regs_bind.sv
dv/unit/regs/tb_regs.sv
