# ============================================================================
# M49.eqy : mutant M49 of bxb_cnp_dec against the product
# ============================================================================

# The defaults of the window multiplexer are read only for windows past the
# ring. In both designs the window register reaches its readers through the
# bound of M49_bound.sv, which a_window_in_ring asserts in the CNP tests. The
# register output (u_window_bound.raw) is the matched point, and the bounded
# window is not matched, so that it stays inside the compared logic.
[gold]
read_slang -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_cnp_dec.sv dv/mutants/proofs/M49_bound.sv --top bxb_cnp_dec
hierarchy -top bxb_cnp_dec
flatten
connect -port $driver$window Q u_window_bound.raw
connect -set window u_window_bound.bounded
prep -top bxb_cnp_dec

[gate]
read_slang -D SYNTHESIS build/mutants/M49/rtl/bxb_pkg.sv build/mutants/M49/rtl/bxb_gf_tables_pkg.sv build/mutants/M49/rtl/bxb_cnp_dec.sv dv/mutants/proofs/M49_bound.sv --top bxb_cnp_dec
hierarchy -top bxb_cnp_dec
flatten
connect -port $driver$window Q u_window_bound.raw
connect -set window u_window_bound.bounded
prep -top bxb_cnp_dec

[match *]
gold-nomatch window
gate-nomatch window
gold-nomatch u_window_bound.bounded
gate-nomatch u_window_bound.bounded

[strategy sat]
use sat
depth 1
