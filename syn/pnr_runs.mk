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

# The long rings (128 entries) and the input rings U_1 to U_8 (192) have the
# pins of the ring of 64 entries and up to three times its flops, so their
# utilization rises with the depth
PNR_RUNS                  += cnp_ring_128
cnp_ring_128.top           = bxb_lay_cnp_ring_128
cnp_ring_128.files         = rtl/bxb_cnp.f
cnp_ring_128.wrap          = syn/layout/bxb_lay_cnp_ring_128.sv
cnp_ring_128.CORE_UTILIZATION = 12

PNR_RUNS                  += cnp_ring_192
cnp_ring_192.top           = bxb_lay_cnp_ring_192
cnp_ring_192.files         = rtl/bxb_cnp.f
cnp_ring_192.wrap          = syn/layout/bxb_lay_cnp_ring_192.sv
cnp_ring_192.CORE_UTILIZATION = 18

PNR_RUNS                  += cnp_port
cnp_port.top               = bxb_cnp_port
cnp_port.files             = rtl/bxb_cnp.f
cnp_port.CORE_UTILIZATION  = 2

# Ports 1 to 7, each comparing dc with its own number
PNR_RUNS                  += cnp_port_1
cnp_port_1.top             = bxb_lay_cnp_port_1
cnp_port_1.files           = rtl/bxb_cnp.f
cnp_port_1.wrap            = syn/layout/bxb_lay_cnp_port_1.sv
cnp_port_1.CORE_UTILIZATION = 2

PNR_RUNS                  += cnp_port_2
cnp_port_2.top             = bxb_lay_cnp_port_2
cnp_port_2.files           = rtl/bxb_cnp.f
cnp_port_2.wrap            = syn/layout/bxb_lay_cnp_port_2.sv
cnp_port_2.CORE_UTILIZATION = 2

# Ports 3 to 7 read a V ring of 128 entries. Their path from out_slot, an
# early input, through the 12-way base multiplexer and that read to
# out_entries, a late output, missed WC setup by 38 to 132 ps on the die of
# utilization 2, so their dies are made smaller, and port 3 also takes a
# lower aim and a setup repair margin (ps). The read now starts from
# out_base, a register of the control. Its path to out_entries is the worst
# of port 3, and the paths from out_beat and from out_slot through the count
# to the zeroing of entries follow within 6 ps.
PNR_RUNS                  += cnp_port_3
cnp_port_3.top             = bxb_lay_cnp_port_3
cnp_port_3.files           = rtl/bxb_cnp.f
cnp_port_3.wrap            = syn/layout/bxb_lay_cnp_port_3.sv
cnp_port_3.CORE_UTILIZATION = 3
cnp_port_3.aim            = 0.80
cnp_port_3.SETUP_SLACK_MARGIN = 50

PNR_RUNS                  += cnp_port_4
cnp_port_4.top             = bxb_lay_cnp_port_4
cnp_port_4.files           = rtl/bxb_cnp.f
cnp_port_4.wrap            = syn/layout/bxb_lay_cnp_port_4.sv
cnp_port_4.CORE_UTILIZATION = 4

PNR_RUNS                  += cnp_port_5
cnp_port_5.top             = bxb_lay_cnp_port_5
cnp_port_5.files           = rtl/bxb_cnp.f
cnp_port_5.wrap            = syn/layout/bxb_lay_cnp_port_5.sv
cnp_port_5.CORE_UTILIZATION = 4

PNR_RUNS                  += cnp_port_6
cnp_port_6.top             = bxb_lay_cnp_port_6
cnp_port_6.files           = rtl/bxb_cnp.f
cnp_port_6.wrap            = syn/layout/bxb_lay_cnp_port_6.sv
cnp_port_6.CORE_UTILIZATION = 4

PNR_RUNS                  += cnp_port_7
cnp_port_7.top             = bxb_lay_cnp_port_7
cnp_port_7.files           = rtl/bxb_cnp.f
cnp_port_7.wrap            = syn/layout/bxb_lay_cnp_port_7.sv
cnp_port_7.CORE_UTILIZATION = 4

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

# The front ends of the other steps keep every port of bxb_cnp_front. Those
# of f_2, f_4 to f_7 and b_7 take no alternate ring but keep its 2,664 input
# pins, so their dies are set by the pins below a utilization of 1.
PNR_RUNS                  += cnp_front_f2
cnp_front_f2.top           = bxb_lay_cnp_front_f2
cnp_front_f2.files         = rtl/bxb_cnp.f
cnp_front_f2.wrap          = syn/layout/bxb_lay_cnp_front_f2.sv
cnp_front_f2.CORE_UTILIZATION = 0.7

PNR_RUNS                  += cnp_front_f4
cnp_front_f4.top           = bxb_lay_cnp_front_f4
cnp_front_f4.files         = rtl/bxb_cnp.f
cnp_front_f4.wrap          = syn/layout/bxb_lay_cnp_front_f4.sv
cnp_front_f4.CORE_UTILIZATION = 0.7

PNR_RUNS                  += cnp_front_f5
cnp_front_f5.top           = bxb_lay_cnp_front_f5
cnp_front_f5.files         = rtl/bxb_cnp.f
cnp_front_f5.wrap          = syn/layout/bxb_lay_cnp_front_f5.sv
cnp_front_f5.CORE_UTILIZATION = 0.7

PNR_RUNS                  += cnp_front_f6
cnp_front_f6.top           = bxb_lay_cnp_front_f6
cnp_front_f6.files         = rtl/bxb_cnp.f
cnp_front_f6.wrap          = syn/layout/bxb_lay_cnp_front_f6.sv
cnp_front_f6.CORE_UTILIZATION = 0.7

PNR_RUNS                  += cnp_front_f7
cnp_front_f7.top           = bxb_lay_cnp_front_f7
cnp_front_f7.files         = rtl/bxb_cnp.f
cnp_front_f7.wrap          = syn/layout/bxb_lay_cnp_front_f7.sv
cnp_front_f7.CORE_UTILIZATION = 0.7

PNR_RUNS                  += cnp_front_b3
cnp_front_b3.top           = bxb_lay_cnp_front_b3
cnp_front_b3.files         = rtl/bxb_cnp.f
cnp_front_b3.wrap          = syn/layout/bxb_lay_cnp_front_b3.sv
cnp_front_b3.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_b4
cnp_front_b4.top           = bxb_lay_cnp_front_b4
cnp_front_b4.files         = rtl/bxb_cnp.f
cnp_front_b4.wrap          = syn/layout/bxb_lay_cnp_front_b4.sv
cnp_front_b4.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_b5
cnp_front_b5.top           = bxb_lay_cnp_front_b5
cnp_front_b5.files         = rtl/bxb_cnp.f
cnp_front_b5.wrap          = syn/layout/bxb_lay_cnp_front_b5.sv
cnp_front_b5.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_b6
cnp_front_b6.top           = bxb_lay_cnp_front_b6
cnp_front_b6.files         = rtl/bxb_cnp.f
cnp_front_b6.wrap          = syn/layout/bxb_lay_cnp_front_b6.sv
cnp_front_b6.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_b7
cnp_front_b7.top           = bxb_lay_cnp_front_b7
cnp_front_b7.files         = rtl/bxb_cnp.f
cnp_front_b7.wrap          = syn/layout/bxb_lay_cnp_front_b7.sv
cnp_front_b7.CORE_UTILIZATION = 0.7

PNR_RUNS                  += cnp_front_v2
cnp_front_v2.top           = bxb_lay_cnp_front_v2
cnp_front_v2.files         = rtl/bxb_cnp.f
cnp_front_v2.wrap          = syn/layout/bxb_lay_cnp_front_v2.sv
cnp_front_v2.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_v4
cnp_front_v4.top           = bxb_lay_cnp_front_v4
cnp_front_v4.files         = rtl/bxb_cnp.f
cnp_front_v4.wrap          = syn/layout/bxb_lay_cnp_front_v4.sv
cnp_front_v4.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_v5
cnp_front_v5.top           = bxb_lay_cnp_front_v5
cnp_front_v5.files         = rtl/bxb_cnp.f
cnp_front_v5.wrap          = syn/layout/bxb_lay_cnp_front_v5.sv
cnp_front_v5.CORE_UTILIZATION = 1

PNR_RUNS                  += cnp_front_v6
cnp_front_v6.top           = bxb_lay_cnp_front_v6
cnp_front_v6.files         = rtl/bxb_cnp.f
cnp_front_v6.wrap          = syn/layout/bxb_lay_cnp_front_v6.sv
cnp_front_v6.CORE_UTILIZATION = 1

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
