# ============================================================================
# pnr_runs.mk : layout runs of the block
# ============================================================================
# A run is named in PNR_RUNS and described by variables NAME.FIELD. The field
# top names the module laid out (a wrapper module for a reduced configuration)
# and files its file list. Any field in capitals is a variable of the layout
# flow, given to it for this run only and taking the place of the value in
# syn/config.mk. The field off_track, when set, lets the router leave the
# tracks to reach pins. `make pnr-NAME` runs one, into build/pnr/NAME.

# ----------------------------------------------------------------------------
# bxb_load
# ----------------------------------------------------------------------------
# 1,171 ports on a small block, so the die is set by its pin sites
PNR_RUNS                  += load
load.top                   = bxb_load
load.files                 = rtl/bxb_top.f
load.CORE_UTILIZATION      = 15

# ----------------------------------------------------------------------------
# bxb_ratemat
# ----------------------------------------------------------------------------
PNR_RUNS                  += ratemat
ratemat.top                = bxb_ratemat
ratemat.files              = rtl/bxb_top.f

# ----------------------------------------------------------------------------
# bxb_dma
# ----------------------------------------------------------------------------
PNR_RUNS                  += dma
dma.top                    = bxb_dma
dma.files                  = rtl/bxb_top.f

# ----------------------------------------------------------------------------
# bxb_codetab
# ----------------------------------------------------------------------------
# 42 register files. The placer may turn the pin columns of two of them to
# face each other, so each keeps 8 um clear on its sides for the pins to
# fan out, which takes a lower utilization.
PNR_RUNS                  += codetab
codetab.top                = bxb_codetab
codetab.files              = rtl/bxb_top.f
codetab.CORE_UTILIZATION   = 25
codetab.MACRO_PLACE_HALO   = 8 4

# ----------------------------------------------------------------------------
# bxb_regs, with bxb_codetab inside
# ----------------------------------------------------------------------------
# The register files of bxb_codetab with the same clearance, and the router
# free to leave the tracks to reach their pins
PNR_RUNS                  += regs
regs.top                   = bxb_regs
regs.files                 = rtl/bxb_top.f
regs.CORE_UTILIZATION      = 25
regs.MACRO_PLACE_HALO      = 8 4
regs.off_track             = 1
