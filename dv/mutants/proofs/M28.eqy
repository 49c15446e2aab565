# ============================================================================
# M28.eqy : mutant M28 of bxb_load against the product
# ============================================================================

[gold]
read_slang -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_load.sv --top bxb_load
prep -top bxb_load

[gate]
read_slang -D SYNTHESIS build/mutants/M28/rtl/bxb_pkg.sv build/mutants/M28/rtl/bxb_load.sv --top bxb_load
prep -top bxb_load

[collect *]
group *

[strategy sat]
use sat
depth 1
