UNIT_TESTS += msgmem
msgmem_TOP   := tb_msgmem
msgmem_SEEDS := 1 2 3
