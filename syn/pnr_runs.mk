# ============================================================================
# pnr_runs.mk : layout runs of the block
# ============================================================================
# A run is named in PNR_RUNS and described by variables NAME.FIELD. The field
# top names the module laid out (a wrapper module for a reduced configuration)
# and files its file list, and aim, where given, the fraction of the period
# that its synthesis aims at. Any field in capitals is a variable of the layout
# flow, given to it for this run only and taking the place of the value in
# syn/config.mk. The field wrap names a layout wrapper, read after the file
# list. `make pnr-NAME` runs one, into build/pnr/NAME.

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
# The register files of bxb_codetab with the same clearance
PNR_RUNS                  += regs
regs.top                   = bxb_regs
regs.files                 = rtl/bxb_top.f
regs.CORE_UTILIZATION      = 25
regs.MACRO_PLACE_HALO      = 8 4
# Routed wires took 0.4 ps of BC hold from ends repaired to 0
regs.HOLD_SLACK_MARGIN     = 5

# ----------------------------------------------------------------------------
# bxb_enc
# ----------------------------------------------------------------------------
PNR_RUNS                  += enc
enc.top                    = bxb_enc
enc.files                  = rtl/bxb_enc.f

# ----------------------------------------------------------------------------
# Elementary step and VNU sort network
# ----------------------------------------------------------------------------
PNR_RUNS                  += ecn
ecn.top                    = bxb_ecn
ecn.files                  = rtl/bxb_ecn.f

PNR_RUNS                  += vnu_sortnet
vnu_sortnet.top            = bxb_vnu_sortnet
vnu_sortnet.files          = rtl/bxb_vnu.f

# ----------------------------------------------------------------------------
# CNP lane submodules
# ----------------------------------------------------------------------------
# Utilization follows the port count, at about 6 pins per um of die edge
PNR_RUNS                  += cnp_dec
cnp_dec.top                = bxb_cnp_dec
cnp_dec.files              = rtl/bxb_cnp.f
cnp_dec.CORE_UTILIZATION   = 7

PNR_RUNS                  += cnp_ring
cnp_ring.top               = bxb_cnp_ring
cnp_ring.files             = rtl/bxb_cnp.f
cnp_ring.CORE_UTILIZATION  = 7

PNR_RUNS                  += cnp_port
cnp_port.top               = bxb_cnp_port
cnp_port.files             = rtl/bxb_cnp.f
cnp_port.CORE_UTILIZATION  = 2

# Check table, block allocation and output order of the CNP, with the tag of
# the decoder. Its 2,096 ports are mostly the lanes' ready flags.
PNR_RUNS                  += cnp_ctl
cnp_ctl.top                = bxb_lay_cnp_ctl
cnp_ctl.files              = rtl/bxb_dec.f
cnp_ctl.wrap               = syn/layout/bxb_lay_cnp_ctl.sv
cnp_ctl.CORE_UTILIZATION   = 7

# ----------------------------------------------------------------------------
# CNP lane leaves
# ----------------------------------------------------------------------------
# bxb_cnp_lane holds instances and wiring only and is not laid out whole.
# The operand front end of a step is laid out at its default parameters,
# those of step b_2, and the input beat decode with the output register of
# the lane beside it.
PNR_RUNS                  += cnp_front
cnp_front.top              = bxb_cnp_front
cnp_front.files            = rtl/bxb_cnp.f
cnp_front.CORE_UTILIZATION = 1

# Forward step f_3, the kind that also writes a V ring and tests its room
PNR_RUNS                  += cnp_front_fwd
cnp_front_fwd.top          = bxb_lay_cnp_front_fwd
cnp_front_fwd.files        = rtl/bxb_cnp.f
cnp_front_fwd.wrap         = syn/layout/bxb_lay_cnp_front_fwd.sv
cnp_front_fwd.CORE_UTILIZATION = 2

# Merge step v_3, which reads U_4 in place of B at dc = 4
PNR_RUNS                  += cnp_front_merge
cnp_front_merge.top        = bxb_lay_cnp_front_merge
cnp_front_merge.files      = rtl/bxb_cnp.f
cnp_front_merge.wrap       = syn/layout/bxb_lay_cnp_front_merge.sv
cnp_front_merge.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_beat
cnp_beat.top               = bxb_cnp_beat
cnp_beat.files             = rtl/bxb_cnp.f
cnp_beat.CORE_UTILIZATION  = 2

# ----------------------------------------------------------------------------
# Scheduler at the layout configuration (4 lanes, nm up to 16)
# ----------------------------------------------------------------------------
# Whole, so the borders between its submodules, several of them logic on
# both sides, are placed and timed in one run
PNR_RUNS                  += sched
sched.top                  = bxb_lay_sched
sched.files                = rtl/bxb_dec.f
sched.wrap                 = syn/layout/bxb_lay_sched.sv
# The code-table response into the column table met its border in the
# layout estimate but missed it by 2 ps in the netlist at the usual aim
sched.aim                  = 0.80

# ----------------------------------------------------------------------------
# Decoder units at the layout configuration (4 lanes, nm up to 16)
# ----------------------------------------------------------------------------
PNR_RUNS                  += intrinsic
intrinsic.top              = bxb_lay_intrinsic
intrinsic.files            = rtl/bxb_intrinsic.f
intrinsic.wrap             = syn/layout/bxb_lay_intrinsic.sv

# 9,084 ports. With a pin on every track they need a 162 um die, whose
# clock tree stays inside the input hold budget. Routed wires take a few ps
# of BC hold from ends repaired on estimated wires, so hold is repaired to
# 15 ps (the unit is ps).
PNR_RUNS                  += perm
perm.top                   = bxb_lay_perm
perm.files                 = rtl/bxb_dec.f
perm.wrap                  = syn/layout/bxb_lay_perm.sv
perm.CORE_UTILIZATION      = 20
perm.PLACE_PINS_ARGS       = -min_distance 1 -min_distance_in_tracks
perm.HOLD_SLACK_MARGIN     = 15

PNR_RUNS                  += vnu_lane
vnu_lane.top               = bxb_lay_vnu_lane
vnu_lane.files             = rtl/bxb_vnu.f
vnu_lane.wrap              = syn/layout/bxb_lay_vnu_lane.sv
# Routed wires took up to 0.5 ps of BC hold from ends repaired to 0, as in
# the perm run, so hold is repaired to 15 ps here too
vnu_lane.HOLD_SLACK_MARGIN = 15

PNR_RUNS                  += msgmem
msgmem.top                 = bxb_lay_msgmem
msgmem.files               = rtl/bxb_dec.f
msgmem.wrap                = syn/layout/bxb_lay_msgmem.sv

# ----------------------------------------------------------------------------
# VNU tag delay line, with the tag of the decoder
# ----------------------------------------------------------------------------
PNR_RUNS                  += vnu_tags
vnu_tags.top               = bxb_lay_vnu_tags
vnu_tags.files             = rtl/bxb_dec.f
vnu_tags.wrap              = syn/layout/bxb_lay_vnu_tags.sv

# ----------------------------------------------------------------------------
# Reset synchronizer
# ----------------------------------------------------------------------------
# Two flops and three ports, so the die is set by the power grid, not by
# the cells
PNR_RUNS                  += rst_sync
rst_sync.top               = bxb_rst_sync
rst_sync.files             = rtl/bxb_top.f
rst_sync.CORE_UTILIZATION  = 1
