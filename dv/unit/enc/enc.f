-f rtl/bxb_enc.f
+incdir+dv/unit/enc
dv/unit/enc/tb_enc_pkg.sv
dv/unit/enc/tb_enc.sv
