UNIT_TESTS += intrinsic
intrinsic_TOP   := tb_intrinsic
intrinsic_SEEDS := 1 2 3
