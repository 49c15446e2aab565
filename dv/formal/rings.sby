# ============================================================================
# rings.sby : submission and completion rings at 4, 2 and 4 slots
# ============================================================================

[tasks]
fetch
cpl
jobs

[options]
mode prove
fetch: timeout 300
cpl:   timeout 300
# The job table's clock gates are read as a latch and an AND, so one cycle
# is two steps
jobs:  multiclock on
jobs:  depth 2
jobs:  timeout 600

[engines]
fetch: abc pdr
cpl:   abc pdr
jobs:  smtbmc bitwuzla

[script]
fetch: read_slang -D FORMAL -D SYNTHESIS -D RINGS_NO_CPL bxb_pkg.sv bxb_host_pkg.sv bxb_regs_fetch.sv bxb_regs_cpl.sv bxb_regs_fetch_checker.sv bxb_regs_cpl_checker.sv bxb_host_model.sv bxb_rings_formal.sv --top bxb_rings_formal
cpl:   read_slang -D FORMAL -D SYNTHESIS -D RINGS_NO_FETCH bxb_pkg.sv bxb_host_pkg.sv bxb_regs_fetch.sv bxb_regs_cpl.sv bxb_regs_fetch_checker.sv bxb_regs_cpl_checker.sv bxb_host_model.sv bxb_rings_formal.sv --top bxb_rings_formal
fetch: prep -top bxb_rings_formal
cpl:   prep -top bxb_rings_formal
jobs:  read_slang -D FORMAL -D SYNTHESIS bxb_pkg.sv bxb_host_pkg.sv bxb_clk_gate.sv bxb_fifo.sv bxb_regs_fetch.sv bxb_regs_cpl.sv bxb_regs_check.sv bxb_regs_jobs.sv bxb_regs_jobs_checker.sv bxb_host_model.sv bxb_jobs_formal.sv --top bxb_jobs_formal
jobs:  prep -top bxb_jobs_formal

[files]
rtl/bxb_pkg.sv
rtl/bxb_host_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_fifo.sv
rtl/bxb_regs_fetch.sv
rtl/bxb_regs_cpl.sv
rtl/bxb_regs_check.sv
rtl/bxb_regs_jobs.sv
dv/formal/bxb_regs_fetch_checker.sv
dv/formal/bxb_regs_cpl_checker.sv
dv/formal/bxb_regs_jobs_checker.sv
dv/formal/bxb_host_model.sv
dv/formal/bxb_rings_formal.sv
dv/formal/bxb_jobs_formal.sv
