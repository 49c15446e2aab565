rtl/bxb_clk_gate.sv
dv/unit/prim_clk_gate/tb_prim_clk_gate.sv
