UNIT_TESTS += cnp
cnp_TOP   := tb_cnp
cnp_SEEDS := 1 2 3

# The C++ of this model is built at -O1 instead of the default -Os, which
# takes less compile time and gives a faster run
cnp_VMAKE := OPT_FAST=-O1
