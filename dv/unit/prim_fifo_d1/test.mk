UNIT_TESTS += prim_fifo_d1
prim_fifo_d1_TOP   := tb_prim_fifo
prim_fifo_d1_SEEDS := 1 2 3
