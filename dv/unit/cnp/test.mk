UNIT_TESTS += cnp
cnp_TOP   := tb_cnp
cnp_SEEDS := 1 2 3

# Seed 3 alone gives the Verilator counts of all three, and runs in Verilator
# take three times as long as in the simulator
cnp_VSEEDS := 3

# The C++ of this model is built at -O1 rather than the default -O0,
# because its runs take about a minute; against -Os it took a quarter less
# compile time
cnp_VMAKE := OPT_FAST=-O1
