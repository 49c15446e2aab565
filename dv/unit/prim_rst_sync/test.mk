UNIT_TESTS += prim_rst_sync
prim_rst_sync_TOP   := tb_prim_rst_sync
prim_rst_sync_SEEDS := 1 2 3 4 5 6 7 8
