rtl/bxb_ram_pkg.sv
rtl/bxb_ram_sp.sv
dv/unit/prim_ram_sp/tb_prim_ram_sp.sv
