UNIT_TESTS += dma
dma_TOP   := tb_dma
dma_SEEDS := 1 2 3
