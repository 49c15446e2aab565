# ============================================================================
# M19.eqy : mutant M19 of bxb_ratemat against the product
# ============================================================================

[gold]
read_slang -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_fifo.sv rtl/bxb_skid.sv rtl/bxb_ratemat_unpack.sv rtl/bxb_ratemat_pack.sv rtl/bxb_ratemat.sv --top bxb_ratemat
prep -top bxb_ratemat

[gate]
read_slang -D SYNTHESIS build/mutants/M19/rtl/bxb_pkg.sv build/mutants/M19/rtl/bxb_clk_gate.sv build/mutants/M19/rtl/bxb_fifo.sv build/mutants/M19/rtl/bxb_skid.sv build/mutants/M19/rtl/bxb_ratemat_unpack.sv build/mutants/M19/rtl/bxb_ratemat_pack.sv build/mutants/M19/rtl/bxb_ratemat.sv --top bxb_ratemat
prep -top bxb_ratemat

[strategy sat]
use sat
depth 1
