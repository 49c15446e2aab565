# ============================================================================
# rings.sby : submission and completion rings at 4, 2 and 4 slots
# ============================================================================

[tasks]
fetch
cpl

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
fetch: read_slang -D FORMAL -D SYNTHESIS -D RINGS_NO_CPL bxb_pkg.sv bxb_host_pkg.sv bxb_regs_fetch.sv bxb_regs_cpl.sv bxb_regs_fetch_checker.sv bxb_regs_cpl_checker.sv bxb_rings_formal.sv --top bxb_rings_formal
cpl:   read_slang -D FORMAL -D SYNTHESIS -D RINGS_NO_FETCH bxb_pkg.sv bxb_host_pkg.sv bxb_regs_fetch.sv bxb_regs_cpl.sv bxb_regs_fetch_checker.sv bxb_regs_cpl_checker.sv bxb_rings_formal.sv --top bxb_rings_formal
prep -top bxb_rings_formal

[files]
rtl/bxb_pkg.sv
rtl/bxb_host_pkg.sv
rtl/bxb_regs_fetch.sv
rtl/bxb_regs_cpl.sv
dv/formal/bxb_regs_fetch_checker.sv
dv/formal/bxb_regs_cpl_checker.sv
dv/formal/bxb_rings_formal.sv
