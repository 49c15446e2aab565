# ============================================================================
# M60.eqy : mutant M60 of bxb_msgmem against the product
# ============================================================================

# The decision change is flagged from the decision write enable of one bank.
# Both designs are read through the wrapper of M60_bound.sv, which gives
# every bank the enable of bank 0, as a_dec_en_uniform asserts in the tests.
[gold]
read_slang -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_sched_pkg.sv rtl/bxb_ram_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_ram_1r1w.sv rtl/bxb_msgmem.sv dv/mutants/proofs/M60_bound.sv --top bxb_msgmem_dec_bound
prep -top bxb_msgmem_dec_bound

[gate]
read_slang -D SYNTHESIS build/mutants/M60/rtl/bxb_pkg.sv build/mutants/M60/rtl/bxb_gf_tables_pkg.sv build/mutants/M60/rtl/bxb_sched_pkg.sv build/mutants/M60/rtl/bxb_ram_pkg.sv build/mutants/M60/rtl/bxb_clk_gate.sv build/mutants/M60/rtl/bxb_ram_1r1w.sv build/mutants/M60/rtl/bxb_msgmem.sv dv/mutants/proofs/M60_bound.sv --top bxb_msgmem_dec_bound
prep -top bxb_msgmem_dec_bound

[strategy sat]
use sat
depth 1
