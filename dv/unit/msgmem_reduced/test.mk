UNIT_TESTS += msgmem_reduced
msgmem_reduced_TOP   := tb_msgmem
msgmem_reduced_SEEDS := 1 2 3
