+incdir+dv/tb
+incdir+dv/tb/tests
dv/tb/bxb_tb_axil_if.sv
dv/tb/bxb_tb_pkg.sv
dv/tb/bxb_tb_axi_mem.sv
dv/tb/bxb_tb_msg_mon.sv
dv/tb/tb_top.sv
