+define+TB_RAM_GATED
rtl/bxb_ram_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ram_1r1w.sv
dv/unit/prim_ram_1r1w/tb_prim_ram_1r1w.sv
