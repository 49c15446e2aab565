rtl/bxb_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_sched_frame.sv
dv/unit/sched_frame/tb_sched_frame.sv
