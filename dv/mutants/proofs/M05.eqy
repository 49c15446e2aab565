# ============================================================================
# M05.eqy : mutant M05 of bxb_codetab against the product
# ============================================================================

[gold]
read_slang -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_sched_pkg.sv rtl/bxb_enc_pkg.sv rtl/bxb_host_pkg.sv rtl/bxb_ram_pkg.sv rtl/bxb_ram_1r1w.sv rtl/bxb_clk_gate.sv rtl/bxb_codetab_enc.sv rtl/bxb_codetab_slot.sv rtl/bxb_codetab_rows.sv rtl/bxb_codetab.sv --top bxb_codetab
prep -top bxb_codetab

[gate]
read_slang -D SYNTHESIS build/mutants/M05/rtl/bxb_pkg.sv build/mutants/M05/rtl/bxb_gf_tables_pkg.sv build/mutants/M05/rtl/bxb_sched_pkg.sv build/mutants/M05/rtl/bxb_enc_pkg.sv build/mutants/M05/rtl/bxb_host_pkg.sv build/mutants/M05/rtl/bxb_ram_pkg.sv build/mutants/M05/rtl/bxb_ram_1r1w.sv build/mutants/M05/rtl/bxb_clk_gate.sv build/mutants/M05/rtl/bxb_codetab_enc.sv build/mutants/M05/rtl/bxb_codetab_slot.sv build/mutants/M05/rtl/bxb_codetab_rows.sv build/mutants/M05/rtl/bxb_codetab.sv --top bxb_codetab
prep -top bxb_codetab

# next_code is only read with next_found, so its net is left unmatched
[match *]
gold-nomatch next_code
gate-nomatch next_code

[collect *]
group *

[strategy sat]
use sat
depth 1
