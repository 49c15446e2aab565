UNIT_TESTS += prim_ram_1r1w_late_macro
prim_ram_1r1w_late_macro_TOP   := tb_prim_ram_1r1w
prim_ram_1r1w_late_macro_SEEDS := 1 2 3
