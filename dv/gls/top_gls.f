rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_offset_table_pkg.sv
rtl/bxb_host_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_enc_pkg.sv
rtl/bxb_ram_pkg.sv
dv/gls/bxb_top_gates.sv
+define+BXB_TB_REDUCED
+incdir+dv/tb
+incdir+dv/tb/tests
dv/tb/bxb_tb_axil_if.sv
dv/tb/bxb_tb_pkg.sv
dv/tb/bxb_tb_axi_mem.sv
dv/gls/bxb_tb_msg_mon_gates.sv
dv/tb/tb_top.sv
