-f rtl/bxb_enc.f
dv/common/bxb_tb_code_pkg.sv
dv/unit/enc/tb_enc_pkg.sv
dv/unit/enc_smoke/tb_enc_smoke.sv
