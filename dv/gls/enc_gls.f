rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_enc_pkg.sv
rtl/bxb_ram_pkg.sv
dv/gls/bxb_enc_gates.sv
+incdir+dv/unit/enc
dv/common/bxb_tb_code_pkg.sv
dv/unit/enc/tb_enc_pkg.sv
dv/unit/enc/tb_enc.sv
