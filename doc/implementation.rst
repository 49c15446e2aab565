==============================================
Bixbyite-NBLDPC Implementation and Sign-off
==============================================

The block is synthesized with the ASAP7 slow-corner RVT libraries against a
2.5 ns clock in three parts, laid out unit by unit at both corners, and every
routed netlist is proved equal to its RTL. The synthesized netlists of the
parts are compared with the RTL as well, and the synthesized block and
encoder are simulated at gate level. The make target that gives each figure
is named beside it, and ``tools/README.rst`` lists the tools behind each
target.

1 Synthesis
===========

``make synth`` synthesizes the default configuration (16 lanes, nm 32, 16
codes) with the ASAP7 slow-corner RVT libraries against the 2.5 ns clock and
port budgets of ``syn/bxb.sdc``. Arrays that the RAM wrapper maps to macros
enter as the platform's fakeram and fakeregfile macros, and the clock gate
wrapper enters as the platform's integrated clock gate cell. The checks of
the clock gates stay on.

Inside the block the reset is the output of the reset synchronizer, and
every unit and piece run takes it as an early input (section 1.1). Recovery
and removal are therefore timed at every asynchronously reset flop. The only
timing exception of the SDC is a false path from the block's own ``rst_n``
to the flops of the synchronizer chain, in the runs of ``bxb_top`` and
``bxb_rst_sync`` alone, because that input is asynchronous and the chain
synchronizes its release. That input still takes the early port delays, so
that every port has a minimum and a maximum delay.

Synthesis aims at 0.85 of the period, and at 0.80 for bxb_perm alone
(``SYN_UNIT_AIMS``) and the sched layout run (``sched.aim``). The netlist
slack, with ideal clocks and wire loads by fan-out, lies 250 to 420 ps
below the layout estimate on wide datapaths, and synthesis stops improving
a path once the estimate meets the aim. At 0.85 both met their estimates
but missed the netlist slack, by 0.2 ps (``div_in_h`` into the division
matrix) and 2 ps (``ct_rsp`` into the column table). The aim does not
help every unit: bxb_dec alone meets by 24.2 ps at 0.85 and misses by
166.8 ps at 0.80 and 0.75 on that same ``ct_rsp`` path.

The netlist slack is the worst setup slack of the synthesized netlist with
ideal clocks and wire loads by fan-out. The estimate adds wires, clock tree
and port buffers as synthesis expects layout to build them. The router's
timing at both corners remains the sign-off. ``make synth`` and ``make
synth-units`` fail on a negative netlist slack.

1.1 Port budgets
----------------

Every unit and piece is synthesized and laid out on its own, so each port of
a run meets a neighbour that is timed in another run. Both sides of a border
take one border time from ``syn/bxb.sdc``. The output that drives the port
must be valid by that time after the clock edge, and the input that reads it
is assumed to arrive at it, so the two sides of every border together take
at most one period. A port that a module drives through logic from its own
inputs takes a later border time than those inputs, and no border is later
than 0.70 of the period, so a path through a chain of such modules stays
bounded as well. Border times count from the ideal clock edge, so the
insertion delay of a run's own clock tree is spent by its outputs and
gained by its inputs. An output that leaves a macro through a read
multiplexer therefore takes a later border, and a registered output whose
reader needs more time can take an earlier one. The border times are
listed below.

.. list-table:: Border times
   :header-rows: 1
   :widths: 12 16 12 60

   * - Border
     - Fraction of the period
     - Time (ps)
     - Ports
   * - fresh
     - 0.25
     - 625
     - registered outputs whose readers feed them through to a late port
   * - early
     - 0.30
     - 750
     - every port that the SDC does not list
   * - prompt
     - 0.35
     - 875
     - code-table responses, read from register-file macros
   * - soon
     - 0.40
     - 1,000
     - driven through shallow logic from an early input, or read from a
       macro or queue through a multiplexer
   * - late
     - 0.55
     - 1,375
     - driven through deeper logic from an early input
   * - last
     - 0.70
     - 1,750
     - driven through logic from a late input

The earliest input arrival is 0.15 of the period (375 ps), which covers about
the insertion delay of the neighbour's clock tree, and the minimum output
delay is 0. The SDC's ``border_ports`` table lists the ports that are not
early, by top, and a layout wrapper (``bxb_lay_NAME``) takes the entry of
``bxb_NAME``. The borders of that table are listed below, each with the port
that drives it and the ports that read it at the same time.

.. list-table:: Borders that are not early
   :header-rows: 1
   :widths: 10 40 50

   * - Border
     - Driven by
     - Read by
   * - fresh
     - ``bxb_ecn``: ``a_rows``, ``b_cols``
     - ``bxb_cnp_front``: ``a_rows``, ``b_cols``
   * - prompt
     - ``bxb_codetab``: ``ct_rsp``, ``enc_rsp``, through ``bxb_regs``:
       ``ct_rsp``, ``enc_ct_rsp``
     - ``bxb_dec``: ``ct_rsp``, and inside it ``bxb_sched``: ``ct_rsp``;
       ``bxb_enc``: ``ct_rsp``
   * - soon
     - ``bxb_regs``: ``job_valid``, ``job``, ``enc_job_valid``, ``enc_job``
     - ``bxb_load``: ``job_valid``, ``job``; ``bxb_enc``: ``job_valid``,
       ``job``
   * - soon
     - ``bxb_codetab``: ``win_rd_data``
     - the register read path of ``bxb_regs``, in the same run (regs)
   * - soon
     - ``bxb_load``: ``dec_abort_valid``, ``dec_abort_seq``
     - ``bxb_dec``: ``abort_valid``, ``abort_seq``, and inside it
       ``bxb_sched``: ``abort_valid``, ``abort_seq``
   * - soon
     - ``bxb_cnp_ctl``: ``out_progress``
     - ``bxb_cnp_lane``: ``out_progress``, passed to the step front ends
       with the late progress of the lane's own readers
   * - late
     - ``bxb_load``: ``result_valid``, ``result``, ``job_ready``
     - ``bxb_regs``: ``result_valid``, ``result``, ``job_ready``
   * - late
     - ``bxb_load``: ``rm_job_valid``, ``rm_job``
     - ``bxb_ratemat``: ``job_valid``, ``job``
   * - late
     - ``bxb_ratemat``: ``soft_valid``, ``soft_written_full``,
       ``soft_write_err``
     - ``bxb_load``: ``rm_soft_valid``, ``rm_soft_written_full``,
       ``rm_soft_write_err``
   * - late
     - ``bxb_ratemat``: ``soft_out_rsp_ready``, and ``bxb_enc``:
       ``wr_rsp_ready``
     - ``bxb_dma``: ``wr_rsp_ready`` of every write client
   * - late
     - ``bxb_dma``: ``rd_drained``, ``wr_drained``
     - ``bxb_ratemat``: ``llr_drained``, ``soft_in_drained``,
       ``soft_out_drained``
   * - late
     - ``bxb_load``: ``dec_result_ready``
     - ``bxb_dec``: ``result_ready``, and inside it ``bxb_sched``:
       ``result_ready``
   * - late
     - ``bxb_sched``: ``job_ready``, through ``bxb_dec``: ``job_ready``
     - ``bxb_load``: ``dec_job_ready``
   * - late
     - ``bxb_codetab``: ``enc_req_ready``, through ``bxb_regs``:
       ``enc_ct_req_ready``
     - ``bxb_enc``: ``ct_req_ready``
   * - late
     - ``bxb_regs``: ``enc_job_aborted``
     - ``bxb_enc``: ``job_aborted``
   * - late
     - ``bxb_codetab``: ``lookup``
     - the descriptor check of ``bxb_regs``, in the same run (regs)
   * - late
     - ``bxb_msgmem``: ``rd_intr``, ``rd_chan``, ``rd_v1``, ``rd_v2``,
       ``rd_count1``, ``rd_count2``
     - ``bxb_perm``: ``rd_in_intr``, ``rd_in_chan``, ``rd_in_v1``,
       ``rd_in_v2``, ``rd_in_count1``, ``rd_in_count2``, which pass the
       absent masks and pass-2 selects inside the unit
   * - late
     - ``bxb_msgmem``: ``delta``, ``out_rd_sym``
     - ``bxb_sched``: ``delta``, ``out_rd_sym``
   * - late
     - ``bxb_sched``: ``div_valid``, ``div_h``, ``div_rot``
     - ``bxb_perm``: ``div_in_valid``, ``div_in_h``, ``div_in_rot``,
       ``div_in_tag``
   * - late
     - ``bxb_cnp_ctl``: ``arrive``, through ``bxb_cnp_lane``:
       ``arrive_valid``
     - ``bxb_cnp_port``: ``arrive_valid``, and ``bxb_cnp_ring``:
       ``clear_valid``
   * - late
     - ``bxb_cnp_ctl``: ``out_load``, through ``bxb_cnp_lane``:
       ``out_load``
     - ``bxb_cnp_beat``: ``out_load``
   * - late
     - ``bxb_cnp_beat``: ``beat_valid``, ``beat_addr``
     - ``bxb_cnp_ring``: ``beat_valid``, ``beat_addr``
   * - late
     - ``bxb_cnp_port``: ``out_count``, ``out_entries``,
       ``out_decision``
     - ``bxb_cnp_beat``: ``port_count``, ``port_entries``, ``port_sym``
   * - late
     - ``bxb_cnp_port``: ``progress``, and ``bxb_cnp_front``:
       ``progress``
     - ``bxb_cnp_front``: ``out_progress``, ``v_progress``
   * - late
     - ``bxb_cnp_dec``: ``take``
     - ``bxb_cnp_port``, in the same run (cnp_port)
   * - late
     - ``bxb_cnp_front``: ``next_a_ldr``, ``next_a_count``,
       ``next_a_done``, ``next_b_ldr``, ``next_b_count``, ``next_b_done``,
       ``a_ldr``, ``a_sym``, ``b_ldr``, ``b_sym``
     - ``bxb_ecn``: the ports of the same names
   * - late
     - ``bxb_cnp_front``: ``wr_addr``, ``v_wr_valid``, ``v_wr_addr``,
       ``v_fin_valid``
     - ``bxb_cnp_ring``: ``wr_addr``, ``wr_valid[0]``, ``fin_valid[0]``
   * - last
     - ``bxb_ecn``: ``take``, ``cur_load``
     - ``bxb_cnp_front``: ``take``, ``cur_load``
   * - last
     - ``bxb_cnp_ring``: ``count_next``, ``done_next``
     - ``bxb_cnp_front``: ``a_ring_count_next``, ``a_ring_done_next``,
       ``b_ring_count_next``, ``b_ring_done_next``, ``alt_count_next``,
       ``alt_done_next``

In the netlist of a ring, bit 0 of each writer port is the second writer, the
V-ring write of a forward step. The wrappers of steps f_3 and v_3 take the
entries of ``bxb_cnp_front`` that their kind has.

1.2 Parts
---------

The whole block does not fit one synthesis run on the build machine while
the CNP keeps its input rings in flops, so ``make synth`` runs the three parts
below from the same file list and SDC.

.. list-table:: Synthesis parts
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Contents
   * - ``bxb_top``
     - every unit, with the 16 VNU lanes and the 16 CNP lanes as black boxes
   * - ``bxb_vnu_lane``
     - one VNU lane, counted 16 times
   * - ``bxb_cnp_lane``
     - one CNP lane, counted 16 times

The lanes of each unit are identical and take only their own inputs, so a
lane run stands for all 16. A lane pin is timed on both sides with its
border time from the SDC. The lane run takes it as a port budget, and the
top run reads a Liberty model of the lane in which every output is valid at
its border time after the clock edge and every input is due at it (setup of
the period less the border time). ``syn/box_model.py`` writes the model into
the run's folder from the lane's ports and border times. It reads the border
times by running ``syn/bxb.sdc`` in Tcl with the timing commands stubbed out,
so the model takes exactly the times of the lane's own run, and a path
across a lane's border is bounded like one between units. A run that boxes a
module without its model stops. The proof run of the top part and the top
run of the gate-level test keep the lanes untimed, because neither is judged
on slack and the gate-level test reads the lanes' parameters from the top
netlist, which a modelled box loses. ``make synth SYN_WHOLE=1`` synthesizes
the whole block in one run. ``syn/syn_report.py`` reads the reports and
prints the tables of this section, the macros and the 20 worst paths. It
counts a flop as gated where its clock pin is driven through a clock gate
cell in the netlist.

The figures of the three parts, measured with ``make synth`` on a clean
clone of 2cfd8ee (30.3 min beside CI), are given below.

.. list-table:: Figures of the parts
   :header-rows: 1
   :widths: 16 8 14 12 14 12 10 14

   * - Part
     - Copies
     - Cells
     - Flops
     - Area (µm²)
     - Netlist slack (ps)
     - Estimate (ps)
     - Gated flops
   * - bxb_top
     - 1
     - 622,515
     - 121,541
     - 192,816.9
     - +47.5
     - −109.8
     - 83,976 (69.1%)
   * - bxb_vnu_lane
     - 16
     - 120,715 each
     - 9,286 each
     - 14,759.6 each
     - +31.8
     - −58.0
     - 99.7%
   * - bxb_cnp_lane
     - 16
     - 417,687 each
     - 62,665 each
     - 56,807.3 each
     - +98.6
     - −47.3
     - 88.3%
   * - Total
     -
     - 9,236,947
     - 1,272,757
     - 1,337,887.2
     -
     -
     - 1,117,320 (87.8%)

The worst path of the top part runs from the code select register of the
register block (``u_regs.ct_sel_code``) to the collision flag of the code
table's window (``u_codetab.u_window``), and the next ones from the CNP
control to ``out_progress`` of the CNP lanes, timed against the lanes'
border time through their models. That of the VNU lane runs from its input port
(``in_req``) into the first level of the merge network, and that of the CNP
lane from the decision window of a port to its group minima (``u_dec.window``
to ``u_dec.part_u``). The estimate, which adds port buffers and wires, misses
in every part, and the netlist slack is the bound. The block holds 369
macros. The CNP lane of
this part carries the decoder's group tag, where its own build
(``rtl/bxb_cnp.f``) carries an 8-bit vector, so the two differ in flops.

The CNP ring clock gates cover one row of 16 entries, the unit of one ring
write, with a load enable per entry behind the gate.

1.3 Units alone
---------------

Each unit is synthesized alone from ``rtl/bxb_top.f`` against the border
times of the SDC. The decoder, VNU and CNP keep their lanes as black boxes
with the lane pins untimed, because a port wired straight to a lane pin
shares the pin's border time and has no time of its own. The top part of
``make synth`` times those pins (section 1.2). The figures, measured with
``make synth-units``, are given below. The rows of bxb_intrinsic, bxb_dec,
bxb_msgmem, bxb_perm and bxb_cnp were measured again with ``make
synth-unit-NAME`` after the gates of ``bxb_top`` and ``bxb_dec_path`` moved
into these units. The worst path of bxb_perm still starts at ``div_in_h``.

.. list-table:: Units synthesized alone
   :header-rows: 1
   :widths: 32 14 14 20 20

   * - Unit
     - Cells
     - Flops
     - Gated flops
     - Netlist slack (ps)
   * - bxb_regs (with bxb_codetab)
     - 49,652
     - 11,841
     - 4,146 (35.0%)
     - +88.8
   * - bxb_codetab
     - 30,846
     - 6,315
     - 2,528 (40.0%)
     - +150.7
   * - bxb_load
     - 2,006
     - 472
     - 0 (0.0%)
     - +166.6
   * - bxb_ratemat
     - 8,812
     - 1,432
     - 893 (62.4%)
     - +360.2
   * - bxb_intrinsic
     - 102,950
     - 24,010
     - 21,008 (87.5%)
     - +255.6
   * - bxb_dma
     - 16,293
     - 3,890
     - 741 (19.0%)
     - +87.7
   * - bxb_dec (lanes boxed)
     - 396,863
     - 70,742
     - 56,993 (80.6%)
     - +24.2
   * - bxb_sched
     - 130,350
     - 20,236
     - 8,770 (43.3%)
     - +6.4
   * - bxb_msgmem
     - 82,793
     - 21,742
     - 19,552 (89.9%)
     - +537.4
   * - bxb_perm
     - 173,779
     - 28,779
     - 28,773 (100.0%)
     - +105.4
   * - bxb_vnu (lanes boxed)
     - 68
     - 20
     - 10 (50.0%)
     - +607.7
   * - bxb_cnp (lanes boxed)
     - 2,598
     - 610
     - 0 (0.0%)
     - +528.0
   * - bxb_enc
     - 52,326
     - 9,441
     - 0 (0.0%)
     - +273.1

1.4 Timing changes
------------------

The RTL changes made for timing are listed below.

.. list-table:: Timing changes
   :header-rows: 1
   :widths: 45 55

   * - Path before
     - Change
   * - DMA read drain, ``drain_ptr`` through the ring read, the drain
       arbiter, the granted slot and its last-beat compare to ``issued``,
       −121.2 ps in the top part
     - the last-beat compare of each client's head burst formed beside its
       drain request, so only the one-hot grant follows the arbiter
   * - Code-table solve, ``first_shift`` through the merge of equal shifts
       and the log to ``log_b``, −19.0 ps in the top part
     - merged terms registered at the end of ``ENC_MERGE`` and their logs
       taken in a new state, ``ENC_LOG``, one more solve cycle per commit
   * - Code-table row RAM address, −1,244 ps
     - read and write registered inside the RAM wrapper, one copy per tile
       row of 6 macros, the adder ahead of the register; row responses come
       two cycles after the request
   * - VNU union network, −375 ps
     - sort keys without their valid bit; stage plan and latency 10 kept
   * - CNP decision group minima, −223 ps
     - the U minimum is taken over the 32-entry window that holds the block
   * - CNP ``slot_mode`` into a step's frontier, −203 ps
     - each step looks up its next check a cycle early
   * - CNP outputs combinational on ``out_slot``, ``out_port``, ``out_beat``
     - the output beat is registered in the lane
   * - CNP lanes' ready flops through the port choice to ``sel_port`` and
       ``out_load`` of all 16 lanes, one cycle
     - readiness registered in the control for every slot, and the port
       chosen one cycle ahead into select registers (+2 cycles of CNP
       latency)
   * - CNP inputs through the ``new_ubase`` adder to the U-ring row enables
       of all 16 lanes, one cycle
     - the beat record and each lane's beat registered once, the bases
       loaded on arrival (+1 cycle)
   * - Scheduler output CRC from ``out_rd_sym``, −452 ps
     - the data share of the CRC is formed ahead of a stage register through
       parity masks, and the loop only shifts the old value
   * - Intrinsic frontier loop, −71 ps
     - the child sums of the next head are registered and the bit order is
       sorted by ranks
   * - Message memory, 73,937 flops
     - channel records in the intrinsic RAM word, decisions in gated RAM
       wrappers (18,049 flops)
   * - DMA read drain, ``drain_ptr`` through the drain arbiter and the
       granted slot to ``slot_drain``, −13.9 ps in the top part
     - each client's head slot decoded and its buffer address formed beside
       its request, and every slot steps and frees itself under the one-hot
       grant
   * - Intrinsic frontier loop, the shift by the head's top position into
       the successor masks, −0.4 ps in the top part
     - the successor masks of the next head registered with the frontier
   * - Code-table solve, ``product_index`` through the row and weight
       lookups and the antilog to ``product``, −23.5 ps in the top part
     - one log sum per first-column entry and a one-hot select register
       beside ``product_index`` ahead of the single antilog table
   * - CNP port beat read, ``out_slot`` through the 12-way base multiplexer
       and the 128-entry V read to ``out_entries``, −12.0 ps in run
       cnp_port_3
     - the base of the selected check registered in the control
       (``sel_base``) and taken by every port as ``out_base``

2 Layout
========

2.1 Run list
------------

The layout runs are listed in ``syn/pnr_runs.mk``, one block each. ``make
pnr-NAME`` synthesizes the run's top, lays it out with the stock flow from
``syn/config.mk`` and ``syn/bxb.sdc``, proves the routed netlist equal to its
RTL and prints the run's row. ``make pnr`` runs all 46 runs, the longest
first, and prints the table, and ``syn/pnr_summary.py`` fails on a missing
report, figure or verdict. ``make pnr-table`` prints the table of the runs as
they stand without running them. A run at a reduced size reads a wrapper from
``syn/layout/`` that only sets the unit's configuration to ``CFG_LAYOUT`` (4
lanes, nm up to 16, every other limit as in ``CFG_DEFAULT``). ``make
elab-layout`` elaborates every wrapper.

The whole block is not laid out in one run. It does not fit one synthesis
run, and a unit that holds a CNP lane is far past 40,000 cells at any
configuration, because the lane's 192-entry input rings are set by the credit
loop and do not shrink with the lanes or nm. The scheduler is laid out whole
at ``CFG_LAYOUT`` (run sched, wrapper ``syn/layout/bxb_lay_sched.sv``,
113,242 cells in synthesis), so the borders between its submodules, several
of them logic on both sides, are placed and timed in one run. The intrinsic,
permutation, message-memory and VNU-lane units are laid out at
``CFG_LAYOUT`` as well. The CNP is laid out piece by piece in the runs ecn,
cnp_dec, cnp_beat and cnp_ctl and in one run for every parameter set of the
lane's rings, ports and step front ends (section 2.5). A run of a set other
than the module's defaults reads a wrapper (``bxb_lay_NAME``) that only
fixes the parameters, and the SDC gives the wrapper the border times of its
module.

The cnp_ctl and vnu_tags runs lay out the check table and output order of the
CNP and the tag line of the VNU with the 24-bit tag of the decoder, through
wrappers that set only that type. The rst_sync run holds the two flops of the
reset synchronizer, on a die set by the power grid.

Each run is timed against the border times of section 1.1, so a path across
a border between two runs is bounded by the two runs together. The gates of
the levels that lie in no run (section 2.4) and the wires between runs are
timed only in the synthesis parts, with wire loads by fan-out.

2.2 Method
----------

After macro placement, M5 is blocked over a strip along the pin edge of every
register-file macro, 0.1 µm wider than the pin column on each side
(``syn/pnr_macro_pins.tcl``), and the router reaches the pins along M4. The
macro's own M4 rails end 0.024 µm past its pins, and the M4 pad of a via
dropped onto a pin from M5 would come closer to a rail than the spacing rule
allows.

The slack is the worst of the run at each corner at 2.5 ns, with the SDC
unchanged. Hold is repaired after the clock tree and on global routes at both
corners, to 0 ps in every run but perm and vnu_lane (15 ps) and regs
(5 ps), set by ``NAME.HOLD_SLACK_MARGIN``. The routed wires of those runs
took a few ps of fast-corner hold after the last repair, which sees
estimated wires only. Utilization is set from the port count where it is low, at about 6
pins per µm of die edge. The perm run, with 9,084 ports, places a pin on
every track (``perm.PLACE_PINS_ARGS``), which gives a 164 µm die whose clock
tree stays inside the input hold budget of 0.15 of the period.

Recovery and removal are the worst slacks of the timer's asynchronous path
group at each corner, which holds the checks at the clear and preset pins of
the flops (``syn/corner_metrics.tcl``). The reset of every run is an early
input, so every asynchronously reset flop is checked. The rst_sync run has
no such check, because its only reset is the asynchronous ``rst_n``, which
is false-pathed to the chain, and cnp_beat holds no asynchronously reset
flop, so their rows show none. The metrics count those flops, and a run
with such flops and no figure fails.

A run passes on the bounds below. ``syn/pnr_summary.py`` fails it on any
figure outside them, on a missing or unread report, figure or verdict, and on
a flow that did not exit 0 (``flow.txt``), even where it wrote every report.

- Every net is routed and every pin is reached by wire, with no antenna net
  and no router DRC violation. The router's own count includes the
  violations that it does not count in its main figure, and its rule check is
  run again on the final layout after the fill cells (``6_final_drc.rpt``).
- No setup, hold, recovery or removal slack is negative at WC or BC, and the
  timer reads the period of ``clk`` as 2,500 ps, so a time unit other than
  the one the SDC is written in would fail.
- ``check_setup`` finds no gap in the constraints, such as a port without a
  minimum or a maximum delay, an unconstrained endpoint or an unclocked
  register (``6_check_setup.rpt``).
- Every clock gate enable that is not tied off carries its setup and hold
  check, and every clear and preset pin its recovery and removal check, at
  both corners. The chain of the rst_sync run, behind its false path, is the
  only exception.
- The constraints that the flow wrote last hold no timing exception other
  than that false path.
- The routed netlist is proved equal to its RTL, and the proof is no older
  than the netlist.

``make synth`` and then ``make pnr`` run as they are from a clean checkout.
``make pnr`` lays out one run at a time on every core (``PNR_CORES``, which
is ``nproc`` by default), each in a folder that it empties first, and each
proof takes 4 threads and at most 10 GB (``EQUIV_THREADS``,
``EQUIV_RSS_GB``). The sign-off runs the whole list faster with the command
below, three runs at a time on two cores each::

   make -j3 pnr PNR_CORES=2 SYN_THREADS=2 EQUIV_THREADS=2 EQUIV_RSS_GB=6

2.3 Runs
--------

The rows below are those that ``make pnr-table`` prints on a clean clone
of 2cfd8ee, after ``make synth``. ``make pnr`` ran there as it is and laid
out its first ten runs (sched, msgmem, codetab, regs, perm, vnu_lane, enc,
load, ratemat and dma, 57.0 min beside CI) before the disk of the build
machine filled during ecn. The other 36 runs were laid out in the same
folder with ``make -k -j3 pnr-NAME ... PNR_CORES=2 SYN_THREADS=2
EQUIV_THREADS=2 EQUIV_RSS_GB=4`` (46.3 min beside CI), and ``make
pnr-table`` then read all 46, which meet every bound of section 2.2. The
flow time is that of the layout alone, and the total adds synthesis and the
proof.

A plain ``make pnr`` on 1bfece2, before the select base register of the CNP
control and the timing changes of section 1.4, ran all 46 runs in 105.6 min
beside other jobs and failed in cnp_port_3 only (WC setup −12.0 ps).

.. list-table:: Layout runs
   :header-rows: 1

   * - Run
     - Top
     - Cells
     - Macros
     - Die (µm)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - WC / BC recovery, removal (ps)
     - DRC
     - Unrouted
     - Equivalence
     - Flow (min)
     - Total (min)
   * - load
     - bxb_load
     - 3,426
     - 0
     - 48.85 × 48.85
     - +109.5
     - +66.1
     - +158.1
     - +20.3
     - +1682.3, +317.4 / +1693.8, +327.3
     - 0
     - 0
     - proved
     - 0.8
     - 0.9
   * - ratemat
     - bxb_ratemat
     - 10,599
     - 0
     - 57.65 × 57.65
     - +186.5
     - +55.3
     - +448.1
     - +14.2
     - +1719.1, +206.6 / +1717.7, +278.2
     - 0
     - 0
     - proved
     - 1.0
     - 1.2
   * - dma
     - bxb_dma
     - 20,979
     - 3
     - 93.69 × 93.69
     - +87.0
     - +59.5
     - +390.7
     - +13.0
     - +1612.6, +192.9 / +1678.9, +261.8
     - 0
     - 0
     - proved
     - 1.9
     - 2.3
   * - codetab
     - bxb_codetab
     - 53,321
     - 42
     - 260.47 × 260.47
     - +80.1
     - +54.6
     - +331.0
     - +9.9
     - +1194.0, +248.1 / +1482.4, +273.8
     - 0
     - 0
     - proved
     - 2.0
     - 2.6
   * - regs
     - bxb_regs
     - 76,105
     - 42
     - 284.90 × 284.90
     - +53.7
     - +41.4
     - +340.1
     - +4.8
     - +1133.1, +173.7 / +1457.9, +249.0
     - 0
     - 0
     - proved
     - 3.0
     - 3.7
   * - enc
     - bxb_enc
     - 59,250
     - 4
     - 150.51 × 150.51
     - +142.0
     - +53.7
     - +406.8
     - +13.4
     - +1419.7, +216.0 / +1585.9, +267.9
     - 0
     - 0
     - proved
     - 1.6
     - 2.3
   * - ecn
     - bxb_ecn
     - 4,935
     - 0
     - 43.80 × 43.80
     - +81.6
     - +67.7
     - +225.3
     - +20.4
     - +1568.8, +222.6 / +1640.2, +286.3
     - 0
     - 0
     - proved
     - 1.9
     - 2.0
   * - vnu_sortnet
     - bxb_vnu_sortnet
     - 1,148
     - 0
     - 20.35 × 20.35
     - +439.2
     - +35.5
     - +580.3
     - +6.2
     - +1819.2, +219.7 / +1760.8, +282.7
     - 0
     - 0
     - proved
     - 1.6
     - 1.7
   * - cnp_dec
     - bxb_cnp_dec
     - 9,024
     - 0
     - 96.99 × 96.99
     - +383.5
     - +66.6
     - +484.8
     - +20.5
     - +1678.8, +274.2 / +1698.7, +310.4
     - 0
     - 0
     - proved
     - 2.1
     - 2.3
   * - cnp_ring
     - bxb_cnp_ring
     - 10,403
     - 0
     - 115.29 × 115.29
     - +67.9
     - +74.1
     - +197.6
     - +23.1
     - +1715.9, +196.1 / +1712.3, +273.3
     - 0
     - 0
     - proved
     - 2.4
     - 2.7
   * - cnp_ring_128
     - bxb_lay_cnp_ring_128
     - 14,921
     - 0
     - 112.87 × 112.87
     - +63.0
     - +73.4
     - +197.5
     - +22.8
     - +1760.0, +217.8 / +1746.3, +274.2
     - 0
     - 0
     - proved
     - 3.7
     - 4.0
   * - cnp_ring_192
     - bxb_lay_cnp_ring_192
     - 19,200
     - 0
     - 105.88 × 105.88
     - +71.8
     - +57.3
     - +197.6
     - +15.3
     - +1763.0, +199.4 / +1742.5, +271.1
     - 0
     - 0
     - proved
     - 3.8
     - 4.2
   * - cnp_port
     - bxb_cnp_port
     - 17,613
     - 0
     - 225.90 × 225.90
     - +74.8
     - +53.6
     - +318.2
     - +13.3
     - +1513.3, +229.3 / +1629.8, +268.9
     - 0
     - 0
     - proved
     - 3.9
     - 4.3
   * - cnp_port_1
     - bxb_lay_cnp_port_1
     - 17,455
     - 0
     - 224.14 × 224.14
     - +68.7
     - +54.0
     - +310.1
     - +13.5
     - +1609.0, +231.6 / +1669.8, +268.5
     - 0
     - 0
     - proved
     - 3.3
     - 3.7
   * - cnp_port_2
     - bxb_lay_cnp_port_2
     - 17,523
     - 0
     - 225.20 × 225.20
     - +76.0
     - +50.5
     - +320.6
     - +11.7
     - +1576.5, +229.5 / +1654.8, +272.5
     - 0
     - 0
     - proved
     - 3.3
     - 3.6
   * - cnp_port_3
     - bxb_lay_cnp_port_3
     - 18,933
     - 0
     - 197.92 × 197.92
     - +84.0
     - +53.9
     - +318.4
     - +13.2
     - +1560.1, +210.9 / +1653.0, +269.7
     - 0
     - 0
     - proved
     - 3.4
     - 3.8
   * - cnp_port_4
     - bxb_lay_cnp_port_4
     - 17,994
     - 0
     - 173.76 × 173.76
     - +67.2
     - +53.9
     - +320.1
     - +13.5
     - +1655.7, +268.0 / +1687.8, +295.6
     - 0
     - 0
     - proved
     - 2.8
     - 3.1
   * - cnp_port_5
     - bxb_lay_cnp_port_5
     - 17,894
     - 0
     - 173.74 × 173.74
     - +66.4
     - +54.0
     - +315.0
     - +13.5
     - +1550.9, +222.4 / +1643.5, +279.1
     - 0
     - 0
     - proved
     - 2.8
     - 3.2
   * - cnp_port_6
     - bxb_lay_cnp_port_6
     - 17,985
     - 0
     - 173.78 × 173.78
     - +73.8
     - +53.9
     - +318.8
     - +13.4
     - +1637.4, +227.1 / +1687.7, +271.8
     - 0
     - 0
     - proved
     - 2.6
     - 3.0
   * - cnp_port_7
     - bxb_lay_cnp_port_7
     - 18,018
     - 0
     - 173.64 × 173.64
     - +77.6
     - +45.9
     - +314.2
     - +10.4
     - +1631.3, +212.9 / +1688.8, +271.1
     - 0
     - 0
     - proved
     - 2.7
     - 3.1
   * - cnp_ctl
     - bxb_lay_cnp_ctl
     - 6,970
     - 0
     - 93.26 × 93.26
     - +345.0
     - +58.2
     - +475.6
     - +16.3
     - +1463.5, +259.9 / +1604.6, +299.1
     - 0
     - 0
     - proved
     - 1.5
     - 1.6
   * - cnp_front
     - bxb_cnp_front
     - 24,977
     - 0
     - 323.22 × 323.22
     - +95.9
     - +49.6
     - +336.2
     - +11.7
     - +1298.1, +238.6 / +1534.3, +268.3
     - 0
     - 0
     - proved
     - 3.8
     - 4.8
   * - cnp_front_fwd
     - bxb_lay_cnp_front_fwd
     - 15,055
     - 0
     - 196.12 × 196.12
     - +142.8
     - +47.4
     - +363.7
     - +10.7
     - +1325.1, +243.4 / +1532.2, +286.7
     - 0
     - 0
     - proved
     - 2.7
     - 3.2
   * - cnp_front_merge
     - bxb_lay_cnp_front_merge
     - 22,831
     - 0
     - 306.35 × 306.35
     - +99.9
     - +50.0
     - +338.0
     - +11.8
     - +1084.5, +225.7 / +1426.9, +271.8
     - 0
     - 0
     - proved
     - 4.5
     - 5.1
   * - cnp_front_f2
     - bxb_lay_cnp_front_f2
     - 23,619
     - 0
     - 345.58 × 345.58
     - +76.9
     - +53.1
     - +326.7
     - +13.2
     - +1449.2, +222.9 / +1600.2, +259.9
     - 0
     - 0
     - proved
     - 5.3
     - 6.2
   * - cnp_front_f4
     - bxb_lay_cnp_front_f4
     - 21,547
     - 0
     - 331.11 × 331.11
     - +99.0
     - +50.2
     - +350.2
     - +12.5
     - +1247.1, +234.0 / +1502.2, +270.3
     - 0
     - 0
     - proved
     - 5.2
     - 5.9
   * - cnp_front_f5
     - bxb_lay_cnp_front_f5
     - 18,620
     - 0
     - 308.09 × 308.09
     - +123.1
     - +46.7
     - +350.7
     - +9.7
     - +1325.2, +232.2 / +1535.9, +278.0
     - 0
     - 0
     - proved
     - 5.0
     - 5.5
   * - cnp_front_f6
     - bxb_lay_cnp_front_f6
     - 18,492
     - 0
     - 307.88 × 307.88
     - +115.0
     - +52.6
     - +355.6
     - +13.3
     - +1395.0, +230.8 / +1574.6, +274.6
     - 0
     - 0
     - proved
     - 4.0
     - 4.7
   * - cnp_front_f7
     - bxb_lay_cnp_front_f7
     - 18,619
     - 0
     - 305.17 × 305.17
     - +105.3
     - +51.7
     - +340.5
     - +12.8
     - +1332.4, +226.4 / +1537.4, +269.8
     - 0
     - 0
     - proved
     - 4.2
     - 4.8
   * - cnp_front_b3
     - bxb_lay_cnp_front_b3
     - 25,176
     - 0
     - 324.00 × 324.00
     - +107.7
     - +50.6
     - +337.1
     - +12.4
     - +1174.9, +227.6 / +1473.6, +262.4
     - 0
     - 0
     - proved
     - 5.1
     - 6.0
   * - cnp_front_b4
     - bxb_lay_cnp_front_b4
     - 25,146
     - 0
     - 323.78 × 323.78
     - +98.0
     - +48.7
     - +338.1
     - +11.4
     - +1391.5, +224.7 / +1566.9, +261.7
     - 0
     - 0
     - proved
     - 5.3
     - 6.2
   * - cnp_front_b5
     - bxb_lay_cnp_front_b5
     - 25,117
     - 0
     - 323.50 × 323.50
     - +81.7
     - +50.6
     - +302.9
     - +12.5
     - +1030.1, +237.6 / +1402.3, +270.3
     - 0
     - 0
     - proved
     - 5.0
     - 6.0
   * - cnp_front_b6
     - bxb_lay_cnp_front_b6
     - 27,753
     - 0
     - 334.96 × 334.96
     - +20.1
     - +52.4
     - +275.3
     - +13.2
     - +979.4, +228.5 / +1383.8, +254.6
     - 0
     - 0
     - proved
     - 7.2
     - 8.1
   * - cnp_front_b7
     - bxb_lay_cnp_front_b7
     - 23,783
     - 0
     - 343.00 × 343.00
     - +92.1
     - +52.8
     - +307.4
     - +13.4
     - +1418.8, +216.9 / +1586.0, +270.7
     - 0
     - 0
     - proved
     - 5.3
     - 5.9
   * - cnp_front_v2
     - bxb_lay_cnp_front_v2
     - 25,110
     - 0
     - 323.22 × 323.22
     - +102.4
     - +53.0
     - +341.5
     - +13.7
     - +905.6, +229.3 / +1332.3, +275.7
     - 0
     - 0
     - proved
     - 5.1
     - 5.6
   * - cnp_front_v4
     - bxb_lay_cnp_front_v4
     - 22,839
     - 0
     - 305.21 × 305.21
     - +95.3
     - +53.2
     - +322.7
     - +13.7
     - +1424.0, +214.0 / +1591.2, +264.5
     - 0
     - 0
     - proved
     - 2.5
     - 2.9
   * - cnp_front_v5
     - bxb_lay_cnp_front_v5
     - 20,020
     - 0
     - 288.97 × 288.97
     - +102.4
     - +54.1
     - +346.3
     - +14.4
     - +1387.8, +240.5 / +1563.0, +273.3
     - 0
     - 0
     - proved
     - 2.3
     - 2.5
   * - cnp_front_v6
     - bxb_lay_cnp_front_v6
     - 22,052
     - 0
     - 301.49 × 301.49
     - +65.4
     - +52.9
     - +321.8
     - +13.6
     - +1354.8, +240.1 / +1553.8, +273.6
     - 0
     - 0
     - proved
     - 2.4
     - 2.7
   * - cnp_beat
     - bxb_cnp_beat
     - 6,433
     - 0
     - 125.65 × 125.65
     - +376.1
     - +75.6
     - +510.0
     - +24.2
     - none, none / none, none
     - 0
     - 0
     - proved
     - 1.2
     - 1.2
   * - sched
     - bxb_lay_sched
     - 130,799
     - 0
     - 208.56 × 208.56
     - +45.8
     - +40.0
     - +314.9
     - +8.2
     - +796.4, +211.2 / +1294.2, +252.4
     - 0
     - 0
     - proved
     - 11.3
     - 16.9
   * - intrinsic
     - bxb_lay_intrinsic
     - 21,954
     - 0
     - 88.62 × 88.62
     - +240.5
     - +28.8
     - +464.6
     - +1.7
     - +1643.4, +149.3 / +1684.9, +239.2
     - 0
     - 0
     - proved
     - 1.6
     - 1.9
   * - perm
     - bxb_lay_perm
     - 50,448
     - 0
     - 164.34 × 164.34
     - +274.1
     - +28.1
     - +470.0
     - +15.2
     - +1904.1, +115.5 / +1812.6, +220.1
     - 0
     - 0
     - proved
     - 1.9
     - 2.3
   * - vnu_lane
     - bxb_lay_vnu_lane
     - 47,219
     - 0
     - 117.38 × 117.38
     - +320.0
     - +48.7
     - +501.9
     - +13.7
     - +1769.9, +139.6 / +1748.9, +238.9
     - 0
     - 0
     - proved
     - 1.4
     - 2.4
   * - msgmem
     - bxb_lay_msgmem
     - 123,694
     - 128
     - 341.86 × 341.86
     - +98.3
     - +32.3
     - +651.1
     - +33.7
     - +1062.2, +130.2 / +1424.8, +202.1
     - 0
     - 0
     - proved
     - 20.9
     - 22.2
   * - vnu_tags
     - bxb_lay_vnu_tags
     - 713
     - 0
     - 18.79 × 18.79
     - +429.8
     - +32.9
     - +571.7
     - +3.3
     - +1788.2, +237.1 / +1747.5, +293.4
     - 0
     - 0
     - proved
     - 0.8
     - 0.8
   * - rst_sync
     - bxb_rst_sync
     - 78
     - 0
     - 13.43 × 13.43
     - +555.9
     - +49.0
     - +633.9
     - +11.9
     - none, none / none, none
     - 0
     - 0
     - proved
     - 0.8
     - 0.8

2.4 Modules in the runs
-----------------------

Every module instantiated under ``bxb_top`` with logic of its own lies in a
layout run, as listed below. Where several runs hold a module, the run whose
top it is comes first.

.. list-table:: Modules and their layout runs
   :header-rows: 1
   :widths: 45 55

   * - Module
     - Runs
   * - bxb_rst_sync
     - rst_sync
   * - bxb_clk_gate
     - ratemat, dma, codetab, regs, enc, ecn, vnu_sortnet, cnp_ring,
       cnp_ring_128, cnp_ring_192, cnp_beat, sched, intrinsic, perm,
       vnu_lane, msgmem, vnu_tags
   * - bxb_ram_1r1w
     - dma, codetab, regs, enc, msgmem
   * - bxb_fifo
     - ratemat, dma, regs, enc, sched, intrinsic
   * - bxb_skid
     - ratemat, dma, intrinsic
   * - bxb_dma, bxb_dma_arb, bxb_dma_split, bxb_dma_issue, bxb_dma_rd,
       bxb_dma_wr
     - dma
   * - bxb_codetab, bxb_codetab_enc, bxb_codetab_slot, bxb_codetab_rows
     - codetab, regs
   * - bxb_regs, bxb_regs_fetch, bxb_regs_check, bxb_regs_cpl,
       bxb_regs_jobs, bxb_regs_axil
     - regs
   * - bxb_ratemat, bxb_ratemat_unpack, bxb_ratemat_pack
     - ratemat
   * - bxb_intrinsic, bxb_intrinsic_lane
     - intrinsic
   * - bxb_ecn
     - ecn
   * - bxb_cnp_ring
     - cnp_ring, cnp_ring_128, cnp_ring_192
   * - bxb_cnp_dec
     - cnp_dec, cnp_port, cnp_port_1 to cnp_port_7
   * - bxb_cnp_port
     - cnp_port, cnp_port_1 to cnp_port_7
   * - bxb_cnp_front
     - cnp_front (step b_2), cnp_front_fwd (f_3), cnp_front_merge (v_3),
       cnp_front_f2, cnp_front_f4 to cnp_front_f7, cnp_front_b3 to
       cnp_front_b7, cnp_front_v2, cnp_front_v4 to cnp_front_v6
   * - bxb_cnp_beat
     - cnp_beat
   * - bxb_cnp_ctl
     - cnp_ctl
   * - bxb_vnu_lane
     - vnu_lane
   * - bxb_vnu_sortnet
     - vnu_sortnet, vnu_lane
   * - bxb_vnu_tags
     - vnu_tags
   * - bxb_perm, bxb_perm_matrix
     - perm
   * - bxb_perm_shift
     - perm, sched
   * - bxb_msgmem
     - msgmem
   * - bxb_sched, bxb_sched_table, bxb_sched_hazard, bxb_sched_issue,
       bxb_sched_write, bxb_sched_synd, bxb_sched_frame, bxb_sched_out,
       bxb_sched_soft, bxb_sched_sym
     - sched
   * - bxb_load
     - load
   * - bxb_enc, bxb_enc_rows, bxb_enc_pass1, bxb_enc_solve, bxb_enc_emit
     - enc
   * - bxb_top, bxb_dec, bxb_dec_path, bxb_vnu, bxb_cnp, bxb_cnp_lane
     - none, instances and wiring

The levels without a run hold instances and wiring. The only logic written
in their RTL is the abort ties of the DMA clients in ``bxb_top``. The symbol
skid between the rate matcher and the load stage, with the ANDs of
``sym_open`` and the idle term, is placed in ``bxb_intrinsic`` (run
intrinsic). The absent masks, the pass-2 selects and the multiply half of the
VNU split are placed in ``bxb_perm`` (run perm), the soft write register with
its clock gate and the soft half of the split in ``bxb_msgmem`` (run msgmem),
and ``last_port`` in ``bxb_cnp_ctl`` (run cnp_ctl). The cells that synthesis
puts on the levels are listed below. They are timed only in the synthesis
parts.

.. list-table:: Cells of the levels without a run
   :header-rows: 1
   :widths: 22 78

   * - Level
     - Cells
   * - bxb_top
     - the abort inputs of the descriptor, completion, decision, symbol
       output and encoder clients of the DMA tied to 0
   * - bxb_cnp
     - buffers where lanes 1 to 15 share the first and last flags of the
       output beat, one tie cell
   * - bxb_cnp_lane
     - 83 buffers on the bits of ``slot_base``, one on ``rst_n``, and two
       tie cells
   * - bxb_dec_path
     - none written in the RTL, which packs the fields of the divide tag and
       the CNP control and holds assertions. Its cells were not counted in a
       netlist after the move.
   * - bxb_dec, bxb_vnu
     - none

2.5 CNP lane
------------

The CNP lane is signed off piece by piece. ``bxb_cnp_lane`` holds instances
and wiring only: 26 rings, 18 elementary steps, 8 ports with their decision
units, 18 step front ends and the beat leaf. Every parameter set that these
take at ``CFG_DEFAULT`` is laid out in a run of its own. The sets were read
from the lane as slang elaborates it (``--ast-json`` on ``rtl/bxb_cnp.f``),
and two instances share a set only where every parameter value is equal. The borders inside the lane are
bounded by the border times of section 1.1, of which the ring's
``count_next`` and ``done_next`` and the elementary step's ``take`` and
``cur_load`` are last.

The sets of the rings, ports and other leaves are listed below.

.. list-table:: Parameter sets of the lane's leaves
   :header-rows: 1
   :widths: 16 30 34 20

   * - Module
     - Set
     - Instances
     - Run
   * - bxb_cnp_ring
     - ``DEPTH`` 64
     - F_4 to F_6, B_2 to B_6, V_2, V_3
     - cnp_ring
   * - bxb_cnp_ring
     - ``DEPTH`` 128
     - F_2, F_3, F_7, B_7, V_4 to V_7
     - cnp_ring_128
   * - bxb_cnp_ring
     - ``DEPTH`` 192
     - U_1 to U_8
     - cnp_ring_192
   * - bxb_ecn
     - one set
     - all 18 steps
     - ecn
   * - bxb_cnp_front
     - 17 sets, listed below
     - the 18 front ends
     - 17 runs
   * - bxb_cnp_port
     - ``PORT`` 0, ``V_DEPTH`` 64 (V ring B_2)
     - port 0
     - cnp_port
   * - bxb_cnp_port
     - ``PORT`` 1 or 2, ``V_DEPTH`` 64 (V_2, V_3)
     - ports 1 and 2, a set each
     - cnp_port_1, cnp_port_2
   * - bxb_cnp_port
     - ``PORT`` 3 to 7, ``V_DEPTH`` 128 (V_4 to V_7, F_7)
     - ports 3 to 7, a set each
     - cnp_port_3 to cnp_port_7
   * - bxb_cnp_dec
     - one set
     - the decision units of the 8 ports
     - cnp_dec and every port run
   * - bxb_cnp_beat
     - one set
     - the beat leaf
     - cnp_beat
   * - bxb_clk_gate
     - no parameters
     - 273 gates, one per row of 16 entries of every ring, 4 in every step
       and 1 in the beat leaf
     - the ring runs, ecn and cnp_beat

The front end of step k takes ``K`` = k, ``U_DEPTH`` 192 and two readers of
every ring that it writes (``OUT_READS``, and ``V_READS`` where it writes a V
ring), with the ring depths below. A depth with a ring name is that of an
input ring (``A_INPUT`` or ``B_INPUT``). The alternate ring U_{k+1} is read
in place of A or B for checks with dc = k + 1, and the V write goes to
V_{k+1} for those checks. Steps f_7 and v_7 take the same set.

.. list-table:: Parameter sets of the step front ends
   :header-rows: 1

   * - Steps
     - A depth
     - B depth
     - Alternate for
     - Output depth
     - V write depth
     - Run
   * - f_2
     - 192 (U_1)
     - 192 (U_2)
     - none
     - 128
     - 64
     - cnp_front_f2
   * - f_3
     - 128
     - 192 (U_3)
     - none
     - 128
     - 128
     - cnp_front_fwd
   * - f_4
     - 128
     - 192 (U_4)
     - none
     - 64
     - 128
     - cnp_front_f4
   * - f_5
     - 64
     - 192 (U_5)
     - none
     - 64
     - 128
     - cnp_front_f5
   * - f_6
     - 64
     - 192 (U_6)
     - none
     - 64
     - 128
     - cnp_front_f6
   * - f_7, v_7
     - 64
     - 192 (U_7, U_8)
     - none
     - 128
     - none
     - cnp_front_f7
   * - b_2
     - 64
     - 192 (U_2)
     - A
     - 64
     - none
     - cnp_front
   * - b_3
     - 64
     - 192 (U_3)
     - A
     - 64
     - none
     - cnp_front_b3
   * - b_4
     - 64
     - 192 (U_4)
     - A
     - 64
     - none
     - cnp_front_b4
   * - b_5
     - 64
     - 192 (U_5)
     - A
     - 64
     - none
     - cnp_front_b5
   * - b_6
     - 128
     - 192 (U_6)
     - A
     - 64
     - none
     - cnp_front_b6
   * - b_7
     - 192 (U_8)
     - 192 (U_7)
     - none
     - 128
     - none
     - cnp_front_b7
   * - v_2
     - 192 (U_1)
     - 64
     - B
     - 64
     - none
     - cnp_front_v2
   * - v_3
     - 128
     - 64
     - B
     - 64
     - none
     - cnp_front_merge
   * - v_4
     - 128
     - 64
     - B
     - 128
     - none
     - cnp_front_v4
   * - v_5
     - 64
     - 64
     - B
     - 128
     - none
     - cnp_front_v5
   * - v_6
     - 64
     - 128
     - B
     - 128
     - none
     - cnp_front_v6

Sets that differ only in ``K`` (b_2 to b_5) or in ``PORT`` (ports 1 and 2)
have runs of their own, because these numbers enter the comparisons with dc
(``dc > K``, ``dc = K + 1`` and ``dc > PORT``) and so the netlist. No two
sets differ only in a parameter that the logic leaves unread.

The wrappers of the runs added for these sets keep every port of their
module, also the ports that a set leaves unread, such as the alternate ring
of f_2, so the front-end dies are set by 5,307 to 8,644 pins. The wrappers
of f_3 and v_3 drop those ports. Each wrapper (``bxb_lay_NAME``) takes the
SDC entry of its module, so in the constraints that the flow writes for
every added run (``6_final.sdc``) each port has a minimum and a maximum
delay, and the maximum is the module's border time.

Ports 3 to 7 read a V ring of 128 entries, one select level more than the
other ports. Their beat read starts at ``out_base``, the base of the
selected check that the control registers (``sel_base``), and ends at
``out_entries`` (late). While it started at ``out_slot`` behind the 12-way
multiplexer of the slot bases, these ports missed WC setup by 38.0 to
132.2 ps at utilization 2, as in the cnp_port run, and port 3 by 12.0 ps at
utilization 3 with an aim of 0.80. Their runs keep those smaller dies and
port 3 its aim and setup repair margin. The worst paths of port 3 now run
from ``out_base``, ``out_beat`` and, through the count, ``out_slot`` to
``out_entries``, within 6 ps of one another.

The front end of b_2 synthesized alone (``make synth SYN_TOP=bxb_cnp_front
SYN_F=rtl/bxb_cnp.f``) has 6,523 cells and 76 registers at +461.4 ps, and
those of f_3 and v_3 in their runs 4,889 and 5,918 cells with 70 and 72
registers. The 18 front ends and the beat leaf synthesized inside the lane,
with its rings, steps and ports as black boxes, gave 108,071 cells and 1,454
registers, about 5,900 cells a step beside the 1,373 of the beat leaf, so a
front end built alone keeps the size it has in the lane. With the leaves kept
apart in the same synthesis, the lane level held only the buffers and tie
cells of section 2.4. These two syntheses of the lane were run by hand, with
the settings of the synthesis script and the three modules named as black
boxes.

No netlist of the whole lane is proved. The lane is covered piece by piece,
by the proved routed netlist of every piece, and the proof of the
synthesized lane part is given in section 3.3.

3 Equivalence
=============

3.1 Method
----------

``make equiv-synth`` proves the synthesized netlists of the three parts equal
to their RTL, one after the other, and ``make equiv`` runs the routed proofs
and then these. ``make equiv-NAME`` proves the routed netlist of one layout
run. Each lane part is synthesized by ``make synth-part-NAME`` and proved on
that netlist.

The whole top part does not fit the proof's memory budget in one job, so
``make equiv-part-bxb_top`` synthesizes the top part again for the proof
alone, into ``build/equiv/syn/bxb_top``, with the units of
``EQUIV_TOP_UNITS`` (by default the twelve of ``SYN_UNITS``) keeping the
ports of the RTL. Each unit is then proved alone at the parameters of its
place, with the units inside it and the lanes as black boxes, and the top
last with its units as black boxes. Kept ports cost the top part slack, so
this run is not judged on slack and keeps its lanes untimed, and its netlist
is not the one whose figures are given in section 1.2. A proof lets the
netlist take any value where the RTL leaves one open (a read past the end of
an array), and a part or unit without an answer within its budget fails.

The clock gate cell that ``bxb_clk_gate`` places is a black box on both sides
of every proof, in the reference where the wrapper places it and in the
netlist where synthesis or the router left it. Its enable, test enable and
clock pins are compared, its gated clock is paired between the two sides, and
the logic in front of its pins stays in the proof. The equivalence checker
counts each gated clock as a clock of its own, so a proof that holds gates
does not look for glitches on clocks and resets. A proof whose two sides hold
different numbers of gates fails before it starts. The rule is described in
``tools/README.rst``, and every verdict of this section is obtained under
it.

Copies of the synthesized bxb_cnp_ring netlist with one fault each (the
enables of two gates swapped, their gated clocks swapped, one test enable
tied high, one gate clocked from an inverted clock) all failed as not
equivalent.

3.2 Routed netlists
-------------------

The routed netlist of every run of section 2.3 is proved inside its run,
and the table of section 2.3 gives that verdict. ``make equiv`` proves every
routed netlist again without laying it out, and was not run on this
sign-off. No netlist of the whole CNP lane is proved (section 2.5).

3.3 Synthesized parts
---------------------

The proofs of the synthesized parts are not part of the release sign-off.
``make equiv-synth EQUIV_THREADS=2 EQUIV_RSS_GB=7 SYN_THREADS=2`` runs them
with 1,200 s for each job: the VNU lane, each unit of the top part with the
units inside it as black boxes, the top with its units as black boxes, and
the CNP lane. It was not run on the netlists of section 1.2. Its last run,
on the earlier constraints with inputs at 0.30 and outputs due 0.30 before
the edge, proved 12 of its 15 jobs and gave no answer for the CNP unit with
its lanes boxed, the top with its units boxed and the CNP lane part.
``last_port`` of the CNP control is formed in ``bxb_cnp_ctl``, so it lies in
the unanswered job of the CNP unit and not in the proof of ``bxb_dec``. The
routed netlist of run cnp_ctl (section 3.2) covers it.

4 Gate-level simulation
=======================

``make gls-top`` synthesizes the whole block at ``CFG_REDUCED`` (4 lanes) in
the three parts of ``make synth``, each lane with the parameters its boxes
carry in the top netlist, and joins them (2,508,984 cells and 366,151 registers:
the top at 358,620 cells, four VNU lanes at 120,715 each and four CNP lanes
at 416,876 each). The netlist runs two top-level tests with the ASAP7 cell models,
every flop, latch and RAM started from X: ``top_ref_ebn0`` on the last three
frames of its vectors (a CRC failure, the iteration limit and an early stop),
and ``top_minmax`` on its own vectors (min-max jobs of all three fields at
nm = q, at offset_mm 15 with saturated LDRs and with a written offset_mm, an
EMS job and two encode jobs). A run passes only when every control output
(the valid and ready signals of the ports, and ``irq`` at the top) is known
on every cycle after reset. Message traces are not compared at gate level,
because the netlist keeps none of the decoder nets that the message monitors
watch, so the completions, statuses, iteration counts, decisions and
codewords are checked against the model.

``make gls-enc`` runs the encoder unit test on the synthesized encoder
netlist, or on the one named by ``GLS_ENC_NETLIST``. The results are listed
below.

.. list-table:: Gate-level results
   :header-rows: 1
   :widths: 26 18 26 10 10 10

   * - Target
     - Netlist
     - Result
     - Cycles with control outputs known
     - Wall time
     - Peak memory
   * - ``make gls-top``, ``top_ref_ebn0``
     - joined parts at ``CFG_REDUCED``
     - PASS
     - 9,463
     - 306 s simulation, 1,244 s for the target
     - 4.0 GB
   * - ``make gls-top``, ``top_minmax``
     - joined parts at ``CFG_REDUCED``
     - PASS
     - 12,912
     - 515 s simulation
     - 3.9 GB
   * - ``make gls-enc``
     - synthesized bxb_enc (52,326 cells)
     - PASS, 87 codewords
     - 14,104
     - 31 s
     - not recorded
   * - ``make gls-enc GLS_ENC_NETLIST=build/pnr/enc/results/asap7/bxb_enc/base/6_final.v``
     - routed bxb_enc of run enc
     - PASS, 87 codewords
     - 14,104
     - 12 s
     - not recorded

5 Cycle counts
==============

The load and decode cycles of every test code at nm 4, 16 and 32 are
measured by ``make load-rate`` in the simulator at the full configuration
with a fast memory and the reset offset table. Each case sends two frames of
one code and nm at 10 fixed iterations to an idle decoder. The load runs from
the first LLR read address to the frame start, the decode from the frame
start to the first decision write address, and the frame interval from one
frame start to the next while the second frame loads. The load finishes
inside the decode where the interval does not exceed the decode.

The table was measured before the code-table row responses took a second
cycle, which makes every frame start one cycle later, and was not measured
again. Lower iteration limits were not measured. The cycles of every case are
listed below.

.. list-table:: Load and decode cycles per code
   :header-rows: 1
   :widths: 22 9 6 5 10 16 16 16

   * - Code
     - Field
     - N
     - nm
     - Load (cycles)
     - Decode, 10 iterations (cycles)
     - Frame interval (cycles)
     - Load inside decode
   * - gf16_z16_n64
     - GF(16)
     - 64
     - 4
     - 84
     - 915
     - 911
     - yes
   * - gf16_z16_n64
     - GF(16)
     - 64
     - 16
     - 95
     - 1,220
     - 1,216
     - yes
   * - gf16_z32_n384
     - GF(16)
     - 384
     - 4
     - 403
     - 2,307
     - 2,303
     - yes
   * - gf16_z32_n384
     - GF(16)
     - 384
     - 16
     - 417
     - 3,223
     - 3,219
     - yes
   * - gf16_dv3_z48_n384
     - GF(16)
     - 384
     - 4
     - 404
     - 2,672
     - 2,668
     - yes
   * - gf16_dv3_z48_n384
     - GF(16)
     - 384
     - 16
     - 415
     - 4,204
     - 4,200
     - yes
   * - gf64_dv3_z16_n192
     - GF(64)
     - 192
     - 4
     - 211
     - 2,958
     - 2,954
     - yes
   * - gf64_dv3_z16_n192
     - GF(64)
     - 192
     - 16
     - 224
     - 3,752
     - 3,748
     - yes
   * - gf64_dv3_z16_n192
     - GF(64)
     - 192
     - 32
     - 415
     - 5,071
     - 5,067
     - yes
   * - ref_gf64_n384
     - GF(64)
     - 384
     - 4
     - 404
     - 1,588
     - 1,584
     - yes
   * - ref_gf64_n384
     - GF(64)
     - 384
     - 16
     - 416
     - 2,462
     - 2,458
     - yes
   * - ref_gf64_n384
     - GF(64)
     - 384
     - 32
     - 799
     - 4,383
     - 4,379
     - yes
   * - gf64_mixed_z32_n384
     - GF(64)
     - 384
     - 4
     - 403
     - 2,721
     - 2,717
     - yes
   * - gf64_mixed_z32_n384
     - GF(64)
     - 384
     - 16
     - 416
     - 3,755
     - 3,751
     - yes
   * - gf64_mixed_z32_n384
     - GF(64)
     - 384
     - 32
     - 799
     - 5,435
     - 5,431
     - yes
   * - gf256_z16_n128
     - GF(256)
     - 128
     - 4
     - 147
     - 1,764
     - 1,760
     - yes
   * - gf256_z16_n128
     - GF(256)
     - 128
     - 16
     - 159
     - 2,296
     - 2,292
     - yes
   * - gf256_z16_n128
     - GF(256)
     - 128
     - 32
     - 289
     - 3,151
     - 3,147
     - yes
   * - gf256_z48_n576
     - GF(256)
     - 576
     - 4
     - 597
     - 2,317
     - 2,313
     - yes
   * - gf256_z48_n576
     - GF(256)
     - 576
     - 16
     - 607
     - 3,253
     - 3,249
     - yes
   * - gf256_z48_n576
     - GF(256)
     - 576
     - 32
     - 1,183
     - 4,808
     - 4,804
     - yes

6 CI
====

6.1 Jobs
--------

CI runs one make call, so that every job shares the job slots of ``nproc``.
The command line is given in the README. The ``bxb_top`` lint, which peaks at
about 6.5 GB, starts first beside the test vectors (at most 1 GB), whose
generation takes longer. On two CPUs it therefore does not run beside a large
Verilator build, whose verilation and compile jobs take up to 2.8 GB each.
The two largest builds follow, then the mutants, and the test runs come last,
so that the run ends on short jobs and both CPUs stay busy to the end.

CI leaves out the three runs below, which other targets cover.

- ``make lint`` lints the shipped build, ``bxb_top``, in full with Verilator
  and slang, but not the ``bxb_cnp`` and ``bxb_dec`` builds alone. The
  ``bxb_top`` lint reads their modules at the same configuration
  (``CFG_DEFAULT``). Only the tag type of ``bxb_cnp`` differs, an 8-bit
  vector in its own build and the decoder's group tag in ``bxb_top``.
  ``make lint-bxb_cnp-bxb_cnp`` and ``make lint-bxb_dec-bxb_dec`` still lint
  them alone.
- ``make formal-ecn-bmc`` is not run. It reads the same files with the same
  script, assumptions and assertions as ``make formal-ecn-prove``, which
  proves every one of them unbounded by induction, so the 16-step check
  finds nothing that the proof does not. ``make formal`` runs both.
- Each seed of a test runs in one simulator only, and every test runs in
  both (section 6.2).

6.2 Seed split
--------------

Every top-level test and unit test runs in the simulator at the full
configuration (16 lanes). Verilator runs every unit test and the top-level
tests on the reduced configuration ``CFG_REDUCED`` (4 lanes, every other
limit the same, so every job decodes to the same result). The decoder-core
tests (``dec`` and ``dec_rate``) do not run in Verilator (section 8).

Verilator runs every seed of a top-level test but the last, and the first
seed of a unit test unless the test names others (``NAME_VSEEDS``). The
simulator runs the remaining seeds, and a test of one seed runs in both. Only
the Verilator runs count coverage. The ``dec`` test runs every seed in both,
because the simulator alone builds its 16-lane core and its Verilator runs
are known failures. The split of the seeds is listed below.

.. list-table:: Seeds per simulator
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Simulator
     - Verilator
   * - ``top_random``
     - 3
     - 1, 2
   * - ``top_bus_errors``, ``top_reset``, ``top_abort``, ``top_irq``
     - 2
     - 1
   * - the other twenty-five top-level tests
     - 1
     - 1
   * - ``cnp``
     - 1, 2
     - 3
   * - ``ecn``
     - 1, 3
     - 2
   * - ``enc``
     - 2
     - 1
   * - ``enc_smoke``
     - 2 to 5
     - 1
   * - ``prim_rst_sync``
     - 2 to 8
     - 1
   * - ``dec``
     - 1, 2, 3
     - 1, 2, 3 (not built)
   * - ``dec_rate``
     - 1
     - 1 (not built)
   * - the other 25 unit tests
     - 2, 3
     - 1

The Verilator seeds of the unit tests were chosen from the counts of every
seed of two earlier runs, one of them on this RTL. Merged, the counts of the
seeds above gave the same line, branch and cover point counts in every file
as those of all seeds. Seed 1 of ``ecn`` misses a branch that seed 2 takes.
Seed 3 of ``cnp`` covers all that seeds 1 and 2 do, and a ``cnp`` seed runs
three to four times as long in Verilator as in the simulator.

6.3 Compile levels
------------------

Verilator compiles the C++ of the unit test builds at -O0, and that of the
CNP unit test and the shared top-level build at -O1 (``VERILATOR_VMAKE`` and
``NAME_VMAKE``), in ``nproc`` files of each kind (``VERILATOR_GROUPS``), as
measured in verification, section 10.3.

6.4 Time per kind of job
------------------------

The processor time (user and system) of every make recipe of the two
release runs of section 6.5 was recorded by a shell that make ran each
recipe under, outside the repository. Recipes that only start a make of
their own are left out, because their children are counted. The figures per
kind of job are listed below.

.. list-table:: Processor time per kind of job on 3e6edf4
   :header-rows: 1
   :widths: 52 24 24

   * - Jobs
     - Two CPUs, nothing else running
     - Eight cores, nothing else running
   * - Simulator compiles and runs, top level (49 runs and compiles)
     - 1,713 s
     - 1,741 s
   * - Simulator compiles and runs, unit tests (142)
     - 452 s
     - 542 s
   * - Verilator runs, top level (51)
     - 998 s
     - 911 s
   * - Verilator runs, unit tests (105)
     - 99 s
     - 90 s
   * - Verilation, top level (one shared build)
     - 138 s
     - 139 s
   * - Verilation, CNP unit test
     - 94 s
     - 104 s
   * - Verilation, other unit tests
     - 79 s
     - 66 s
   * - C++ compiles of every Verilator build
     - 1,677 s
     - 1,546 s
   * - Lints, ``bxb_top`` in full with Verilator and slang, and the unit builds
     - 552 s
     - 540 s
   * - Test vectors
     - 464 s
     - 503 s
   * - Mutants (48 rows simulated)
     - 373 s
     - 516 s
   * - Proofs (four)
     - 40 s
     - 37 s
   * - Elaboration and model tests
     - 21 s
     - 22 s
   * - Other recipes (stamps, copies, reports, coverage)
     - 65 s
     - 63 s
   * - All make jobs
     - 6,766 s
     - 6,820 s

The older runs below were counted by another grouping, in which each
Verilator build holds its own verilation and compile.


``.ci/run`` on a fresh clone held to cores 0 and 1 (``taskset -c 0,1``, so
``nproc`` gave 2) with an empty HOME passed in 78 min 40 s on commit 89de4ab.
Its 134 test runs and the model tests passed beside the 5 listed known
failures, with coverage at its targets, four proofs and 29 killed mutants, in
8,781 s of user and 271 s of system processor time (191% of two CPUs). Its
processes peaked at about 7.3 GB, sampled while the ``bxb_top`` lint (6.7 GB)
ran beside the test vectors.

The processor time per kind of job is listed below, beside that of the run of
commit 54017c8, before the unit seed split and the earlier start of the
mutants, and that of the eight-core run of section 6.5. Jobs that did not
change between the two two-CPU runs (top-level runs and builds, vectors,
lints, mutants) took 10 to 25% less time in the second, so the load of the
other cores, not only the split, accounts for the difference.

.. list-table:: Processor time per kind of job
   :header-rows: 1
   :widths: 40 20 20 20

   * - Jobs
     - Commit 54017c8, two CPUs
     - Commit 89de4ab, two CPUs
     - Commit b347b37, eight cores
   * - Lints, ``bxb_top`` in full with Verilator and slang, and the unit
       builds
     - 727 s
     - 666 s
     - 615 s
   * - Verilator builds, top level (verilation and compile at -O1)
     - 1,596 s
     - 1,279 s
     - 1,240 s
   * - Verilator builds, CNP unit test (-O1)
     - 1,002 s
     - 776 s
     - 696 s
   * - Verilator builds, other unit tests (-O0)
     - 903 s
     - 802 s
     - 968 s
   * - Simulator compiles and runs, top level
     - 2,119 s (17 runs)
     - 1,766 s (17 runs)
     - 2,352 s (20 runs)
   * - Simulator compiles and runs, unit tests
     - 705 s (100 runs)
     - 502 s (70 runs)
     - 697 s (70 runs)
   * - Verilator runs, top level
     - 2,018 s (18 runs)
     - 1,511 s (18 runs)
     - 1,369 s (21 runs)
   * - Verilator runs, unit tests
     - 619 s (100 runs)
     - 180 s (34 runs)
     - 227 s (34 runs)
   * - Test vectors
     - 1,020 s
     - 917 s
     - 852 s
   * - Mutants (29 rows simulated)
     - 546 s
     - 445 s
     - 570 s
   * - Proofs (four)
     - 79 s
     - 75 s
     - 75 s
   * - Elaboration and model tests
     - 103 s
     - 97 s
     - 96 s
   * - Coverage
     - 3 s
     - 2 s
     - 2 s
   * - All make jobs
     - 11,441 s
     - 9,017 s
     - 9,759 s

6.5 Two-CPU and eight-core figures
----------------------------------

Release 1.0 was measured on commit 3e6edf4, whose later commits change only
documents. ``.ci/run`` ran on a fresh clone with an empty HOME, once held to
cores 0 and 1 (``taskset -c 0,1``, so ``nproc`` gave 2) and once on all eight
cores, each with nothing else running on the machine. Both passed: 150 test
runs and the model tests beside the 6 listed known failures, coverage at its
targets, four proofs, and 43 mutants killed with 5 proved equivalent, 2
waived and M52 reported as a known survivor. The figures are listed below.

.. list-table:: CI on the release commit
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Machine
     - Wall time
     - User time
     - System time
     - Largest process
   * - Two CPUs
     - 56 min 33 s
     - 6,517 s
     - 252 s
     - 8.4 GB
   * - Eight cores
     - 14 min 56 s
     - 6,473 s
     - 358 s
     - 8.4 GB

The largest process is the ``bxb_top`` lint. No cut was needed, because the
two-CPU time is 43 min 27 s inside its limit of 100 minutes. The same
``.ci/run`` on 3487533, held to two CPUs while the sign-off used the other
six cores, passed in 62 min 37 s at 7,389 s of processor time. The
earlier figures below come from commits with fewer tests, and those on two
CPUs from runs beside a loaded machine. The lints, whose work did not change,
took 552 s here against 666 s on 89de4ab, so part of the lower total comes
from the machine.


On eight cores, with nothing else running on the machine, ``.ci/run`` on a
fresh clone of commit b347b37 with an empty HOME passed in 22 min 14 s, in
9,377 s of user and 416 s of system processor time. Its 141 test runs and the
model tests passed beside the 5 listed known failures, with coverage at its
targets, four proofs and 29 killed mutants, and its processes peaked at about
14.3 GB. That commit holds three top-level tests more than 89de4ab
(``abort_late``, ``abort_queued`` and ``regs``) and the register and load
fixes, and its two-CPU time was not measured.

The symbol soft output added six top-level tests, three unit tests and 13
mutant rows, five of them on top-level tests. ``.ci/run`` on a fresh clone
of 5ed40d1 with an empty HOME, held to two CPUs by ``taskset -c 0,1`` while
the other cores were idle for most of the run, had finished 150 of its 174
test runs and every mutant after 92 minutes, with no failure beyond the
listed ones. The run was stopped there, because the session ended, so its
total was not measured. At the rate of its last runs it would have taken
about 120 minutes, above the limit of 100 minutes.

Before the second measurement the mutant runs were given an error limit
(verification, section 8.3). The run on 5ed40d1 did not yet hold M75 and
M76, and in the CI run of 2c73f6d the run of M76 filled its log with
assertion errors until the 900 s limit and failed. M75, which ran three
``dec`` seeds, is now proved equivalent and not simulated. ``.ci/run`` on a
fresh clone of 29af7cb with an empty HOME, held to two CPUs by ``taskset -c
0,1`` with the other cores idle, passed in 105 min 5 s. Its 167 test runs
passed beside the 7 listed known failures, coverage met its targets (99.0%
of lines and 98.7% of branches), the four proofs passed, and 56 mutants were
killed with M52 reported as a known survivor. It took 12,066 s of user and
357 s of system processor time (197% of two CPUs), and its largest process
was the ``bxb_top`` lint at 8.4 GB. This is the second attempt, so the miss
of 5 minutes is listed among the known issues (section 8).

The wall time of each job, taken from its log, is listed below. On two CPUs
the sum is about twice the run's wall time.

.. list-table:: Wall time per kind of job on 29af7cb, two CPUs
   :header-rows: 1
   :widths: 60 20 20

   * - Jobs
     - Runs
     - Time
   * - Simulator runs, top level, with their compiles
     - 30
     - 3,074 s
   * - Verilator runs, top level
     - 31
     - 2,615 s
   * - Simulator runs, unit tests
     - 74
     - 679 s
   * - Verilator runs, unit tests
     - 38
     - 208 s
   * - Verilator builds: top level, CNP unit test, other unit tests
     - 1, 1, 35
     - 1,023 s, 857 s, 947 s
   * - Mutants (57 rows simulated)
     - 59
     - 964 s
   * - Other logged jobs (vectors, proofs, elaboration, model tests)
     - 60
     - 364 s

The six symbol output tests take 564 s in the simulator and 538 s in
Verilator of that. The top-level simulator runs averaged 102 s against
about 35 s on 3e6edf4, which grows more than the added tests explain.
Earlier in the same session ``top_regs`` took 107 s on 3e6edf4 and 109 s on
the current RTL when run side by side, so the RTL does not account for it,
and the machine's own speed was not measured apart. The cut that remains is
in the top-level runs: each of the 25 tests of one seed runs that seed in
both simulators (section 6.2). The lints write no log and are not in the
table.

M07 was not in the mutant table on 29af7cb, and it is now the 58th row that
CI simulates. ``make mutant-M07``, held to two CPUs, took 36 s of wall time
and 61 s of processor time at a peak of 2.0 GB, because seed 1 of the
``dec`` test kills it. M06 is waived and not simulated.

The later eight-core times, which include the min-max tests, are given in
section 7. CI took 39 min 25 s on eight cores before the cuts.

7 Results in full
=================

The figures below were measured on this design with the make target named
beside each. The encoder, CNP and VNU figures of the unit tests were measured
again after the changes of this release and are unchanged.

.. list-table:: Measured results in full
   :header-rows: 1
   :widths: 18 14 50 18

   * - Figure
     - Target
     - Measured
     - Make target
   * - RTL against the fixed-point model on every message entry, decision
       and iteration count, all three fields
     - no mismatching frame
     - no mismatch in any top-level test; ``top_fields`` compares 12 frames
       over GF(16), GF(64) and GF(256) (1,464 VNU-output and 1,464
       message-write port messages), ``top_ref_ebn0`` 21 frames (3,420 each)
     - ``make test-top_fields``, ``make test-top_ref_ebn0``
   * - RTL against the fixed-point model in min-max mode on every message
       entry, decision and iteration count, all three fields
     - no mismatching frame
     - no mismatch: ``top_minmax`` (six min-max jobs over GF(16) at nm = q
       and with offset_mm 15 and saturated LDRs, GF(64) with a written
       offset_mm, GF(256) at nm 32), ``top_mode_switch`` (nine jobs
       alternating EMS and min-max back to back, the next frame loading),
       ``top_random`` with the mode drawn per decode job, and
       ``dec_rate_mm`` (562,176 lane messages)
     - ``make test-top_minmax``, ``make test-top_mode_switch``,
       ``make test-top_random``, ``make test-dec_rate_mm``
   * - Fixed-point min-max FER where the floating-point min-max has FER
       1e-2, reference code, nm 16, 3,000 frames
     - at most 2e-2
     - 1.40e-2 at 2.018 dB (float min-max 9.3e-3), offset_mm 3 from the full
       sweep
     - ``make -f dv/model/model.mk model-fer-mm``
   * - Gap between the floating-point EMS and min-max curves at FER 1e-2,
       reference code
     - reported
     - min-max needs 0.215 dB more (2.018 dB against 1.802 dB)
     - ``make -f dv/model/model.mk model-fer-mm``
   * - CNP interval in min-max mode, every rate case of the CNP test and the
       min-max stall case (four symbols of a two-dimensional subspace at
       LDRs 0 to 3, GF(64), nm 32)
     - nm+4
     - nm+4 in every case on seeds 1 to 3; the stall case does not stall the
       CNP (36 cycles, credit loop 159 against 216); worst credit loop 106
       against 126 at GF(64), nm 17 (seed 2 in Verilator run as well, on
       9ad9760)
     - ``make test-cnp``, ``make vtest-cnp``, ``make vrun-cnp-2``
   * - CNP credit loop at GF(64), dc 8, nm 17, 24 repeats of 50 checks per
       mode
     - at most 6 × 21 = 126 cycles
     - 112 cycles (EMS) and 108 (min-max) on 9ad9760
     - ``make prun-cnp_nm17-1``
   * - Issue interval at the scheduler in min-max mode, dc = 8 and the
       full-credit codes
     - nm+4
     - nm+4 in every counted interval; issue to credit up to 143 cycles
       against 216 (GF(64), nm 32) on 9ad9760; the credits never fill
     - ``make test-dec_rate_mm``
   * - Reference frame interval, 10 iterations, next frame loading
     - at most 4,500 cycles
     - 2,458.3 cycles
     - ``make test-top_throughput``
   * - Fixed-point FER where the floating-point EMS has FER 1e-2, 3,000
       frames
     - at most 2e-2
     - 1.33e-2 at 1.802 dB (float EMS 1.07e-2), offset table of this release
     - ``make model-fer``
   * - Encoder codeword interval, reference code back to back, at the top's
       ports, no decode traffic
     - at most mb·Z = 192 cycles
     - 68.0 cycles
     - ``make enc-rate``
   * - CNP interval, dc = 8, stall case (GF(64), nm 32), mean and worst over
       50 checks
     - nm+4 = 36
     - 36, 36
     - ``make test-cnp``
   * - CNP interval, dc = 8, duplicate-heavy inputs at nm 4, 12, 17, 20, 24,
       32 in every field that allows them, worst over 50 checks
     - nm+4
     - nm+4 in every case (8, 16, 21, 24, 28, 36)
     - ``make test-cnp``
   * - CNP interval, dc 4 to 7, duplicate-heavy inputs at nm 4 and 32, worst
       over 50 checks
     - nm+4
     - 8 and 36
     - ``make test-cnp``
   * - CNP credit loop, directed hunt at nm 17 to 20, 24 and 32, dc 6 to 8,
       both modes, eight input kinds, 7,168 checks
     - at most the credits times nm+4
     - not met in 28 of 32 cases: longest loop 230 against 216 (EMS,
       GF(256), nm 32), 161 against 126 at nm 17 (stall kind); the kinds of
       the rate cases within budget; the min-max cases at nm 24 and 32 met
     - ``make prun-cnp_hunt-1``
   * - CNP credit loop, GF(64), dc 8, nm 17, duplicate-heavy, 24 repeats per
       mode
     - at most 126
     - 112
     - ``make prun-cnp_nm17-1``
   * - Issue interval at the scheduler, dc = 8, nm 4, 12, 17, 20, 24, 32 in
       every field that allows them, 63 hazard-free intervals per case
     - nm+4
     - nm+4 in every interval of every case
     - ``make test-dec_rate``
   * - Issue interval at the scheduler, full-credit codes (dc 6 and 7, Z =
       16), nm 17 and 32, GF(64) and GF(256)
     - nm+4
     - nm+4 in every hazard-free interval (21, 36)
     - ``make test-dec_rate``
   * - Issue to credit at the scheduler
     - at most the credits times nm+4
     - 65 to 122 cycles against 96 to 216 at dc = 8; at most five checks in
       flight (GF(64), nm 17, dc 7) with 92 cycles against 126; the six
       credits never fill (on 9ad9760)
     - ``make test-dec_rate``
   * - Random regression with decode and encode jobs, aborts, bus errors and
       code swaps
     - every job and codeword checked
     - seed 3 passes in the simulator and seeds 1 and 2 in Verilator, as CI
       splits them (seeds 1 and 2 passed in the simulator and seed 3 in
       Verilator in earlier runs of this release), 18 to 21 codewords per
       seed, each checked by galois
     - ``make test-top_random``, ``make vtest-top_random``,
       ``make vrun-top_random-2``
   * - Full-size block, ASAP7 slow corner, 2.5 ns, netlist slack of every
       part
     - slack ≥ 0
     - +47.5 ps (top), +31.8 ps (VNU lane) and +98.6 ps (CNP lane), section 1.2
     - ``make synth``
   * - Every unit alone, ASAP7 slow corner, 2.5 ns, netlist slack with the
       SDC's border times
     - slack ≥ 0
     - +6.4 ps or more in every unit (section 1.3)
     - ``make synth-units``
   * - Elementary step alone, ASAP7 slow corner, 2.5 ns
     - slack ≥ 0
     - +517.2 ps with the min-max mode (+512.0 ps before it)
     - ``make synth-ecn``
   * - Flops behind a clock gate, whole block
     -
     - 1,117,138 of 1,272,566 (87.8%), section 1.2
     - ``make synth``
   * - One CNP lane, flops
     - below 40,000, or the reason in the microarchitecture
     - 62,450 with the 192-entry input rings
       (``make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f`` on 9ad9760);
       59,078 before (``make synth-part-bxb_cnp_lane``)
     - ``make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f``
   * - Mutants, 66 rows
     - every row killed or proved equivalent, at most two waived
     - not met: 57 killed, 5 proved equivalent, 2 waived (M05, M06), 2
       survived (M52 and M75, section 8); M49, M53 and M60 proved equivalent
       under the bounds their tests check; 10 rows left the table, 8 whose
       lines are gone and M41 and M48, which do not build
     - ``make mutants``, ``make mutant-M07``, ``make mutant-M50`` to
       ``make mutant-M76``, ``make mutant-proof-M49``,
       ``make mutant-proof-M53``, ``make mutant-proof-M60``
   * - Ring proofs (fetch and completion rings, and the job table between
       them)
     - proved
     - proved, unbounded
     - ``make formal-rings-fetch``, ``make formal-rings-cpl``,
       ``make formal-rings-jobs``
   * - Elementary step at GF(16), nm = 4, EMS and min-max checks in any
       order: sorted, distinct, within nm+4 cycles, each entry the value of
       one pair, entry k of a check loaded in cycle S written by
       S + 2 + k + d + w (d duplicates, w cycles without an extraction, each
       a wait for an operand entry)
     - proved
     - proved, unbounded (induction), with the step's clock gates, 17 to
       28 s
     - ``make formal-ecn-prove``
   * - RTL line and branch coverage, with every cover point of the test plan
     - 90% of lines and of branches in every RTL file, every point hit
     - 99.1% of lines (4,257 of 4,295) and 99.0% of branches (1,345 of
       1,358) in the CI run of the sign-off on 75b4260, every file at 90%
       or more (lowest: ``bxb_ratemat.sv`` 91.0% of lines,
       ``bxb_sched_out.sv`` 93.3% of branches), every cover point hit and
       649 lines and branches excluded with their reasons; before it 99.0%
       of lines (3,803 of 3,841) and 98.9% of branches (1,221 of
       1,234) in the two-CPU CI run on 3e6edf4, with every file at 90% or
       more (lowest: ``bxb_ratemat.sv`` 91.0% of lines,
       ``bxb_codetab_enc.sv`` 91.7% of branches), every cover point hit and
       568 lines and branches excluded with their reasons; before it 99.0%
       of lines (3,711 of 3,749) and 98.9% of branches (1,163 of 1,176) on
       commit b347b37; every file at 90% or more (lowest:
       ``bxb_ratemat.sv`` 91.0% of lines, ``bxb_codetab_enc.sv`` 91.7% of
       branches), ``bxb_cnp_ctl.sv``, ``bxb_vnu_tags.sv``, ``bxb_regs.sv``
       and ``bxb_regs_jobs.sv`` at 100%; all 22 cover points hit; 408 lines
       and branches excluded with their reasons, most of them assertion code
       under ```ifndef SYNTHESIS``, which grew with the checks of this
       release
     - ``make coverage`` in ``.ci/run``
   * - CI time, 8 cores
     - at most 30 minutes
     - 14 min 56 s (met), passed, on a fresh clone of 3e6edf4 with an empty
       HOME and nothing else running (section 6.5); before it 29 min 21 s
       (met) on a fresh clone of 78692ea with an empty HOME, two
       simulator runs of another checkout beside it for its last ten
       minutes; every check passed but ``top_random`` seed 3, which failed
       on a testbench count of unwritten codeword bytes that included model
       bytes equal to the canary (fixed after that run); before it 36 min 30
       s (not met) on commit 8b87beb with the min-max tests, one Verilator
       build of another checkout running beside it; every test, proof, lint
       and mutant passed there, and coverage failed only on an exclusion
       whose line had moved down by one (fixed in 209a642, the report on the
       same counts then passes); before the min-max mode 22 min 14 s (met),
       passed, on commit b347b37 with nothing else running; 39 min 25 s
       before the cuts
     - ``.ci/run``
   * - CI time, two CPUs
     - at most 100 minutes
     - 56 min 33 s (met), passed, on a fresh clone of 3e6edf4 with an empty
       HOME and nothing else running on the machine (section 6.5); 62 min 37
       s, passed, on 3487533 with the other six cores loaded by the sign-off;
       before them 78 min 40 s (met), passed, on commit 89de4ab, with cores 2 to 7
       loaded by layout runs and other simulations throughout (load average
       5 to 33); 104 min 57 s on commit 54017c8 before the unit seed split,
       and part of the gain is the machine (section 6.4)
     - ``.ci/run`` under ``taskset -c 0,1``
   * - Layout at both corners, every net routed, no router DRC violation
     - no negative setup, hold, recovery or removal slack at WC and BC
     - met: 46 of 46 runs pass. Worst WC setup +20.1 ps (cnp_front_b6),
       worst BC hold +1.7 ps (intrinsic), worst recovery +796.4 ps (sched)
       and removal +115.5 ps (perm) (section 2.3)
     - ``make pnr``, ``make pnr-NAME``
   * - Equivalence of every routed netlist and of the synthesized netlist of
       every part
     - proved
     - 46 of 46 routed netlists proved inside their runs (section 3.2);
       the synthesized parts were not proved on this sign-off (section 3.3)
     - ``make equiv``, ``make equiv-NAME``, ``make equiv-synth``,
       ``make equiv-part-bxb_top``
   * - Gate-level test of the synthesized netlist, from X
     - passes, control outputs known after reset
     - ``top_ref_ebn0`` and ``top_minmax`` pass, encoder unit test passes
       on the synthesized and on the routed netlist (section 4), and the 16-lane block is not simulated
     - ``make gls-top``, ``make gls-enc``

The reference frame interval is measured on the reference code (GF(64),
N = 384, rate 1/2, dv = 2) at nm = 16, and it depends on the code's shifts,
which let no layer hazard hold a group. Its base matrix is held in
``dv/tests/cases/ref_gf64_n384.code`` and listed below, one line per nonzero
block, with h in polynomial representation.

.. list-table:: Reference code, Z = 64, mb = 3, nb = 6, 12 blocks
   :header-rows: 1
   :widths: 25 25 25 25

   * - Row
     - Column
     - Shift
     - h
   * - 0
     - 0
     - 30
     - 32
   * - 0
     - 2
     - 45
     - 54
   * - 0
     - 3
     - 25
     - 25
   * - 0
     - 4
     - 0
     - 21
   * - 1
     - 0
     - 45
     - 16
   * - 1
     - 1
     - 37
     - 45
   * - 1
     - 4
     - 0
     - 4
   * - 1
     - 5
     - 0
     - 57
   * - 2
     - 1
     - 48
     - 23
   * - 2
     - 2
     - 43
     - 4
   * - 2
     - 3
     - 19
     - 41
   * - 2
     - 5
     - 0
     - 6

8 Known issues in full
======================

The runs that fail today are listed in ``dv/known_failures.txt``, and ``make
test`` reports them apart from new failures. The known issues are listed
below.

- The decoder-core tests (``dec`` and ``dec_rate``) do not run in Verilator.
  Verilator writes the scheduled code of every module instance apart, so its
  C++ grows with the lane count. Verilating the 16-lane core of the ``dec``
  test took 20 minutes at a peak of about 3.7 GB and wrote 418 MB of C++ in
  626 files, and its compile did not finish on the shared machine.
- The throughput test fails in Verilator, because the 4-lane build there
  runs at a quarter of the rate; the 16-lane figure of section 7 is measured
  in the simulator.
- The top-level testbench holds the synchronized reset high for its first
  nanosecond, before any clock edge. From a random start the synchronizer's
  output can already be low, and a flop whose asynchronous reset starts low
  sees no edge in simulation, so without this hold it kept its start value
  until the first clock edge.
- The parts of synthesis meet 2.5 ns in the netlist (+47.5 ps for the
  top, whose worst path runs from the code select of the register block to
  the window of the code table), but the layout estimate of every part
  misses (−109.8 ps top, −58.0 ps VNU lane, −47.3 ps CNP lane). A part's
  result moves by tens of picoseconds with unrelated edits, and single paths
  by hundreds (the products step of the code-table solve went from +365.7
  to −23.5 ps with its RTL unchanged), so a later change elsewhere can make
  it miss.
- The aim of synthesis is set per run where the netlist missed at the usual
  0.85: bxb_perm alone and the sched layout run aim at 0.80. bxb_dec alone
  meets by 24.2 ps at 0.85 and misses by 166.8 ps at 0.80 on ``ct_rsp``
  into the column table, a border that is logic on both sides (the
  register-file read of the code table and the compare against every
  column slot). It meets with the prompt border time, and no register was
  added there.
- ``cnp_nm17`` (``make prun-cnp_nm17-1``), which repeats the GF(64), dc 8,
  nm 17 rate case 24 times per mode, passes with the 192-entry input rings
  (worst loop 112 cycles against 126) but stays out of ``make test``. It
  took 3 min 44 s of wall time and 1 min 45 s of processor time in the
  simulator on the shared machine, and in ``make test`` its one seed would
  also run in Verilator, at three to four times that, with the eight-core
  CI close to its 30 minutes. The nm 17 case of every ``cnp`` seed measures
  50 checks per mode. In the suite, the min-max repeats of the other rate cases measure
  20 checks instead of 50 to keep the run time of a CNP seed within about
  1.4 times its former time.
- The CNP unit test runs four lanes. Its latency grows with the lane count,
  because a port leaves only when every lane has its decision, and the
  16-lane CNP is measured only through the issue-to-credit time of
  ``make test-dec_rate`` and ``make test-dec_rate_mm``.
- The three start values of the elementary step are the same in both modes
  for every legal message, because messages start at LDR 0, so only the
  step's proof (``make formal-ecn-prove``) sees their mode select. The proof
  checks that each output entry is the sum or maximum of one pair, sorted,
  distinct and within nm+4 cycles, but not that the entries are the first
  distinct pairs in (value, i, j) order, which only simulation against the
  reference checks.
- The rule that a message holding all q symbols has gamma 31 cannot be
  observed in either mode, because such a message leaves no symbol that
  takes its gamma. A copy of the VNU without it passed its test.
- The job-table proof leaves both offset tables free, so no proof covers the
  offset bank choice or the min-max bit of a job; the register unit test and
  assertions do.
- The min-max offset table comes from a sweep of 500 paired frames per
  offset, which resolves a FER difference of about 1.3e-2 only, as for the
  EMS table.
- The block is not laid out whole, and bxb_top, bxb_dec, bxb_dec_path,
  bxb_vnu, bxb_cnp and bxb_cnp_lane lie in no layout run (section 2.4).
- The tie cells and buffers on the levels without a run (bxb_top, bxb_cnp
  and bxb_cnp_lane, listed in section 2.4) and the wires between the
  separately laid-out runs are timed only in the synthesis parts, with wire
  loads by fan-out. The border times bound the side of every run, but no
  layout run places these cells or routes these wires.
- The unit runs of bxb_dec, bxb_vnu and bxb_cnp (``make synth-units``) leave
  their lane pins untimed, because a port wired straight to a lane pin shares
  the pin's border time and has no time of its own. Only the top part of
  ``make synth`` times the lane pins, through the Liberty models of the lanes
  (section 1.2).
- The CNP lane is signed off piece by piece, and no netlist of the whole
  lane is proved. Its own logic lies in the step front ends and the beat
  leaf, whose routed netlists are proved at every parameter set of the lane
  (section 2.5). The proof of the synthesized lane part (``make
  equiv-part-bxb_cnp_lane``) takes the lane flat (section 3.3).
- The wrappers of the runs of the CNP lane's parameter sets
  (``syn/layout/bxb_lay_cnp_*``) repeat the parameters that the lane gives
  its rings, ports and front ends by hand. They were compared with the
  lane's elaboration when they were written (section 2.5), and no make
  target compares them again, so a change of the lane must be carried into
  them by hand.
- Every proof that holds clock gates runs with the checker's rule against
  pulses on clocks and resets off, because the boxed gates give it several
  clocks. Glitches on clocks and resets are therefore not looked for in
  these proofs, and the reset is applied without clock ticks.
- A 15 ps hold margin for every run, tried in ``syn/config.mk``, left
  codetab with 1,296 router violations at its register-file pins
  (``make pnr-codetab``), which routes clean without it, so margins are
  set per run (perm and vnu_lane 15 ps, regs 5 ps). With that margin ``make pnr-NAME`` met timing in
  vnu_sortnet, intrinsic and vnu_lane (BC hold +15.7, +13.1 and +10.9 ps).
  The codetab run still moved its register files onto the track pattern, and
  the margin was not tried again with the M5 strip.
- The synthesized top part is proved unit by unit on a synthesis run made
  for the proof (``make equiv-part-bxb_top``), in which the units keep the
  ports of the RTL. That run is not judged on slack, and the flattened
  netlist of ``make synth`` is not the netlist proved. Its verdicts are given
  in section 3.3. The synthesis stages that guide the other proofs hold the
  whole top as one flat design, which the checker cannot use for a single
  unit, so every job of the top part runs without a guide. bxb_dma synthesized alone (``make synth-unit-bxb_dma``)
  and proved by hand with ``tools/equiv.sh`` against its own stages took
  17.5 s, where the same unit without a guide gave no answer. Two more
  attempts were made by hand with the scripts of the target. bxb_msgmem
  without the flat guide ran out of its 6 GB after 37 s. A proof-only run in
  which the five modules inside bxb_dma also kept their ports (with those
  inside bxb_codetab, bxb_intrinsic, bxb_sched, bxb_perm and bxb_enc,
  599,494 cells) proved bxb_dma and bxb_dma_arb, bxb_dma_split,
  bxb_dma_issue and bxb_dma_wr in under 4 s each, and bxb_dma_rd, which
  holds the macros of the read buffer, in 51.8 s at 0.6 GB, so bxb_dma
  closes once its modules are boxed. In the same run bxb_codetab_slot proved
  in 1.8 s, and bxb_codetab_enc had no answer after 600 s when the attempt
  was stopped for time. The other modules of bxb_codetab and those of
  bxb_sched were not run. Every routed netlist of the layout runs is proved.
- The elaboration check still flags reads whose index is wider than its
  array: the 12-entry check-table and ring-count arrays read by slot
  counters in ``bxb_cnp_ctl.sv``, ``bxb_cnp_lane.sv``, ``bxb_cnp_front.sv``
  and ``bxb_cnp_port.sv``, the ring arrays read by the steps' block
  addresses, the U ring of ``bxb_cnp_dec.sv``, whose window is clamped, and
  three set flags of ``bxb_enc.sv``. These indices are counters that wrap at
  the array size or clamped values, but not every one carries an assertion
  of its range. Synthesis warns on them, and the equivalence proofs take the
  RTL's value there as open, so they hold only while the tests and
  assertions keep those indices in range. The proofs also start from two
  cycles of reset and compare cells coarsely. The reads of this kind in
  ``bxb_cnp_dec.sv``, ``bxb_cnp_port.sv``, the code table
  (``bxb_codetab.sv``, ``bxb_codetab_enc.sv``), the offset tables of the
  register file (``bxb_regs.sv``, ``bxb_regs_check.sv``), the ``row_table``
  reads of ``bxb_sched_write.sv`` and ``bxb_sched_issue.sv``, the
  ``col_table`` read of ``bxb_sched_synd.sv``, the ``crc_after`` read of
  ``bxb_sched_out.sv`` and the ``rd_edge``, ``count_mem`` and ``written``
  reads of ``bxb_msgmem.sv`` now stay inside their arrays in every cycle.
  On 5bf757c the check also flags the reads of the 36-entry column table
  (``col_node_base``, ``col_edge_base`` and ``col_dv``) at the entered
  column of ``bxb_sched_soft.sv``. Between frames that column can hold 36
  to 63, but it is registered only where it lies inside the table for
  every valid code, which ``a_enter_col_range`` asserts (design review
  DR-SO-14).
- Mutant M52, drawn over the lines of the closure changes, survives its
  test. It stays a survivor rather than a waiver, because both waivers were
  taken when it was drawn. It looks equivalent, because every
  output ring and V ring of a step has exactly two readers at the default
  configuration, so the mutant only swaps the two progress pointers of a
  front end, and the room test ANDs them. Its proof (``make
  mutant-proof-M52``, one partition per step) proved 18 of 20 partitions in
  14 minutes, and the partition of the ring write ports was still in its
  first SAT step when the limit ended it. The target itself, with its
  30-minute limit, was not run on the reworked proof. ``make mutants``
  reports the row as known. M53 and M60, which survived with it, are proved
  equivalent under bounds that their tests check: M53 with the node mask
  read only on ready cycles (``check_need_mask`` of the scheduler
  testbench), and M60 with every bank given the decision enable of bank 0
  (``a_dec_en_uniform``), at a reduced size of 4 lanes, 64 symbols and 128
  edges, because the changed register reads only the write valid and the
  enables of banks 0 and 1.
- Mutant M75 (the count of an absent V1 set to all ones) survives the
  ``dec`` test and is reported as known beside M52. It looks equivalent,
  because the VNU lane reads the count of V1 only through ``use1``, which is
  low for an absent V1. ``make mutant-proof-M75`` closed in 23 min, but the
  same proof also passed (18 min) on a copy with the change of M07, the V2
  of a present list driven 0, which the ``dec`` test kills. The proof runs
  each partition from registers started undefined and accepts any mutant
  value where the product's bit is undefined. The request fields pass from
  ``bxb_perm`` to the beat window of the VNU lane through registers clocked
  by boxed clock gates, and in the product these stayed undefined in every
  step checked. A bounded check of the V2 partition of lane 0 found no
  difference in 8 steps from undefined registers and found one from
  registers at 0. The proof therefore cannot see a change of any request
  field, the count of M75 included, and its pass does not count for the
  row. No corrected setup was found or run.
- M49 is proved equivalent only under the bound that the window register of
  ``bxb_cnp_dec`` lies inside the U ring. The register is reset and loaded
  clamped, and the assertion ``a_window_in_ring`` checks the bound in
  simulation, but no formal proof covers it.
- The gate-level test of the whole block runs at 4 lanes on one seed of two
  tests (three frames of ``ref_ebn0`` and the nine jobs of ``minmax``), with
  zero delay and without message-trace comparison. The 16-lane netlist
  (about 9.2 million cells) was not simulated, because scaling the 4-lane
  run gives about 13 to 14 GB.
- Verilator 5.052 counts no ``if`` arm that ends in a ``return`` inside a
  function. Three such arms, in ``bxb_msgmem.sv`` and ``bxb_cnp_dec.sv``,
  are excluded from coverage with that reason, which drops their other arm
  as well. ``bxb_codetab_enc.sv`` (33 of 36 branches) and
  ``bxb_sched_out.sv`` (24 of 26) are one branch above the 90% limit.
- Synthesis defines ``SYNTHESIS``, so ``make elab`` passes a parameter check
  that stands inside ```ifndef SYNTHESIS``, and it only warns on an initial
  assertion. Every parameter check of the RTL now stands outside that block,
  and ``make elab-layout`` runs slang on the layout wrappers as well. A
  slang run on the top-level testbench list stops on
  ``dv/formal/bxb_regs_bind.sv``, which only the simulator reads.
- A CNP lane holds 62,450 flops, above 40,000. The input rings (192 entries
  each, set by the credit loop) and the state of the 18 elementary steps are
  most of it (microarchitecture, section 2.3.8).
- The CNP ring clock gates cover a row of 16 entries with a load enable per
  entry behind the gate. With one gate per entry the simulator failed
  internally twice and ``make test-dec_rate`` ran past its time limit.
- The VNU lane meets 2.5 ns only with synthesis aimed at 0.85 of the period.
  Registering its networks every four or three comparator levels did not
  meet without the aim (−240 and −304 ps), and the deeper pipeline would
  have broken the credit loop at nm 17 (design review DR-30).
- With six credits at nm 17 to 32 the credits never fill in the test codes
  of ``make test-dec_rate`` and ``make test-dec_rate_mm``, so the interval
  after an issue at full credits is not measured in the decoder. The CNP
  bound and the CNP unit test are the measure of the loop
  (microarchitecture, section 2.3.6). ``make test-dec_rate`` and
  ``make test-dec_rate_mm`` ran with ``RUN_TIMEOUT=3600`` on a machine at a
  load of about 30, where the first ``dec_rate`` run stopped at the 1,200 s
  limit after 18 of 22 frames, and ``top_fields`` took 23 min.
- Mutants M05 and M06 are waived, which takes both allowed waivers. M06 is
  equivalent by construction (every CNP lane reads the one last flag of
  bxb_cnp), but ``make mutant-proof-M06`` proves 185 of its 186 partitions,
  and the partition of the message memory, the permutation and the
  scheduler fails to allocate memory at a 7 GB limit. The M05 proof no
  longer closes in its 20 minutes since the code table gained its row RAM
  and slot units. The equivalence proofs run outside CI.
- ``make formal-ecn-bmc`` (16 steps, 8 cycles) took 215 to 511 s on a loaded
  machine against its 600 s time-out, and CI leaves it to
  ``make formal-ecn-prove`` (section 6.1). The proofs read the clock gate's
  latch-and-AND model, not the ASAP7 cell. ``p_progress`` covers checks
  whose operands are complete at start, and ``p_entry_pair`` and the step's
  induction invariants run only in the proof. The ring proofs are safety
  proofs: each completion is the oldest fetched job, once and in slot order,
  but that every job completes is not proved. A ring clear in them keeps the
  ring size.
- Left on the free-running clock: the DMA read FIFO (2,080 flops) and the
  job queue memory (1,384 flops) in the FIFO primitive, the fetch buffers of
  the register file (776 flops), and the scheduler's code tables. The
  code-table row RAM keeps one copy of the 384-bit write data per tile row
  (about 768 flops more than one shared copy).
- A code whose first parity column has three blocks of distinct shifts is
  not encodable, even when its first-parity circulant is invertible
  (interface specification, section 5.5).
- The offset table is swept at every field and nm with 500 paired frames per
  offset near FER 1e-2, which resolves a FER difference of about 1.3e-2
  only. Neighbouring offsets closer than that are not told apart, and the
  GF(16) entries vary from one nm to the next by more than the curve would
  suggest. The package header lists every point with its errors.
- At an iteration limit of one or two, the load of a 576-symbol code at nm
  32 (1,183 cycles in ``make load-rate``) is by count longer than the
  decode, so it is not hidden. Such limits were not measured.
- Verilator 5.052 keeps one past value for every generate copy of ``$rose``
  on a signal local to the loop, so the CNP lane's message check takes its
  rise from a register instead.
- The interrupt test does not take the edge at which a register write is
  performed from the interface specification (section 9.1). It learns it
  from the writes whose edge ``irq`` shows and places the other writes there
  (verification, section 2.1).
- A ``random`` run can exceed the 20-minute run limit of the make target on
  a heavily loaded machine (one run took 22 minutes after an internal
  restart of the simulator).
- ``random`` at seed 103, outside its seed list (``make prun-top_random-103
  TOP_SEEDS_random=103``), fails its closing check that jobs with iteration
  limits 1 and 32 were both decoded. The test drew its directed limit-1 frame
  for the symbol-output write error, and its other limit-1 jobs were aborted
  or drew a soft-output write error, so no limit-1 job decoded. No frame
  mismatched the model, and the run fails the same way on 1bfece2, before
  the latest timing changes.
- The register block writes one completion record at a time.
- An abort in the cycle in which its job changes place cannot be aimed from
  the ports for decode jobs (interface specification, section 9.5, gives
  that window). For encode jobs ``abort_enc`` places aborts on every cycle
  from the offer to the read, the take included, at a fixed memory latency.
- The credits do not cover the credit loop on every input. With six checks
  of 192-entry input rings (the second sizing, after five checks of 160),
  the hunt of the CNP unit test (``make prun-cnp_hunt-1``, verification
  section 4.6) exceeds the budget in 28 of its 32 cases: inputs whose lowest
  entries form a small subspace shared by the ports (the stall, head and
  back kinds) give loops up to 161 cycles against 126 at nm 17 and 230
  against 216 at nm 32, and such checks delay the next issue. A lone stall
  check at nm 17 to 20 already takes about 137 cycles, so more credits alone
  would need eight checks at nm 17. The duplicate-heavy inputs of the rate
  cases keep 8 or more cycles (``cnp_nm17``, worst loop 112 against 126).
  Both runs of the hunt are known failures and stay out of CI (the Verilator
  run takes about 36 minutes).
- The lane's ``in_base`` (the control's ``beat_base``) is read only by the
  lanes' assertions, so synthesis removes it.
- The idle-gap case of DR-50 runs in the CNP unit test and the decoder test
  aims an early stop at a held CNP output beat (DR-51), each in one frame or
  run per seed. The lag bound of DR-53 is proved for one step at GF(16) and
  nm 4 (``make formal-ecn-prove``), but the chaining of steps into the loop
  bound of microarchitecture section 2.3.6 is argued, not proved.
- The burst length of ``bxb_dma_split.sv`` is still cast with a literal
  width (``4'(run - 1'b1)``), because mutant M09 is written on that text.
  The width equals ``DMA_LEN_W`` of ``bxb_pkg``.
- The memory model never returns EXOKAY, so the DMA's handling of it was
  read, not simulated.
- The ``regs`` test compares the offset table with the same generated
  constant that the design loads, so only its placement and reset load are
  checked.
- A decode job with ``HARQ_OUT`` is taken only when its load half is not
  read out, so it waits for the end of a readout instead of trailing it
  (design review DR-SO-8). In ``top_sym_mix`` such a job was offered 573
  cycles before the readout of its half could end and began its load 1,581
  cycles after the offer.
- A job without ``SYM_OUT`` whose load trails the readout of a flagged job
  starts 576 cycles later than behind a job without the flag (reference
  code, K = 16, ``make test-top_sym_mix``).
- An abort of a flagged job between its stop and its soft pass gives
  ``ABORTED``, while an abort of an unflagged job after its stop is ignored
  (interface specification, section 9.5).
- The readout request of ``bxb_sched_sym`` reaches the read enables and
  addresses of the 32 intrinsic RAMs of ``bxb_msgmem`` without a register
  (design review DR-SO-12). The runs sched and msgmem each time their side
  of that early border, and the wire between them is timed only in
  synthesis.
- After an abort, a symbol held in the outer skid register of the intrinsic
  unit behind the trailing gate keeps the intrinsic unit busy, so the release
  of an aborted load can wait until the readout passes that symbol. The
  readout always progresses, so this delays and never hangs.
- ``col_dv``, ``col_node_base`` and ``col_edge_base`` of
  ``bxb_sched_table`` are not reset, and entries at or above nb stay
  unknown after reset. Every reader masks them with ``col < nb``.
- ``bxb_load`` has an input (``sym_index``) that only its assertions read,
  which synthesis removes.
- CI on two CPUs passed in 105 min 5 s on 29af7cb, above its limit of 100
  minutes, at the second attempt after the symbol output (section 6.5). Its
  six tests take about 18 minutes of job time, and the top-level runs of
  every test took about three times their time on 3e6edf4.
- In seed 3 of the ``random`` test no GF(256) job drew ``SYM_OUT`` with a
  matching record, and only the total of matching records is asserted.
  ``top_sym_out`` covers GF(256) in both modes.

9 Sign-off
==========

Release 1.0 is signed off again on the RTL, constraints, layout settings
and scripts of commit 2cfd8ee. The later commits pin the galois package of
CI and change documents only. The steps ran on the eight-core build machine
beside one another, so their wall times are those of a loaded machine.

.. list-table:: Sign-off of release 1.0
   :header-rows: 1
   :widths: 24 30 34 12

   * - Step
     - Command
     - Result
     - Wall time
   * - Synthesis of the three parts at 2.5 ns, ASAP7 slow corner
     - ``make synth`` on a clean clone of 2cfd8ee
     - PASS: +47.5 ps (top), +31.8 ps (VNU lane), +98.6 ps (CNP lane),
       section 1.2
     - 1,815 s, beside CI
   * - Synthesis of every unit alone
     - ``make synth-unit-NAME`` for the units changed since a81aaf4, on
       their branches before the merge; the others on a81aaf4
     - PASS: bxb_dma +110.9 ps, bxb_intrinsic +304.3 ps, bxb_codetab
       +180.2 ps, bxb_cnp +528.0 ps; every other unit +6.4 ps or more on
       a81aaf4, not run again, section 1.3
     - 
   * - Layout of the 46 runs at both corners, with the proof of each routed
       netlist
     - ``make pnr`` on the same clone, which stopped in its eleventh run
       when the disk filled, the other 36 runs with ``make -k -j3 pnr-NAME
       PNR_CORES=2 SYN_THREADS=2 EQUIV_THREADS=2 EQUIV_RSS_GB=4``, then
       ``make pnr-table``
     - PASS: 46 of 46 runs meet every bound of section 2.2, every net
       routed, no router DRC violation, 46 of 46 routed netlists proved,
       section 2.3
     - 57.0 min and 46.3 min, beside CI
   * - Gate-level test of the block, from X
     - ``make gls-top`` on the same clone
     - PASS: ``top_ref_ebn0`` (9,463 cycles) and ``top_minmax`` (12,912
       cycles) at 4 lanes, every control output known after reset,
       section 4
     - 949 s
   * - Gate-level test of the encoder, from X
     - ``make gls-enc``, and with ``GLS_ENC_NETLIST`` of the routed
       netlist of run enc, on the same clone
     - PASS: 87 codewords on the synthesized and on the routed netlist,
       14,104 cycles known, section 4
     - 16 s and 2 s
   * - CI on eight cores
     - ``.ci/run`` on a fresh clone of 75b4260, empty HOME
     - PASS: every check but the listed known failures; 99.1% of lines
       and 99.0% of branches, every cover point hit; four proofs; 57
       mutants killed, 5 proved equivalent, M52 and M75 survive as listed
     - 44 min 1 s, beside layout runs
   * - CI on two CPUs
     - ``.ci/run`` under ``taskset -c 0,1``
     - not run on this sign-off; 105 min 5 s on 29af7cb, above its 100
       minutes (section 6.5)
     - 

A layout run passes on the bounds of section 2.2, and the synthesis parts on
a netlist slack of zero or more. The proofs of the synthesized parts
(section 3.3) are outside the release. ``make equiv-part-bxb_top`` is the top
part of ``make equiv-synth``, and its jobs are among those of section 3.3.

The signed-off RTL holds every feature of the requirements' first list, the
min-max check-node mode and the symbol soft output, and ``VERSION`` reads
0x00010002. No data corruption or hang is known. The known issues of section
8 remain. The loop of the CNP credits can exceed its budget on inputs with
many duplicates (the hunt of the CNP unit test), which lowers the check rate
but loses no data, because the scheduler issues a check only against a free
credit.
