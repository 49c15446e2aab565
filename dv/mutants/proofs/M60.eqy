# ============================================================================
# M60.eqy : mutant M60 of bxb_msgmem against the product
# ============================================================================

# The decision change is flagged from the decision write enable of one bank.
# Both designs are read through the wrapper of M60_bound.sv, which gives
# every bank the enable of bank 0, as a_dec_en_uniform asserts in the tests.
# The wrapper builds the memory at four lanes with 64 symbols and 128 edges,
# because at full size the partition step alone ran past 20 min. The changed
# register reads only the write valid and the enables of banks 0 and 1, which
# the bound makes equal at every size. The RAM wrappers and clock gates are
# the same in both designs and are read as black boxes, each with its own
# port widths. The bounded request and the per-bank decision writes are not
# matched, so that the bound stays inside the compared logic.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_sched_pkg.sv rtl/bxb_ram_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_ram_1r1w.sv rtl/bxb_msgmem.sv dv/mutants/proofs/M60_bound.sv --top bxb_msgmem_dec_bound
hierarchy -top bxb_msgmem_dec_bound
blackbox bxb_ram_1r1w$* bxb_clk_gate$*
prep -top bxb_msgmem_dec_bound
flatten
opt_clean

[gate]
read_slang --keep-hierarchy -D SYNTHESIS build/mutants/M60/rtl/bxb_pkg.sv build/mutants/M60/rtl/bxb_gf_tables_pkg.sv build/mutants/M60/rtl/bxb_sched_pkg.sv build/mutants/M60/rtl/bxb_ram_pkg.sv build/mutants/M60/rtl/bxb_clk_gate.sv build/mutants/M60/rtl/bxb_ram_1r1w.sv build/mutants/M60/rtl/bxb_msgmem.sv dv/mutants/proofs/M60_bound.sv --top bxb_msgmem_dec_bound
hierarchy -top bxb_msgmem_dec_bound
blackbox bxb_ram_1r1w$* bxb_clk_gate$*
prep -top bxb_msgmem_dec_bound
flatten
opt_clean

[match *]
gold-nomatch wr_bounded
gate-nomatch wr_bounded
gold-nomatch u_msgmem.wr_req
gate-nomatch u_msgmem.wr_req
gold-nomatch u_msgmem.g_bank*.dec_write
gate-nomatch u_msgmem.g_bank*.dec_write

[collect *]
group *

[strategy sat]
use sat
depth 1
