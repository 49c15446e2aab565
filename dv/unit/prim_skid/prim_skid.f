rtl/bxb_skid.sv
dv/unit/prim_skid/tb_prim_skid.sv
