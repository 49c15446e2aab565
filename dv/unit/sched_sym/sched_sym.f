rtl/bxb_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_fifo.sv
rtl/bxb_sched_sym.sv
dv/unit/sched_sym/tb_sched_sym.sv
