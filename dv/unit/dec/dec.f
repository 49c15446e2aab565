-f rtl/bxb_dec.f
+incdir+dv/unit/dec
dv/common/bxb_tb_code_pkg.sv
dv/unit/dec/tb_dec_pkg.sv
dv/unit/dec/tb_dec.sv
