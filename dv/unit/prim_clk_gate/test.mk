UNIT_TESTS += prim_clk_gate
prim_clk_gate_TOP   := tb_prim_clk_gate
prim_clk_gate_SEEDS := 1 2 3
