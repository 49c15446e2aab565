-f rtl/bxb_enc.f
+incdir+dv/unit/enc
dv/common/bxb_tb_code_pkg.sv
dv/unit/enc/tb_enc_pkg.sv
dv/unit/enc/tb_enc.sv
