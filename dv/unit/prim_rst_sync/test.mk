UNIT_TESTS += prim_rst_sync
prim_rst_sync_TOP   := tb_prim_rst_sync
prim_rst_sync_SEEDS := 1 2 3
