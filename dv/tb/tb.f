+incdir+dv/tb
+incdir+dv/tb/tests
dv/tb/bxb_tb_axil_if.sv
dv/tb/bxb_tb_pkg.sv
dv/tb/bxb_tb_axi_mem.sv
dv/tb/bxb_tb_msg_mon.sv
dv/tb/bxb_tb_enc_mon.sv
dv/tb/tb_top.sv
dv/formal/bxb_ecn_checker.sv
dv/formal/bxb_ecn_bind.sv
dv/formal/bxb_regs_fetch_checker.sv
dv/formal/bxb_regs_cpl_checker.sv
dv/formal/bxb_regs_jobs_checker.sv
dv/formal/bxb_regs_bind.sv
