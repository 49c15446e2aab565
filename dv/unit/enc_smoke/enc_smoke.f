-f rtl/bxb_enc.f
dv/unit/enc_smoke/tb_enc_smoke.sv
