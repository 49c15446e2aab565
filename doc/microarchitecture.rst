=====================================
Bixbyite-NBLDPC Microarchitecture
=====================================

Bixbyite-NBLDPC is built from the units below, all on one clock with one
active-low asynchronous reset. Every size comes from the configuration struct
``bxb_pkg::cfg_t``; every interface between units is a packed struct of
``bxb_pkg`` passed as a type parameter. This document names those interfaces,
their timing and the pipelines behind them.

1 Units
=======

The units and their files are listed below.

.. table:: Units

   ==================  ==========================================================
   Unit                Role
   ==================  ==========================================================
   bxb_top             ports and unit connections
   bxb_regs            AXI4-Lite slave, rings, dispatch, reorder, interrupt
   bxb_codetab         per-code double-buffered code table, commit, busy bits
   bxb_dma             AXI4 master, bursts, read and write clients
   bxb_ratemat         LLR unpack, rate recovery, HARQ combining
   bxb_intrinsic       16-lane bubble search, writes the load half
   bxb_msgmem          edge, intrinsic, channel and decision memories
   bxb_perm            cyclic shifters, multiply and divide by h
   bxb_vnu             16 variable-node units
   bxb_cnp             16 check-node processors with decision units
   bxb_ecn             elementary step
   bxb_sched           layered schedule, hazards, syndrome, frame control
   bxb_enc             systematic encoder, first-parity solve
   ==================  ==========================================================

2 Decoder interfaces
====================

The decoder datapath moves messages as beats of 16 entries (``msg_beat_t``,
``cnp_beat_t``), one beat per lane per cycle, all lanes in lockstep. A message
of nm entries takes ceil(nm/16) consecutive beats, marked ``first`` and
``last``. The interfaces below are the ones that monitors observe.

.. table:: Decoder interfaces

   ==============  =====================  ===========================================================
   Interface       Payload (per lane)     Timing
   ==============  =====================  ===========================================================
   vnu_in          vnu_req_t              read path to VNU, no backpressure
   vnu_out         msg_beat_t             U in the variable domain, count nm, fixed VNU latency
   cnp_in          msg_beat_t             U after multiply by h, a check is dc messages in port order
   cnp_out         cnp_beat_t             V and decision in the check domain, valid/ready
   wr_msg          cnp_beat_t             V and decision after divide by h, rotated into bank order
   load            load_beat_t            intrinsic lists and channel records into the load half
   ==============  =====================  ===========================================================

The monitored interfaces are the ports below, inside the decoder core
instance ``u_dec`` of ``bxb_top``.

.. table:: Monitor points

   ==============  ===============================================================================
   Interface       Signals
   ==============  ===============================================================================
   frame start     ``u_path.u_sched.u_frame.job_valid``, ``job_ready``, ``job``
   vnu_out         ``u_vnu.out_valid``, ``u_vnu.out_msg``
   wr_msg          ``u_path.u_perm.div_out_valid``, ``div_out_msg``, ``div_out_tag.port``
   ==============  ===============================================================================

2.1 VNU
-------

``bxb_vnu`` takes one ``vnu_req_t`` per lane and cycle while ``in_valid`` is
high and returns U on ``out_valid`` a fixed number of cycles later
(``bxb_pkg::VNU_LATENCY``) for every field, nm and column weight. A tag of
type ``tag_t`` travels with every beat. It accepts a message every ceil(nm/16)
cycles and has no backpressure.

``bxb_vnu`` contains only instances and wiring. Its modules are listed below.

.. table:: VNU modules

   ================  ===========  ================================================
   Module            Instances    Contents
   ================  ===========  ================================================
   bxb_vnu_lane      16           candidates, merge and union networks, output
   bxb_vnu_sortnet   2 per lane   odd-even merge sort of 64 keys
   bxb_vnu_tags      1            valid line and gated tag banks
   ================  ===========  ================================================

Each lane forms the candidates of V1 against V2, sorts them in a merge
network, keeps the nm smallest, forms the union of that list with the
intrinsic list and selects the nm smallest in a union network. Both networks
are odd-even merge sorts of 64 keys (``bxb_vnu_sortnet``). A key holds the
value above the symbol, 14 bits in the merge and 17 in the union. An empty
slot is all ones, a value that no candidate reaches (at most 62 in the merge
and 310 in the union), so the keys carry no valid bit. The stages of a lane
are listed below for nm_max = 32.

.. table:: VNU lane stages

   =====  ====================  ==================================================
   Cycle  Register              Logic before it
   =====  ====================  ==================================================
   1      beat window           first beat waits for the second
   2      merge level 1         gamma, merge candidates, levels 0 and 1
   3      merge level 6         levels 2 to 6
   4      merge level 11        levels 7 to 11
   5      merged list           levels 12 to 14, keep step
   6      union level 1         channel metric, union candidates, levels 0 and 1
   7      union level 6         levels 2 to 6
   8      union level 11        levels 7 to 11
   9      union level 16        levels 12 to 14, selection (15), level 16
   10     output beat           levels 17 to 20, renormalization
   =====  ====================  ==================================================

Every data bank of the lane (beat window, keys and side data of a network
stage, merged list, output beat and tail) is clocked through its own
``bxb_clk_gate``, enabled by the valid that enters the bank. The valid bits
and the local copy of the mode stay on the free clock with their reset. Data
outside a valid beat therefore holds its last value, and ``out_msg`` is
defined only with ``out_valid``. The tag line (``bxb_vnu_tags``) has one gate
per stage in the same way.

Each lane works from its registered copy of the mode (``mode_q``), so the
mode must hold from the cycle before the first beat of a frame until its last
output beat. The assertion ``a_mode_stable`` in ``bxb_vnu`` checks every
field of ``mode_t``, ``minmax`` included. Gamma of V1 and V2 (algorithm
section 4) is formed in the first cycle of the merge as the last LDR of the
message plus an addend, saturated at 31. The registered ``minmax`` selects
the addend, max(0, Lq(q - c) - offset) in EMS mode and the offset in min-max
mode, in parallel with the read of the last LDR through the count. A full
message gives 31 and an absent one 0 in both modes.

The synthesis results of one lane at the ASAP7 slow corner against the
2.5 ns clock (``make synth-part-bxb_vnu_lane``) are listed below.

.. table:: Synthesis of one VNU lane

   ===================================  ==============
   Figure                               Value
   ===================================  ==============
   Cells                                119,121
   Flops                                9,242
   Area                                 14,507.5 µm²
   Worst setup slack, netlist           +45.3 ps
   Worst setup slack, layout estimate   +1.5 ps
   ===================================  ==============

The worst netlist paths run from the V1 entries of the beat input through
the merge candidates to merge level 1. The latest path of the layout
estimate runs from union level 16 to the output tail. Note that the netlist
slack of the lane is sensitive to unrelated changes. Two builds of the same
target that differed only in an unused mode bit gave +77.8 ps and -9.6 ps,
with their worst paths in the union network and the output stage.

2.2 CNP
-------

``bxb_cnp`` holds 16 CNP lanes. A check enters as dc messages in port order,
each message in consecutive beats and the whole check in consecutive cycles,
with ``check_ctl_t`` and a tag. The scheduler starts a check only when the
credits of section 2.3.4 allow it. A credit returns (``credit``, one cycle
pulse) when the last output beat of a check has left. Outputs leave with
valid/ready, all lanes aligned, checks in input order, the ports of one check
in any order and the beats of one port consecutive.

Every input beat is registered once before the lanes write it. The control
registers the beat record (valid, slot, port, beat index and both bases),
and the beat leaf of each lane (``bxb_cnp_beat``) registers the flags, count
and entries of its beat, so the row enables of the U rings come from
registers and not from the base adder. The check table, the clear of the
ring counts and the clear of the ready words stay in the arrival cycle, one
cycle ahead of the first write. The control moves its input slot on after the
last beat of port dc - 1, which it finds by comparing the port of the beat
with dc - 1 (``in_last_port``), so ``check_ctl_t`` carries the port and dc
only. A check of dc 8 ends at port 7.

``bxb_cnp`` and ``bxb_cnp_lane`` contain only instances and wiring. The
modules of the CNP are listed below.

.. table:: CNP modules

   =============  ============  ======================================================
   Module         Instances     Contents
   =============  ============  ======================================================
   bxb_cnp_ctl    1             check table, block allocation, beat record, output
                                order, select and output registers (port, tag,
                                first, last) and credit
   bxb_cnp_lane   16            rings, steps and decision units of one lane
   bxb_cnp_ring   26 per lane   ring of one message (section 2.3)
   bxb_ecn        18 per lane   elementary step
   bxb_cnp_front  18 per lane   front end of one step: look-ahead of the next check
                                and its room test, operand block addresses and ring
                                choice, ring reads, fill state, progress pointer
                                and the write addresses of the step's output
   bxb_cnp_port   8 per lane    output stage of one port
   bxb_cnp_dec    1 per port    decision unit of the port
   bxb_cnp_beat   1 per lane    decode of the input beat into the U rings and the
                                lane's output register
   =============  ============  ======================================================

Each front end receives only the entries of its operand rings up to their
depth, and the input ring U_{k+1} that replaces A or B at dc = k + 1 in
full, so the read multiplexers of a front end built alone have the size
that they have in the lane. The block arithmetic that the front ends and
the lane's assertions share (block address, block end and the space test
of section 2.3.2) lies in ``bxb_cnp_pkg``.

2.3 CNP rings
-------------

Each lane computes the forward-backward recursion of the algorithm with one
elementary step per ECN of dc = 8, which is 18 steps, and one decision unit
per port. Every message of a check is held in a ring, a flop array addressed
by entry. A message takes a block of entries at a base pointer, and every
reader of the ring gives its entries back by moving its own progress pointer
past the block. The lane has 26 rings, listed below with their writers,
their readers, their depth and the worst occupancy measured on them
(section 2.3.7).

.. table:: Rings of one lane

   ============  ================  =====================================  =====  ==========
   Ring          Writer            Readers                                Depth  Worst seen
   ============  ================  =====================================  =====  ==========
   U_1           input             f_2, v_2, decision 0                   192    128
   U_2 .. U_7    input             f_k, b_k, decision k-1, (1)            192    128
   U_8           input             b_7, v_7, decision 7                   192    96
   F_2           f_2               f_3, v_3                               128    128
   F_3           f_3               f_4, v_4                               128    96
   F_4 .. F_6    f_k               f_{k+1}, v_{k+1}                       64     64
   F_7           f_7               decision 7, output                     128    128
   B_2           b_2               decision 0, output                     64     64
   B_3 .. B_6    b_k               b_{k-1}, v_{k-1}                       64     64
   B_7           b_7               b_6, v_6                               128    96
   V_2, V_3      v_k (2)           decision k-1, output                   64     64
   V_4 .. V_7    v_k (2)           decision k-1, output                   128    128
   ============  ================  =====================================  =====  ==========

(1) When dc = k + 1 the ring U_{k+1} is also read by b_k (as its A) and v_k
(as its B), because B_dc = U_dc. (2) For a check with dc = k the step
f_{k-1} writes its output into V_k as well as into F_{k-1}, because
V_dc = F_{dc-1}. The ring then has two writers, each on its own checks.

2.3.1 Blocks and pointers
~~~~~~~~~~~~~~~~~~~~~~~~~

A check of nm entries takes a block of A(nm) entries in every ring, where
A(nm) is the next power of two at or above nm (4, 8, 16 or 32). Blocks are
placed by one 9-bit base counter per CNP. On arrival a check gets the base
B = the counter rounded up to a multiple of A(nm), the counter becomes
B + A(nm), and B is stored in the check table beside dc, mode and tag. A ring
of depth D = 64 or 128 holds entry i of the block at physical entry
(B mod D) OR i. The input rings have a depth of ``bxb_pkg::CNP_ENTRIES``
(192), which is not a power of two, so they keep their own base U, counted
modulo 192 and rounded up the same way, and stored beside B. Both counters
advance by the same amounts and agree modulo 32, so they add the same
padding. Because every depth is a multiple of 32 and every base is a
multiple of A(nm) > i, the OR never carries, and no adder sits between a read
index and its array. A check that a step skips (dc too small) still owns its
block in the ring of that step, but the block is not written.

Each reader keeps a 9-bit progress pointer. It is the base of the check that
the reader is working on while it is busy, and the end B + A(nm) of the last
check that it took otherwise. A step takes a check at its start or its skip,
a decision unit likewise. The output stage uses the base of the oldest check
in the table, or the counter when the table is empty. Readers take checks in
order, so every entry below the progress pointer of every reader of a ring is
free.

2.3.2 Writes over live entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step starts check c only when, for every reader r of its output ring,
B(c) + A(nm(c)) - P(r) <= D, with the difference taken as a signed 9-bit
value and a negative difference counted as zero (a reader may have passed
checks that the writer has not reached). A forward step f_k of a check with
dc = k + 1 applies the same test to the readers of V_{k+1}, with the depth
of V_{k+1}. The progress
pointers are registers and only grow, so the test can only be late, never
early. For that reason the test is also made one cycle ahead (section
2.3.3) without loss of safety. Every entry that the step writes for c then lies less than D entries
above the progress pointer of every reader, so it cannot be an entry that a
reader still needs. The input rings have no such test, because the input
cannot wait. Their space is guaranteed by the credits of section 2.3.4. The
output pointer, which is at or below the progress pointer of every reader,
is asserted on arrival to lie at most 192 entries below the end of the new
block. Each ring asserts that every write lies less than D entries above the
pointer of each of its readers.

The test cannot deadlock. The oldest check in flight has every reader of
every ring past all earlier checks, because a check leaves only when all its
steps and decision units are done with it. For that check the test reduces to
A(nm) plus the padding of section 2.3.5, at most 60 entries, which fits every
depth.

A reader is counted only on the rings it can read. The output stage and the
decision units read the V rings, B_2 and F_7 only. For that reason f_{dc-1}
writes V_dc as a second writer rather than letting the output stage read
F_{dc-1}. The output pointer trails every check in flight and would
otherwise hold the F rings for all of them, which in the stall case cuts the
rate to one check every 51 cycles.

2.3.3 Operand selection
~~~~~~~~~~~~~~~~~~~~~~~

Each ring keeps LDRs and symbols in separate arrays. The extraction loop of a
step reads only LDRs (rows r, r + 1 and r + 2 of A, columns c, c + 1 and
c + 2 of B), and the symbols of the extracted pair are read beside it for the
pair register, outside the loop. At its start a step registers the block
address of both operands and the ring choice for dc < 8, so the read index is
the OR of two registers and the read is a single D-way multiplexer of 5-bit
values behind a 2:1 ring choice. The fill state (count and done) of both
operands is registered from the next state of the rings as before.

The table entry of the next check of a step is looked up one cycle ahead and
registered: arrival, dc above the step index, nm, ring choice, both operand
block addresses, block end and the space test of section 2.3.2. The copy is
valid only when the step took no check in the cycle of the lookup, so its
next-slot pointer is unchanged, and the check had arrived by then. The start
decision then reads registers only and not the check table. A step can
therefore take a check at most every second cycle, which leaves the rate
untouched because a check lasts at least nm + 4 = 8 cycles. The latencies of
section 2.3.6 did not change.

Each ring keeps the count and a done flag of every check in the table
(``bxb_pkg::CNP_CHECKS`` of them), cleared on arrival. The decision unit
reads V one entry per cycle and compares it with the U block. A block of at
most 32 entries starts at a multiple of its size, so it lies inside one
aligned window of 32 entries of the U ring. The window number and a mask of
the block inside it are registered once U is complete, so reads of V start
one cycle after U is complete, and every compare works on the 32 entries of
the window behind a 6:1 multiplexer. The minimum over the unmatched U
entries is reduced in three registered steps (four groups of 8 entries, the
4 group results with gamma of V, the final compare), which adds one cycle to
the decision. Symbols inside a block are distinct, so no two candidates tie.

The output stage of a port (``bxb_cnp_port``) reads a beat of the V ring as
one row of 16 entries, chosen by the block base and the beat, and shifts
the row by the offset of the block inside it in steps of four entries, the
smallest block. The block base is ``out_base``, a register of the control,
so the row read does not wait for the 12-way multiplexer of the check
table. The slot selects only the count of the message and the decision.
Entries past the count are set to zero in every port before the port is
chosen. The lane registers the chosen beat (count, entries and decision)
when ``out_load`` is high. That register is part of the output register of
``bxb_cnp``, whose port, tag, ``first`` and ``last`` are held in
``bxb_cnp_ctl``. No lane output depends on ``out_slot``, ``out_port``,
``out_beat`` or ``out_base`` without a register between.

Each lane reports the decision state of every port and slot (``out_ready``,
one word of ports per slot). The control registers the AND of these words
over the lanes for every slot, and chooses the next beat from the registered
words one cycle ahead into its select registers, which drive the beat read
of every lane. Beside the slot they take the low 8 bits of the base B of
its check (``sel_base``). A check arrives only into a slot that holds none,
and the slot in the select registers holds its check until the last beat
is loaded, so the copy equals the table entry while the select registers
hold a beat (assertion ``a_select_base``). ``out_load`` is the valid of the
select registers while the output register is empty or leaving. No path
therefore runs from one lane through the control into another lane in one
cycle. The one path from the CNP ports to the lanes' output clock gates is
``out_ready`` through one AND gate, which the decoder drives from a flop
(``zero_wait``). A port is eligible two cycles after its ready flops rise,
and a beat is loaded in every cycle in which the output is not stalled,
across ports and checks.

A lane clears its ready word of a slot one cycle after the check arrives,
and the slot counts as present from that cycle. For that reason the control
clears its registered word of the slot in the arrival cycle, so the ports of
the previous check in the slot are never chosen again. The output pointer
(``out_progress``) is the base of the check in the select registers while
they hold a beat, and the base of the oldest check not yet chosen
otherwise, so a writer never enters a V block whose beat is still to be
read. The registers of the input and output paths are listed below.

.. table:: Registers of the CNP control

   ====================  =========================================================
   Register              Contents
   ====================  =========================================================
   ``beat_valid``        input beat of the last cycle, written by the lanes now
   ``beat_slot``         its check slot
   ``beat_port``         its port
   ``lane_beat``         its beat index in each lane
   ``beat_base``         common base B of the check at input, loaded on arrival
   ``beat_ubase``        U base of the check at input, loaded on arrival
   ``ready_all``         AND over the lanes of the ready word, one per slot
   ``order_slot``        oldest check with ports not yet chosen, and its lap
   ``pending``           ports of that check not yet chosen
   ``cur_port``          port whose beats are being chosen, and its next beat
   ``sel_valid``         select registers hold a beat for the output register
   ``sel_slot``          slot, port and beat of that beat, read by every lane
   ``sel_base``          low 8 bits of the base B of that check, read by the ports
   ``sel_check_last``    that beat ends its check
   ====================  =========================================================

2.3.4 Credits
~~~~~~~~~~~~~

The scheduler holds two credits for the CNP: ``bxb_pkg::CNP_CHECKS`` (12)
check-table entries and ``bxb_pkg::CNP_ENTRIES`` (192) input-ring entries. It
issues a check only with one table entry and A(nm) ring entries in hand, and
takes both. The ``credit`` pulse of a check returns one table entry and A(nm)
ring entries. The nm of a frame is fixed and a frame starts only when the
decoder has drained, so every check in flight has the same A(nm), and the
blocks of the checks in flight never span more than 192 entries. The checks
in flight are therefore limited by the table up to nm 16 and by the rings
above, as listed below.

.. table:: Checks in flight

   =========  ====  ==========================
   nm         A     Checks in flight at most
   =========  ====  ==========================
   4 .. 8     4, 8  12
   9 .. 16    16    12
   17 .. 32   32    6
   =========  ====  ==========================

The depth of the input rings is set by the credit loop of section 2.3.6 and
not by their occupancy. A sixth block of 32 entries costs 3,328 flops per
lane (8 rings of 32 entries of 13 bits) and 16 row clock gates. The other way
to cover the loop, a ring credit returned when the last reader of a U block
has passed it, would keep 160 entries, but the last readers are the decision
units, which pass the block only about 8 cycles before the check credit
returns at nm 17 and dc 8. Under the bound of section 2.3.6 that loop
comes to about 105 cycles, the whole budget of five checks at 160 entries,
and it needs a second credit port on ``bxb_cnp`` and a second counter in the
scheduler. The rings therefore hold 192 entries.

2.3.5 Change of nm between checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a check of a larger block follows a smaller one, its base is rounded up
and the entries between the two blocks are padding. Padding belongs to no
check, is never read and is freed when every reader passes the later check.
The steps account for it through the progress test. A writer may wait a
little longer after a change, and the rate of that check may slip, but no
entry is lost or overwritten. The scheduler never changes nm with a check in
flight. A source that does (the CNP testbench) must count the padding as
well: it issues a check only when the span from the base of the oldest check
in flight to the end of the new block is at most 192 entries.

2.3.6 Rate at dc = 8
~~~~~~~~~~~~~~~~~~~~

A step spends at most nm + 4 cycles on a check, because it starts the next
check in the cycle that ends the last one and its late stop costs at most the
one extraction that is already counted. It waits only for entries that its
upstream has not yet produced, or for ring space. In steady state the input
delivers one check every nm + 4 cycles, every step takes one check per nm + 4
cycles on average, and a step that falls behind its upstream runs from
entries already present and stops waiting. The lag between a writer and its
slowest reader is then a fixed number of checks, which its ring must hold.
The depths were chosen by measurement: every ring whose worst occupancy on
the previous storage was above 64 has 128 entries, and the others 64. With
these depths the issue-to-credit latency of every rate case is within three
cycles of a build with every ring at 128 (measured with V_dc still read from
F_{dc-1}), so space waits moved the exit of a check by at most three cycles
in those cases.

The credit loop runs from the issue of a check to the return of its credit.
The scheduler's read pipeline, the VNU and the multiply take 21 cycles of it
ahead of the CNP, and the CNP latency, from the first input beat to the
credit, takes the rest. The loop budget is the checks in flight of section
2.3.4 times nm + 4, and the credits cover the loop when the loop is within
it.

The CNP latency follows from the constants of the RTL listed below. Cycle 0
carries the first input beat of the check, and B = ceil(nm/16) is the number
of beats of a message.

.. table:: Constants of the CNP latency

   ===================================  ======  ===============================================
   Constant                             Cycles  Source
   ===================================  ======  ===============================================
   input beat to ring count             2       beat record, then ring write (``bxb_cnp_ctl``)
   start to first extraction            1       registered look-ahead, one start in two cycles
   rows and columns read ahead          2       extraction j reads row and column j + 2
   extraction to reader                 2       pair register and filter, ring write
   duplicates before an entry           d       at most 4 in a message of nm entries
   extractions per check                nm + 4  one per cycle while no operand waits
   last extraction to ready word        8       V counted (2), last read and handoff (2),
                                                three minimum stages and ready flop (4)
   ready word to first select           2       ``ready_all``, select registers
   last select to credit                2       output register and handshake, ``credit``
   ===================================  ======  ===============================================

A step fed by the input message of port m (0 to dc - 1) starts when the first
beat of its later operand is counted, and makes its extraction j by cycle
m·B + 3 + j. A step fed by another step waits only for entries that its
upstream has not yet made. If the upstream makes its extraction j by cycle
G + j, it makes entry j + 2 by its extraction j + 2 + d, and the step counts
that entry two cycles later. The step therefore makes its extraction j by
cycle G + 4 + d + j. Its lag behind the upstream is 4 + d cycles, 8 for a
message that holds nm entries, whatever nm is. The entries past the end of a
shorter message are settled only when it completes, which the same d covers,
because a message of c < nm entries has at most nm + 4 - c duplicates. A
step never waits for its previous check, because every check ends within
nm + 4 extractions of its own bound and the checks arrive nm + 4 cycles
apart.

The longest chain starts at the last input, U_dc, and runs from b_{dc-1}
through dc - 3 lags to b_2, and v_2 ends at the same time. Ports 0 and 1
(V_1 = B_2 and V_2) are therefore ready last, and the other ports early
enough that the output ends with the 2·B beats of ports 0 and 1. With d = 4
on every link and no wait for ring space, the CNP latency is at most

   L = (dc + 1)·B + 8·(dc - 3) + nm + 17

in both modes, because the mode changes values and not the timing of a
step. Every duplicate beyond four that a step of the chain makes before an
entry its reader needs, and every cycle that a step of the chain waits for
ring space, adds at most one cycle. The bound and the budget at dc = 8 are
listed below. Within one block size the margin grows with nm, and each port
fewer lowers L by B + 8, so the rows cover every nm from 4 to 32 and every
dc from 4 to 8.

.. table:: Bound of the credit loop at dc = 8

   ====  ==  ======  ======  =========  =============  ======
   nm    B   Checks  Budget  Bound (L)  Loop (L + 21)  Margin
   ====  ==  ======  ======  =========  =============  ======
   4     1   12      96      70         91             5
   5     1   12      108     71         92             16
   8     1   12      144     74         95             49
   9     1   12      156     75         96             60
   12    1   12      192     78         99             93
   16    1   12      240     82         103            137
   17    2   6       126     92         113            13
   20    2   6       144     95         116            28
   24    2   6       168     99         120            48
   32    2   6       216     107        128            88
   ====  ==  ======  ======  =========  =============  ======

The margin is the number of duplicates beyond four per link, summed over the
five links of the chain, and of space-wait cycles that the credits absorb.
It is smallest at nm 4 (5 cycles) and at nm 17 (13 cycles). The bound does
not hold for every input. A step can make up to nm + 3 duplicates, so one
link can lag by nm + 7 cycles, and six links of 21 cycles at nm 17 already
take the whole budget (design review DR-53). Inputs with more than four
duplicates per message, such as symbols from a small subspace or nm close to
q, are therefore covered by measurement.

The CNP unit test (``make test-cnp``) measures the latency of every check in
its rate cases, which issue one check every nm + 4 cycles with
duplicate-heavy inputs, and fails a case whose worst loop exceeds its
budget. The worst latencies over seeds 1 and 2 in the simulator and seeds 2
and 3 in Verilator are listed below against the bound, with the loop and margin of
the worse mode. Each stall row takes the stall input of its own mode.

.. table:: Credit loop measured by the CNP unit test

   ======================  =======  =======  =======  ======  ======  ======
   Case                    Bound    EMS      Min-max  Loop    Budget  Margin
   ======================  =======  =======  =======  ======  ======  ======
   stall, nm 32            107      148      138      169     216     47
   GF(64), nm 32           107      124      135      156     216     60
   GF(64), nm 24           99       103      106      127     168     41
   GF(64), nm 20           95       87       86       108     144     36
   GF(64), nm 17           92       85       85       106     126     20
   GF(256), nm 32          107      109      103      130     216     86
   GF(256), nm 24          99       89       86       110     168     58
   GF(256), nm 20          95       85       83       106     144     38
   GF(256), nm 17          92       79       79       100     126     26
   GF(16), nm 16, plain    82       102      101      123     240     117
   GF(16), nm 12           78       82       85       106     192     86
   GF(64), nm 12           78       70       65       91      192     101
   GF(256), nm 12          78       62       63       84      192     108
   nm 4, every field       70       51       51       72      96      24
   dc 4, nm 32             67       66       66       87      216     129
   dc 4, nm 4              34       29       29       50      96      46
   dc 5, nm 32             77       78       77       99      216     117
   dc 5, nm 4              43       34       34       55      96      41
   dc 6, nm 32             87       85       83       106     216     110
   dc 6, nm 4              52       40       39       61      96      35
   dc 7, nm 32             97       93       92       114     216     102
   dc 7, nm 4              61       44       44       65      96      31
   ======================  =======  =======  =======  ======  ======  ======

A min-max case measures 20 checks after the warm-up instead of 50, except
at nm 17, which measures 50 as in EMS mode. Every case keeps a margin, the
smallest 20 cycles at GF(64) and nm 17. A case above the bound had more than
four duplicates before a needed entry on some link of its chain, or a wait
for ring space. These are the stall inputs, GF(64) at nm 24 and 32, GF(16)
at nm 12 and 16, and GF(256) at nm 32 (dc 8 and dc 5).

``make prun-cnp_nm17-1`` repeats the GF(64), dc 8, nm 17 case 24 times in
each mode, 50 checks each, 2,976 checks in all. Its worst latencies are 91
cycles in EMS mode and 87 in min-max mode, a loop of 112 against 126, so 14
cycles of margin remain. The same run on 160 entries and the unregistered
control reached 88 and 84 (loops of 109 and 105 against 105), and the three
cycles of the registered paths account for the difference.

The credits do not cover the loop on every input. The hunt of the CNP unit
test (``make prun-cnp_hunt-1``, verification section 4.6) issues 7,168
checks at nm 17 to 20, 24 and 32 with the credits full, and 28 of its 32
cases exceed their budget. Inputs whose lowest entries form a small
subspace shared by the ports (its stall, head and back kinds) make far more
than four duplicates per link, and a lone stall check at nm 17 to 20 already
takes about 137 cycles. Its loops reach 161 cycles against 126 at nm 17 and
230 against 216 at nm 32, and such checks delay the next issue, so the CNP
accepts a check every nm + 4 cycles on those inputs only while the credits
are not full. Covering them by credits alone would take eight checks of 32
entries at nm 17. The input kinds of the rate cases stay within the budget
in every case of the hunt.

At the scheduler the rate is measured by ``make test-dec_rate``, which runs
the decoder core on the three rate codes of the test cases (dc = 8 in every
row) and on the four full-credit codes (dc = 7 and 6, Z = 16), and compares
every message with the model. The interval between checks
at the CNP input is counted after the first 12 checks of each frame, and only
where no layer hazard held the group. The measured figures are listed below
in cycles.

.. table:: Rate at the scheduler, dc = 8

   ====  ======  ========  ===============  ===============  ===============  ======
   nm    nm + 4  Interval  Issue to credit  Issue to credit  Issue to credit  Budget
                           GF(16)           GF(64)           GF(256)
   ====  ======  ========  ===============  ===============  ===============  ======
   4     8       8         69               66               65               96
   12    16      16        95               84               78               192
   17    21      21                         94               90               126
   20    24      24                         101              102              144
   24    28      28                         114              101              168
   32    36      36                         122              111              216
   ====  ======  ========  ===============  ===============  ===============  ======

The issue is taken from the scheduler's issue pulse. Each case of dc = 8
counts 63 intervals, and every one of them is exactly nm + 4 at the scheduler and at
the CNP input in every field. The first beat of a check reaches the CNP input
18 cycles after its issue in every case. A layer hazard held 21 groups of each
frame, two in every iteration, and the credits held none. The longest run of
issues at nm + 4 is four checks, and at most four checks were in flight
(three in GF(256) at nm 32). The testbench fails a frame with an issue
interval other than nm + 4 where no hazard held the group, with more checks in
flight than credits, or with an issue-to-credit time above its budget.

At dc = 8 the credits cannot fill. A check of row weight dc reads 16·dc
distinct nodes, so six consecutive checks of dc = 8 make 768 node reads,
more than the 576 nodes of the largest code, and a layer hazard holds the
later of two checks that share a node until the node is written. Twelve
checks in flight at nm 4 to 16 would need 768 distinct node reads even at
the smallest row weight of 4.

At nm 17 to 32 and a smaller row weight five or six checks can read
distinct nodes, because the checks of one layer never share a node and neither do
consecutive layers on disjoint block columns. The full-credit codes have
Z = 16, so a layer is one check, with runs of five layers of dc = 7 or six
layers of dc = 6 on disjoint block columns. They run at nm 17 and 32 with
87 and 110 counted intervals per frame, and the figures are listed below in
cycles.

.. table:: Rate at the scheduler, full-credit codes

   ====  =======  ==  ===========  =========  ========  ===============  ======
   nm    Field    dc  Checks on    Checks in  Interval  Issue to credit  Budget
                      distinct     flight
                      nodes
   ====  =======  ==  ===========  =========  ========  ===============  ======
   17    GF(64)   7   5            5          21        92               126
   17    GF(256)  7   5            4          21        83               126
   17    GF(64)   6   6            4          21        83               126
   17    GF(256)  6   6            4          21        81               126
   32    GF(64)   7   5            4          36        116              216
   32    GF(256)  7   5            3          36        105              216
   32    GF(64)   6   6            3          36        110              216
   32    GF(256)  6   6            3          36        101              216
   ====  =======  ==  ===========  =========  ========  ===============  ======

Every counted interval was exactly nm + 4. With six credits, the credits
fill only when the check that leads a run of six checks on distinct nodes
takes more than five intervals from issue to credit (105 cycles at nm 17).
Only the dc = 6 codes hold such runs, and none of their leading checks took
that long, so the credits never filled and no issue waited for one. At most
five checks were in flight, in the GF(64) frame at nm 17 and dc = 7, with 92
cycles from issue to credit against 126. The loop at full credits is
therefore not reached in the decoder at any nm, and the bound and the CNP
unit test above remain its measure.

``make test-dec_rate_mm`` decodes the same frames as min-max jobs, with the
reset offsets of the min-max bank (``OFFSET_MM_RESET``), and compares every
message with the model's min-max decoder. All 562,176 lane messages matched.
Its figures at dc = 8 are listed below in cycles.

.. table:: Rate at the scheduler, dc = 8, min-max mode

   ====  ======  ========  ===============  ===============  ===============  ======
   nm    nm + 4  Interval  Issue to credit  Issue to credit  Issue to credit  Budget
                           GF(16)           GF(64)           GF(256)
   ====  ======  ========  ===============  ===============  ===============  ======
   4     8       8         69               66               65               96
   12    16      16        100              89               79               192
   17    21      21                         100              92               126
   20    24      24                         112              99               144
   24    28      28                         117              106              168
   32    36      36                         143              127              216
   ====  ======  ========  ===============  ===============  ===============  ======

Every counted interval is exactly nm + 4 at the scheduler and at the CNP
input, with the same 63 intervals, issue offset and hazards as in EMS mode.
The issue-to-credit time is longer than in EMS mode in most cases, by up to
21 cycles at GF(64) and nm 32, and stays within every budget. Every
issue-to-credit time of both modes is 3 cycles above that of the 160-entry
build without the registered control paths, the cycles that those paths
add. The
full-credit codes gave the figures below.

.. table:: Rate at the scheduler, full-credit codes, min-max mode

   ====  =======  ==  =========  ========  ===============  ======
   nm    Field    dc  Checks in  Interval  Issue to credit  Budget
                      flight
   ====  =======  ==  =========  ========  ===============  ======
   17    GF(64)   7   5          21        97               126
   17    GF(256)  7   4          21        88               126
   17    GF(64)   6   4          21        84               126
   17    GF(256)  6   5          21        92               126
   32    GF(64)   7   4          36        132              216
   32    GF(256)  7   3          36        112              216
   32    GF(64)   6   4          36        122              216
   32    GF(256)  6   3          36        109              216
   ====  =======  ==  =========  ========  ===============  ======

Every counted interval was exactly nm + 4, and the credits never filled.
The GF(256) frame at dc = 6 and nm 17, whose five credits filled once in the
160-entry build while its next check waited on a layer hazard, now holds at
most five checks in flight against six credits, and every frame of ``make
test-dec_rate_mm`` passes.

2.3.7 Lifetimes
~~~~~~~~~~~~~~~

The occupancy of a ring is the span from the progress pointer of its slowest
reader to the end of the newest block its writer has taken. It was measured
on this storage by the CNP unit test at dc = 8 with duplicate-heavy GF(256)
and GF(64) inputs at nm 4, 12, 17, 20, 24 and 32, duplicate-heavy GF(16)
inputs at nm 4 and 12, plain GF(16) inputs at nm 16 and the stall case, each
over 62 checks issued every nm + 4 cycles (32 in min-max mode, except at
nm 17). The worst cases over the four seeds of ``make test-cnp`` above and
over ``make prun-cnp_nm17-1`` are listed below in entries, and the lifetime in
cycles (last column, for U_1) is the occupancy divided by A(nm) times
nm + 4. Each lane keeps the occupancy of every ring beside its assertions,
where ``a_ring_occupancy`` holds it within the depth, and the testbench
prints the worst of every ring for each rate case. A block that a step skips
is never written and does not count.

.. table:: Worst occupancy in entries

   ================  =====  =====  =====  =====  =====  =====  =====  ==========
   Case              U_1    U_8    F_2    F_3    F_7    B_7    V_7    U_1 cycles
   ================  =====  =====  =====  =====  =====  =====  =====  ==========
   stall, nm 32      128    96     128    96     96     96     96     144
   GF(64), nm 32     128    96     96     96     96     96     96     144
   GF(64), nm 24     128    96     96     96     96     64     96     112
   GF(64), nm 17     128    96     128    96     128    64     128    84
   GF(256), nm 32    96     64     96     64     96     64     96     108
   GF(256), nm 17    128    64     96     96     96     64     96     84
   GF(16), nm 16     80     80     64     48     48     64     48     100
   GF(16), nm 12     80     64     64     48     64     48     64     80
   GF(16), nm 4      20     16     16     12     16     12     16     40
   ================  =====  =====  =====  =====  =====  =====  =====  ==========

The input rings reach 128 entries, below their depth of 192, because their
depth is set by the credit loop of section 2.3.6 and not by occupancy. Every
ring of depth 128 reaches 96 or 128, and every ring of depth 64 stays at or
below 64. V_4 to V_7 reach 128 since their room test takes their own depth
of 128 instead of 64.

In the stall case (GF(64), dc = 8, nm = 32, every input starting with
symbols 0 to 3 at LDRs 0, 0, 0, 0 on U_8 and 0, 1, 1, 1 on the others, later
entries at 20) every step after the first of each chain extracts many pairs
that repeat symbol 0 to 3, so its downstream waits for entries and the
backward chain finishes late. At nm = 4 and dc = 8 a check arrives every 8
cycles and the input rings hold a few checks of 4 entries, well inside the
table limit of 12.

In min-max mode the same runs gave the worst occupancies below, in entries.

.. table:: Worst occupancy in min-max mode

   ================  =====  =====  =====  =====  =====  =====  =====  ==========
   Case              U_1    U_8    F_2    F_3    F_7    B_7    V_7    U_1 cycles
   ================  =====  =====  =====  =====  =====  =====  =====  ==========
   stall, nm 32      128    96     96     96     64     96     64     144
   GF(64), nm 32     128    96     96     96     96     64     96     144
   GF(64), nm 24     128    96     96     96     96     64     96     112
   GF(64), nm 17     128    96     128    96     96     64     96     84
   GF(256), nm 32    96     64     96     64     96     64     96     108
   GF(256), nm 17    128    64     96     96     96     64     96     84
   GF(16), nm 16     80     64     64     48     48     48     48     100
   GF(16), nm 12     80     64     64     48     64     48     64     80
   GF(16), nm 4      20     16     16     12     16     12     16     40
   ================  =====  =====  =====  =====  =====  =====  =====  ==========

No ring comes closer to its depth than in EMS mode. The input rings reach
128 entries, the rings of depth 128 at most 128 and the rings of depth 64 at
most 64. The GF(16) row at nm 16 comes from plain inputs, as GF(16) has no
duplicate-heavy case at nm 16.

2.3.8 Size
~~~~~~~~~~

The flops of one lane at the default configuration are listed below by
count of the register bits in the RTL, with the total from synthesis of the
lane (``make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f``).

.. table:: Flops of one lane

   ============================================  ============
   Part                                          Flops
   ============================================  ============
   Ring entries (8 x 192, 8 x 128, 10 x 64)      41,600
   Ring counts and done flags                    2,184
   Elementary steps (18)                         about 14,300
   Step operands, look-ahead and progress        about 1,400
   Decision units and results                    about 2,300
   Output register                               222
   Total by count                                about 62,000
   Total from synthesis                          62,450
   ============================================  ============

The count is above 40,000 for two reasons. The input rings must hold every
check that the credits let in, which at nm 17 to 32 is six checks (24,960
flops), and each elementary step keeps its frontier, row counts and 256-bit
emitted set (about 800 flops), which the ring rework does not touch.
Outside the lanes, ``bxb_cnp`` holds the input beat register of each lane
(216 flops, on a load enable) and the control holds 818 flops (synthesis of
its layout run, ``make pnr-cnp_ctl``).

Most of these flops load rarely, so they take their clock from a clock gate
(``bxb_clk_gate``). A ring has one gate for each row of 16 entries, which
opens in the cycles that write an entry of the row, and each entry keeps its
own load enable behind it. A gate for each entry synthesized smaller, but
the 47,000 gates of the decoder core made its simulator runs too slow.
Counts, done flags, valid bits and every other control register stay on the
free-running clock. The gated banks are listed below with the flops behind
each gate.

.. table:: Clock gates of one lane

   ==================================  ======  =====  ==================================
   Bank                                Gates   Each   Enable
   ==================================  ======  =====  ==================================
   Ring row (16 LDRs and symbols)      200     208    a write to an entry of the row
   Step frontier data                  18      288    start or extraction, not finish
   Step row counts                     18      192    start or extraction
   Step extracted pair                 18      14     extraction
   Step emitted set                    18      256    a live pair in the filter
   Output register                     1       222    ``out_load``
   ==================================  ======  =====  ==================================

Of the 62,450 flops of the synthesized lane, 55,322 (88.6 %) are behind a
gate.

The synthesis results of one lane at the ASAP7 slow corner against the
2.5 ns clock (``make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f``) are
listed below.

.. table:: Synthesis of one lane

   ===================================  ==============
   Figure                               Value
   ===================================  ==============
   Cells                                415,737
   Flops                                62,450
   Clock gates                          273
   Area                                 56,700.7 µm²
   Worst setup slack, netlist           +124.2 ps
   Worst setup slack, layout estimate   +6.2 ps
   ===================================  ==============

The worst netlist paths run from the window register of a decision unit
through the 6:1 window multiplexer and three levels of 13-bit compares to
the group minima (``part_u``). The latest path of the layout estimate runs
inside the elementary step v_7, from its frontier data to the duplicate test
of the extracted pair (``pair_seen``). With 160-entry input rings and a 5:1
window multiplexer the same run gave 387,985 cells, 59,122 flops and
+124.8 ps and +22.9 ps.

2.4 Min-max mode
----------------

Min-max mode (algorithm section 7.1) changes two functions and the path of
one mode bit. Nothing else in the decoder changes: memories, rings, blocks,
credits, the schedule and every data format stay as they are.

Registers. The register file holds a second offset bank, ``OFFSET_MM``,
beside the EMS bank and built the same way (one clock gate per word, reset
from the generated ``OFFSET_MM_RESET``). Address bit 7 selects the bank, and
the words outside both banks answer SLVERR (interface section 6).

Mode path. ``mode_t`` gains ``minmax`` beside field, nm and offset, and
``job_t`` gains ``minmax``. Validation step 2 (``bxb_regs_check``) reads the
offset of the job's field and nm from the min-max bank when
``flags.MIN_MAX`` is set and from the EMS bank otherwise, in the same cycle
and through the same index, and registers ``minmax`` with it. An encode job
carries ``minmax`` = 0, as its other flags are 0. The scheduler
takes both into its frame configuration with nm and offset when a frame
starts, and drives ``mode.minmax`` from it to the VNU lanes and the CNP input
control (``check_ctl_t``). The load stage passes the mode to the intrinsic
unit as before. That unit uses only field and nm, because the intrinsic list
does not depend on the check-node mode. ``bxb_cnp_ctl`` stores the whole
``mode_t`` of a check in its check slot (``slot_mode``), so each check keeps
its own mode while the previous frame's checks drain.

Elementary step. The front end of the step (``bxb_cnp_front``) registers
``minmax`` of the next check slot in its look-ahead stage as
``ahead_minmax``, beside ``ahead_nm`` and under the same validity, and hands
it to ``bxb_ecn`` as ``next_minmax``. The look-ahead copy assertion
(``a_ahead_copy``) covers it. The step registers it as ``cur_minmax`` when
the check starts, with ``cur_nm``, so the mode is a flop for the whole check.
The mode signals of the step are listed below.

.. table:: Mode signals of the elementary step

   ===============  =========  =========================================================
   Signal           Kind       Use
   ===============  =========  =========================================================
   ``next_minmax``  input      mode of the next check, read with ``next_nm`` at ``start``
   ``cur_minmax``   register   mode of the check in extraction, reset to 0 (EMS)
   ===============  =========  =========================================================

Every value the step forms goes through one function (``pair_value``). The
6-bit sum and the maximum are built side by side from the same two operands,
and one AND-OR level, driven by the 5-bit compare and the mode, picks the
sum, the first operand or the second. The four successor values of the
extraction loop select on ``cur_minmax``. The three values of the starting
bubble are formed from the look-ahead operands and select on
``next_minmax``. Because both first LDRs of a legal message are 0, these
three values are the same in both modes, so the start select matters only
for inputs outside the message rules, which the proof of the step allows.
The frontier fields that hold the values are named ``value``,
``value_right`` and ``value_down``. The frontier order, tie rule, free
flags, duplicate filter and stop rules are unchanged, and the output
saturation never acts on a maximum.

Gamma. The VNU lanes (``bxb_vnu_lane``) and the decision units
(``bxb_cnp_dec``) select the addend, not the result: gamma is last +
(minmax ? offset : max(0, Lq(q - c) - offset)), saturated at 31, and 31 for
a full message in both modes. The select then sits beside the list or ring
read of the last LDR, which is the longer arm. The VNU lane selects on its
registered mode (``mode_q.minmax``). The decision unit forms gamma in two
places, gamma of U in the V-read loop and gamma of V in the partial stage,
and both select on the check slot's mode, read through ``bxb_cnp_port`` with
the offset. Gamma of U is registered every cycle from the slot's field,
offset and mode, as before, and the partial stage registers the mode with
the field at handoff. No path gains a pipeline stage. The assertion
``a_gamma_u_mode`` compares gamma of U with the formula of the slot's mode
in every V-read cycle. A frame starts only after the previous one has
drained, and a VNU lane therefore never applies the mode of one job to a
message of another.

Rate. A min-max check can emit fewer distinct entries than EMS within its
nm + 4 extractions (design review DR-MM-2), so downstream steps can wait more
often for entries. No ring or credit can overflow or deadlock because of it,
since every ring is guarded by credits or by the progress test and none of
those reads a value, so the effect is on rate only. The mode needs no ring
depth or credit of its own. The requirement is the EMS one, a check accepted
every nm + 4 cycles within the same credit budgets, in every rate case of
``make test-cnp`` in min-max mode and in every frame of ``make
test-dec_rate_mm``. The min-max stall case feeds every input of a check the
four symbols of one two-dimensional subspace at LDRs 0 to 3 and its later
entries at LDR 20, at GF(64) and nm 32. The figures are given in sections
2.3.6 and 2.3.7. Every measured interval was nm + 4, and the stall case did
not stall the CNP. The credit budget is held in every measured case of both
modes, at nm 17 with 14 cycles to spare over 24 repeats per mode (section
2.3.6).

Timing. The mode select adds a compare and one select level to the
successor values inside the extraction loop (design review DR-MM-1). The
step alone leaves out the ring read that feeds the loop, so the slack is
taken from synthesis of the step (``make synth-ecn``) and of one CNP lane,
netlist and layout estimate, and for the VNU from the full-size lane. The
figures of ``make synth-ecn`` at the ASAP7 slow corner against the 2.5 ns
clock, before the mode (5f0defe) and with it (d8f7011), are listed below.

.. table:: Synthesis of the elementary step

   ================================  ===============  ===============
   Figure                            EMS only         With the mode
   ================================  ===============  ===============
   Cells                             4,265            4,320
   Flops                             801              802
   Area                              610.3 µm²        620.8 µm²
   Worst setup slack, netlist        +512.0 ps        +517.2 ps
   Worst setup slack, estimate       +449 ps          +419 ps
   ================================  ===============  ===============

In both runs the worst netlist path starts at a count input (``a_count`` or
``b_count``, at its 750 ps input budget), passes the start decision
(``cur_load``) and ends at the frontier data register, so it does not pass
the mode select.

The CNP lane with the mode logic meets 2.5 ns with +124.8 ps in the netlist
and +22.9 ps in the layout estimate (``make synth SYN_TOP=bxb_cnp_lane
SYN_F=rtl/bxb_cnp.f``, section 2.3.8), against +54.7 ps and +8.7 ps before
the change. Its latest estimated path is still the window multiplexer of a
decision unit. Of the twelve paths that the estimate reports, the one to
gamma of U, from the U base of a slot through the ring read of the last LDR
to ``gamma_u``, has +91.1 ps, and none runs through an elementary step.

The VNU lane with the addend select meets 2.5 ns with +45.3 ps in the netlist
(section 2.1). That margin is smaller than the spread between builds and
does not measure the cost of the select alone.

3 Message memory
================

``bxb_msgmem`` holds every value that the decoder keeps between groups. Each
memory is split into one bank per lane. Variable node n = j·Z + v is placed in
lane bank n mod L at lane-local index a = n div L, where L is the lane count
(16 in the default build). Because Z is a multiple of L, the L nodes that one
port of a group reaches always lie in L different banks, so the lanes of a
beat never meet on a bank. The memories of one lane bank are listed below for
the default build.

.. table:: Memories of one lane bank

   ========================  ========================  =========  ==========  ==============
   Memory                    Organization              Word       Storage     Ports
   ========================  ========================  =========  ==========  ==============
   Edge messages             3 RAMs of 48 words        208 bits   RAM         1R1W each
   Edge counts               3 x 24                    6 bits     flops       2R1W
   Intrinsic lists and       1 RAM, 2 halves of 72     257 bits   RAM         1R1W
   channel records
   Decisions                 2 RAMs of 36 words        8 bits     RAM         1R1W each
   ========================  ========================  =========  ==========  ==============

Every RAM of the table sits behind ``bxb_ram_1r1w``. In the ASAP7 build the
intrinsic RAM of a bank is tiled as 2 x 5 ``fakeregfile_128x64`` macros and
each edge RAM as 4 ``fakeregfile_64x64`` macros, so the message memory holds
160 and 192 macros. The decision RAMs and the counts stay flop arrays. Each
count word and each decision word has its own clock gate, which opens only
for a write of that word. The single-port wrapper ``bxb_ram_sp`` writes
``wr_data`` at an edge with ``en`` and ``wr_en`` high. With ``en`` high and
``wr_en`` low it shows the addressed word after the edge, and ``rd_data``
holds its value otherwise.

The channel record of a node is stored beside the intrinsic entries of each
of its beats, so a decode read returns the record with the beat it reads. A
load must therefore carry the record of its node on every beat. The
simulation checks that a second beat brings the record of the first, and
that the two beats of a node read back to back return one record.

3.1 Slot placement
------------------

Slot s of the node at lane-local index a in column j has the lane-local edge
index i = E_j + (a - A_j)·dv_j + s, where A_j and E_j are the node and edge
bases of the code table scaled by 16/L. The slot is stored in edge RAM i mod 3
at word (i div 3)·B + beat, with B = ceil(nm_max/16) beats per message. Its
count sits in the flop array of the same RAM and row. The scheduler forms
i div 3 and i mod 3 of the first slot of a node with a constant reciprocal
multiply (i·683) >> 11, which is exact for every index below 2048, and steps
from there to the other slots. The slots of one node are consecutive indices,
so the two other slots of a weight-3 node always sit in two different RAMs and
are read in the same cycle.

For one port of group g with shift s, bank b holds the node of block
bq = (g + s div L) mod (Z/L) of the column when b ≥ s mod L, and of block
bq + 1 (mod Z/L) otherwise. Lane k of the group reaches bank (k + s) mod L.

3.2 Access timing
-----------------

The read and write ports are listed below. Every read returns its data in the
cycle after the request, from a register. A request carries, per bank, the
node index, the beat and the RAM and row of up to two other slots.

.. table:: Message memory ports

   ==============  =========  =================================================================
   Port            Width      Use
   ==============  =========  =================================================================
   rd_req          per bank   decode read of V1, V2, their counts, the intrinsic beat and record
   wr_req          per bank   decode write of one slot beat, with count and decision on beat 0
   load_beat       per bank   intrinsic beat and channel record into the load half
   out_rd_word     16 nodes   decisions of nodes 16w to 16w + 15 for the output stage
   delta           per bank   new XOR old decision, one cycle after a decision write
   ==============  =========  =================================================================

The output symbols are valid only in the cycle after ``out_rd_valid``,
because they follow the decision RAM outputs through one AND-OR level and a
decode read of the same RAM changes them. The change ``delta`` is formed the
same way from the old decision, which the decision RAM reads in the cycle of
its write. Only the wrapper's flop array returns the old word for a read and
a write of one address in the same cycle, so an elaboration check keeps the
decision RAMs at or below the 4,096 bits of the flop limit.

Every bank of a write request carries the same decision enable, because the
write slot of the scheduler sets it from the beat of the group. The single
``delta_valid`` is therefore taken from bank 0, and an assertion checks the
enable of every other bank against it.

A decode read and a decode write of the same RAM word in one cycle never
occur, because a node is read only after the write of its previous group has
cleared its pending bit. An assertion checks this, and another checks that no
edge RAM of a bank receives two reads in one cycle. The edge memory is never
cleared. Slots from an earlier frame are marked absent by the scheduler in
the first iteration, and ``bxb_perm`` drives absent slots to the VNU as empty
messages with count 0, at the input of its read shifter.

3.3 Halves
----------

The intrinsic lists and channel records have a load half and a decode half,
and the decisions have a decode half and an output half. The single bit
``half`` names the decode half of both, and the load half is its complement.
The output stage names its own half. ``half`` flips when a frame starts, and
the decisions of the new decode half are cleared in the following cycle,
because a node that has not been decided in a frame counts as 0. A RAM
cannot clear a half at once, so each bank keeps a written flag per node and
half. The clear lowers the flags of the half, a decision write raises the
flag of its node, and a decision read with its flag low returns 0. The clear
and a decision write never fall in one cycle, which an assertion checks.

Each half of the decisions has its own RAM per bank, so the output stage can
read its half while the decode half is written. In a build of fewer than 16
lanes, a bank holds several nodes of one output word, and the decisions of a
half are split over that many RAMs by node index modulo the count, so one
output word is one address in every RAM.

4 Permutation
=============

``bxb_perm`` contains the two cyclic shifters of the memory interface and the
multiply and divide by h. The shifters are logarithmic, with one stage of 2:1
multiplexers for each bit of the rotation. On the read side lane k takes bank
(k + s) mod L, and on the write side bank b takes lane (b - s) mod L.

Multiplication by a constant is linear over GF(2), so each entry is multiplied
by an m x m bit matrix whose column k is c·alpha^k. Column 0 is h for the
multiply and h^-1 for the divide. The inverse is read from one table per
field, which is folded at elaboration from the antilog table at
(q - 1) - log(h). Each further column is the previous one times alpha, which
is a shift and a conditional XOR with the primitive polynomial. Each field
forms its own matrix and the field selects among them last, because the
field arrives in the same cycle as the coefficient. The matrix is built once
per beat from the coefficient of its port and applied to all 16 entries of
every lane, and for the divide also to the decision. The coefficient and
rotation of the divide come from the scheduler without a register on either
side. The pipeline depths are fixed, and the scheduler tracks them in
lockstep.

.. table:: Permutation pipelines

   ==========  ================================  =========
   Path        Stages                            Latency
   ==========  ================================  =========
   Read        shift to lanes                    1
   Multiply    matrix, apply                     2
   Divide      matrix, apply, shift to banks     3
   ==========  ================================  =========

Every stage register of the three pipelines is a bank of one write, clocked
through its own ``bxb_clk_gate`` whose enable is the valid of the beat it
takes (``rd_in_valid``, ``mul_in_valid``, ``div_in_valid`` and the stage
valids behind them). The valids themselves stay on the free clock.

5 Schedule
==========

``bxb_sched`` issues the groups of each layer in order and the layers of each
iteration in order. A group is issued when every condition below holds in the
same cycle.

* The frame runs, the iteration limit has not been issued and no stop is set.
* The candidate group has its placement and node mask ready (4 cycles after
  the previous issue, in which ``bxb_sched_issue`` loads the row, the
  placement and the node mask in turn).
* A CNP credit is in hand (12 after reset, ``bxb_pkg::CNP_CHECKS``).
* At least nm + 4 cycles have passed since the previous issue
  (``CHECK_EXTRA`` of ``bxb_sched_issue``).
* No node of the candidate group has its pending bit set.

5.1 Read and write pipelines
----------------------------

After issue the read sequencer presents one port beat per cycle, dc·B beats
in port order. Each beat passes a stage that reads the row table, a stage that
forms the placement, a stage that forms the bank requests and the memory read,
and reaches the VNU through the read shifter 6 cycles after the issue. The
group travels with a tag (layer, group, port, dc, h and a flag for the last
group of an iteration), which the VNU and the CNP return with their outputs.

A CNP output beat is accepted with ``cnp_out_ready``. In the same cycle its
coefficient and rotation go to the divide, and three cycles later the write
slot writes the message beat, its count and, on beat 0, the decision. The
write slot also clears the pending bits of the port's nodes on its last beat.
The scheduler counts the ports of each group, because the CNP may return the
ports of a check in any order. The CNP returns one tag per check, so
``bxb_dec_path`` sets the port field of the tag to ``cnp_out_port`` and its h to
the coefficient of that port before the divide. The tag at the divide output
therefore names the port of the message it comes with.

The stage registers of both pipelines (the candidate row and placement, the
read stages and bank requests, the write stages and write requests) load only
with the valid of their stage, and each is clocked through its own
``bxb_clk_gate`` with that valid as enable. Valids, counters and state stay on
the free clock.

5.2 Hazard tracker
------------------

``bxb_sched_hazard`` keeps one pending bit per node of the lane-local
placement (576 bits). The node mask of the candidate is formed from the
placement of all its ports and registered, so the conflict test is an AND and
an OR reduction of two registers. Issue sets the mask, and each write slot
clears the nodes of its port. A squashed group still passes its write slot and
clears its bits, and only its message and decision writes are suppressed, so
the tracker is empty whenever the pipeline has drained. The frame control
starts a frame only when it is drained, and an assertion checks the tracker.

5.3 Syndrome and zero test
--------------------------

``bxb_sched_synd`` holds one 8-bit syndrome per check, one bank per check
lane, with check t of block row r in bank t mod L at entry r·(64/L) + t div L.
When a decision write changes the stored decision of a node by delta, each of
the dv checks of the node receives h·delta. The checks of a node come from a
column table that holds the row, shift and coefficient of every block of
every column and is filled by the code table sweep at the frame start. The
products of one write are rotated from node banks to check banks by the shift
of their row, so each check bank receives at most three updates per cycle, all
in different block rows.

Each syndrome bank is clocked through a ``bxb_clk_gate`` that opens for a
clear or for any update of that bank, so a bank without an update does not
toggle. An entry of an open bank without its own change takes its old value.
The update stage that looks the column up is gated by ``upd_valid`` in the
same way.

Each syndrome entry keeps a registered nonzero flag. The write slot of the
last group of an iteration carries a mark, and the zero test answers 5 cycles
after that write slot, which is 8 cycles after the last beat of the iteration
was accepted.

5.4 Iteration boundary
----------------------

With early stop enabled, the first CNP output of an iteration is not accepted
until the zero test of the previous iteration has answered. The stored
decisions at an early stop are therefore exactly those of the stopping
iteration, even when the first layer of the next iteration shares no node with
the last layer and reaches its write slot before the answer. The next
iteration still issues and computes during the wait, so the hold costs at most
8 cycles per iteration (80 cycles for ten iterations) and nothing without
early stop. Without early stop the zero tests of short iterations may overlap,
and each answer still reflects exactly the writes up to its own mark.

When a test answers with every syndrome zero and early stop is enabled, or
when it is the test of the last iteration, the frame stops. Outputs accepted
after the stop are squashed, no further group is issued, and the frame ends
once every issued group has passed its write slot and the syndrome pipeline is
empty. The iteration count of the result is the number of answered tests.

5.5 Soft pass
-------------

``bxb_sched_soft`` forms the extrinsic list E(n) of every node of a frame with
the symbol output flag, after the frame has drained. It uses the VNU merge
alone and writes each result over the intrinsic word of the node in the decode
half. Pass 1 reads slots 0 and 1 of node index a = 0 to N/16 - 1 in order.
Pass 2 then reads, for the nodes of weight-3 columns, the pass-1 list from the
intrinsic word as V1 and slot 2 as V2. A soft group is one node index read in
every bank with rotation 0, in B beats of one cycle each. The read control
marks the beat with ``soft_pass`` and ``pass2``, and ``bxb_perm`` then
builds the VNU request with dv = 3, no absent slot, the channel record driven
0 and, in pass 2, the count of V1 taken from the count field stored in the low
channel bits.

A column walker supplies the node and edge index of slot 0 without a divide.
It starts each column at its node and edge bases, which the code table sweep
keeps per column beside the column table, and then steps the node index by 1
and the edge index by the column weight. In pass 2 it jumps to the next
weight-3 column with a priority search over the column weights. The edge index
is split into RAM and row with the reciprocal multiply of section 3.1.

Pass 2 of a node must read after pass 1 of it has written. The soft group is
therefore placed in the hazard tracker as a one-port group naming node index a
in every bank. Its issue sets the bits, and the soft write of its last beat
clears them. The group issue of the frame is idle for the whole pass, so the
two share the tracker and the read path through a multiplexer selected by the
pass. A soft beat carries a tag with h = 1 and no check.

The soft write is timed by a delay line of 13 cycles from the memory read
(read 1, read shifter 1, VNU 10 and the soft write register in
``bxb_msgmem``), so the tag is not used for it. ``bxb_msgmem`` registers each
VNU beat of the pass once, which aligns it with ``out_gamma`` of the VNU, and
writes the entries, the count and gamma. ``bxb_perm`` keeps the same beat away
from the multiply, so a soft beat never reaches the CNP. Both units split the
VNU output on ``soft_busy`` of the scheduler. An abort during the pass stops
further issue, and ``soft_done`` still waits until every issued group has
written.

The length of the pass from ``soft_start`` to ``soft_done`` is G·B + 17
cycles without a hazard stall, where G is the number of soft groups (N/16,
plus N/16 times the share of weight-3 columns). Pass 2 of a node stalls only
when fewer than about 16 cycles of pass-1 reads follow it. The figures below
are computed from the pipeline depths and were not measured by a test.

.. table:: Soft pass length, computed

   ================================  =====  ===  ========
   Code                              G      B    Cycles
   ================================  =====  ===  ========
   N = 384, nm 16, every dv 2        24     1    41
   N = 576, nm 32, every dv 3        72     2    161
   GF(16), Z 16, N = 64, every dv 3  8      1    37
   ================================  =====  ===  ========

6 Frame control
===============

A frame passes three stages, load, decode and output, each with its own
memory half. ``bxb_sched_frame`` owns the decode stage and the halves. The
handshake with the load path and the job source is listed below.

.. table:: Frame handshake

   ===============  ======  ===================================================================
   Signal           Dir     Meaning
   ===============  ======  ===================================================================
   load_claim       in      one-cycle pulse, the load path takes a decode job into the load half
   load_release     in      one-cycle pulse, that job ended in the load stage
   load_done        in      one-cycle pulse, the load half now holds a complete frame
   load_free        out     the load half has no load and may be claimed
   load_free_idle   out     load_free, and the load half is not being read out
   load_limit       out     symbols below this index may enter the load half
   job_valid/ready  in/out  the job of that frame, accepted in the cycle the frame starts
   abort_valid      in      abort of the job with sequence number abort_seq
   result_valid     out     result of a frame, in start order, with valid/ready
   ===============  ======  ===================================================================

The load path claims the load half while ``load_free`` is high, or while
``load_free_idle`` is high for a job with HARQ output, and pulses
``load_done`` once the last beat is written. A job that ends in the load
stage (abort, LLR or soft input read error) pulses ``load_release`` instead,
once the intrinsic unit is idle. The job source presents the job of a frame
only when that frame has been loaded in full, so a job whose load failed or
was aborted never reaches the decoder.

Each half carries two owner flags, and each flag has its own writers, so
events on one half that meet in one cycle all take effect. The flags are
listed below. The decode half is owned by the frame sequence itself.

.. table:: Half owner flags

   ============  =================================  ================================================
   Flag          Values                             Changes
   ============  =================================  ================================================
   load owner    none, loading, full                none to loading on load_claim, loading to none
                                                    on load_release, loading to full on load_done,
                                                    full to none at frame start
   readout busy  0, 1                               set when the soft pass of the half's frame ends
                                                    without abort, cleared by readout_end
   ============  =================================  ================================================

A load may trail the readout of an earlier frame in the same half, symbol by
symbol. ``load_limit`` is all ones when the load half is not being read out,
the readout position ``sym_pos`` when the output stage reports a readout of
that half, and 0 otherwise, which covers the time in which the output stage
still works on an older frame. The limit is registered from the flags of the
next cycle, so it follows a half flip at once and trails the readout position
by one cycle, which only holds the load back.

A frame starts when a job is presented, the load half is full and not being
read out, the previous frame has passed to the output stage and the output
stage no longer reads the decision half that the new frame will decode into.
In that cycle ``half`` flips, so the loaded half becomes the decode half and
the load path can claim the next half at once.

The frame then reads its mb rows from the code table, one request per cycle,
into a row table and the column table. Each row arrives two cycles after its
request (section 7.9), so the last row arrives mb + 1 cycles after the first
request. Issue begins when the last row has arrived. An abort that names the decoding job during the sweep or the
iterations stops the frame as a squash does, and the result carries the
aborted status. An abort after the frame has stopped is ignored, apart from
the soft pass below.

When the frame has drained, a job with symbol output whose frame was not
aborted pulses ``soft_start`` and the frame waits in the soft state for
``soft_done`` from ``bxb_sched_soft``. Other frames pass straight to the
output stage. An abort of the job during the soft pass pulses ``soft_abort``,
and the frame still waits for ``soft_done``, since the soft pipeline must
drain. The aborted bit of the record and the readout flag of the half are set
from one decision in the cycle of ``soft_done``. An abort in that very cycle
therefore gives an aborted record and leaves the half free, and no readout
runs. It is not passed to ``bxb_sched_soft``, which is idle by then.

6.1 Output stage
----------------

``bxb_sched_out`` takes one finished frame at a time. For a frame that was not
aborted it issues one DMA write command of N/16 beats at the decision address
and streams the decisions, one byte per symbol and 16 symbols per beat, through
a 4-entry FIFO. While streaming it packs the information bits, 2m bytes per
beat, and keeps the last four information bytes as the received value.

The decision symbols come through a port from the read register of the
message memory, and the hash of a beat does not fit in the cycle behind the
port budget. The packed bits of each information beat and its count of
32-bit words are therefore first registered in a CRC stage, gated by the
push of an information beat. In the next cycle the CRC-32 takes up to four
32-bit steps, leaving out the last four information bytes. One result is
formed for every count of words and the count selects among them. The data
state leaves for the write responses only once the CRC stage is empty. The
write FIFO holds every beat for at least one cycle, so the stage has always
emptied by then and the result cycle is unchanged.

For a frame with symbol output, ``bxb_sched_sym`` starts in the cycle the
decision command is accepted. It issues one command of N·S/16 beats at the
symbol address on its own write client, with S/16 = (K + 8)/8 beats per
record, and reads the records of the frame's half in symbol order through the
readout port of the message memory (bank n mod 16, node index n div 16). Each
cycle it issues one output beat. The first beat of a record reads word beat 0
(entries 0 to 15, count and gamma), and the second reads word beat 1 when
K > 16. A word returns ``SYM_RD_LATENCY`` cycles later into a record
register, and in the next cycle the beat's eight byte pairs are selected from
that register with entries at or above min(c, K) forced to 0, and pushed into
an 8-entry FIFO. A beat issues only while the FIFO count and the beats in
flight are below 8, so a stalled W channel never loses a read. The rates are
listed below for a DMA that takes a beat each cycle.

.. table:: Readout rate

   =====  ==============  ==============  ==============  ===============
   K      Beats a record  Reads a record  Beats a cycle   Records a cycle
   =====  ==============  ==============  ==============  ===============
   1-7    1               1               1               1
   8-15   2               1               1               1/2
   16     3               1               1               1/3
   17-23  3               2               1               1/3
   24-31  4               2               1               1/4
   32     5               2               1               1/5
   =====  ==============  ==============  ==============  ===============

``sym_pos`` counts the records whose last word has returned, which keeps a
trailing load clear of reads still in the memory pipeline. ``readout_end``
pulses with the last record. The readout always streams every beat, also
after a write error of the decisions or of an earlier symbol burst, so the
half is always freed.

The result is reported after the decision response and, for a frame with
symbol output, the symbol response. The status follows the precedence
aborted, bus error of either write, decode failure, CRC failure, success, and
the CRC flag reports the comparison whenever the job asks for it.

7 Top level and job flow
========================

``bxb_top`` holds the reset synchronizer and the units of section 1, all
connected by name. The top-level ports are those of the interface
specification, section 1. The AXI4-Lite addresses reach ``bxb_regs`` with
all 32 bits, of which the register file keeps and decodes bits [11:2], so
every address above 4 KB aliases into the register window.
``bxb_load`` controls the load stage and merges the results of the load stage
and the decoder, and ``bxb_intrinsic`` takes the symbols of ``bxb_ratemat``
into a skid register of its own (section 7.8). Every unit is reset by the
synchronized reset, which is released two clock edges after ``rst_n``, and
each unit keeps its ready and valid outputs low for one further cycle. The
units' flops are cleared by the falling edge of the synchronized reset.

7.1 DMA clients
---------------

The DMA clients are listed below. The client index is the AXI ID of its
bursts.

.. table:: DMA clients

   ==========  ======  =====================  ===============================
   Direction   ID      Client                 Unit
   ==========  ======  =====================  ===============================
   read        0       descriptors            bxb_regs
   read        1       LLR buffer             bxb_ratemat
   read        2       soft input buffer      bxb_ratemat
   read        3       information            bxb_enc
   write       0       soft output buffer     bxb_ratemat
   write       1       decisions              bxb_dec
   write       2       codewords              bxb_enc
   write       3       completion records     bxb_regs
   write       4       symbol records         bxb_dec
   ==========  ======  =====================  ===============================

``bxb_dma`` holds a soft input read while a soft output write is
outstanding, for the client pair named by ``SOFT_RD_CLIENT`` and
``SOFT_WR_CLIENT``. Only the three clients of the rate matcher are ever
aborted.

Each client command is split into INCR bursts of whole beats, and no burst
crosses a page. The burst geometry is defined once in ``bxb_pkg``, and the
splitter, the two engines and their read buffer take it from there. The
constants are listed below.

.. table:: DMA burst geometry

   ===================  ==========  ============================================
   Constant             Value       Use
   ===================  ==========  ============================================
   ``DMA_BURST_BEATS``  16          beats per burst at most, read buffer slot
   ``DMA_LEN_W``        4           AxLEN bits in use, burst length registers
   ``DMA_BEAT_BYTES``   16          AxSIZE, beat alignment of addresses
   ``DMA_PAGE_BYTES``   4096        boundary that no burst crosses
   ===================  ==========  ============================================

7.2 Stages
----------

``bxb_regs`` counts a job in flight from the cycle its descriptor fetch
starts to edge E + 2 of its record's write response (interface
specification, section 2.3), and allows four. Validated decode and
encode jobs wait in one queue of four entries in sequence order. An encode
job travels through the queue in the fields of a ``job_t``, with its
information address in ``llr_addr`` and its codeword address in
``dec_addr``, where the descriptor holds them, and a flag that names the
engine. The head of the queue is offered only to its own engine
(``job_valid`` for the decoder, ``enc_job_valid`` for ``bxb_enc``), so a job
waits for its engine even when the other is free, and once offered it stays
offered until taken. Between the queue and its result an encode job is in one
of the places of section 8.9. Between validation and its result a decode job
sits in one of the places below. The load, decode and output places hold one
job each.

.. table:: Job places

   ==============  ==================  ================================================
   Place           Owner               Work
   ==============  ==================  ================================================
   queue           bxb_regs            validated job waiting for the load stage
   load            bxb_load            LLR and soft reads, soft output write, lists
   decode          bxb_sched_frame     iterations on the decode half
   output          bxb_sched_out       decision write and CRC check
   ==============  ==================  ================================================

``bxb_load`` takes a job from ``bxb_regs`` when the decoder reports
``load_free`` and the intrinsic pipeline is empty, and passes it to
``bxb_ratemat`` in the same cycle. The rate matcher issues its own DMA
commands, combines the soft values and sends one channel record per symbol to
``bxb_intrinsic``. That unit holds each symbol at the symbol gate of
``bxb_load`` and writes the lists and records into the load half. When the
rate matcher reports the end of the load and the intrinsic unit is idle,
``bxb_load`` pulses ``load_done`` and presents the job to ``bxb_dec``. The
decoder takes it when the frame starts, ``load_free`` rises one cycle later
and the next job can begin to load. The load of job n+1 therefore overlaps the
decode of job n, and the output stage writes the decisions of job n-1 from its
own half at the same time.

7.3 Results
-----------

``bxb_regs`` takes results on two ports with no backpressure, each a
``result_t`` with the job's sequence number. Port 0 carries the decoder's
results and port 1 those of jobs that end in the load stage. The encoder's
results (``enc_result_t``) arrive on a third port whose ``result_ready`` is
always high, and they take ``iters``, ``crc_ok`` and ``soft_written`` as 0. A
result of either engine marks its job done in the job table, and the
completion writer takes the table's entries strictly in sequence order. ``bxb_load``
keeps the soft output outcome that the rate matcher reports for each job, one
entry per sequence number modulo ``jobs_max``, and passes a result on only
when the outcome of its job is known. A record is therefore never written
before the soft output of its job has received its write responses.

The fields that ``bxb_load`` sets are listed below.

.. table:: Result merge

   ================  ===================================================  ===================================
   Field             Decoder result (port 0)                              Load stage result (port 1)
   ================  ===================================================  ===================================
   status            decoder status, ``ST_BUS_ERR`` on a soft output      ``ST_ABORTED``, else ``ST_BUS_ERR``
                     write error unless ``ST_ABORTED``
   iters             decoder count                                        0
   crc_ok            decoder flag                                         0
   soft_written      soft output written in full with OKAY                0 when the rate matcher was
                                                                          aborted, else same
   ================  ===================================================  ===================================

A job whose LLR or soft input read returned an error is not handed to the
decoder. Its soft output, if requested, is still written in full and its
result reports ``ST_BUS_ERR`` with ``soft_written`` 0.

7.4 Abort
---------

``bxb_regs`` sends an abort once, as ``abort_valid`` with the sequence
number, for a job that it has dispatched or a decode job that it offers to
``bxb_load``. ``bxb_load``, ``bxb_dec`` and ``bxb_enc`` all see it, and each
acts only on a job that it holds or, in ``bxb_load``, is offered. An encode
job aborted while it is offered to ``bxb_enc`` is handed over with
``enc_job_aborted`` high and reads nothing (section 8.9). A job
aborted while it waits in the queue, and not yet offered, is dropped there
and completes with ``ST_ABORTED`` without reaching an engine. The write is
registered as ``abort_req_valid`` and again as ``abort_q``, so the job table
is matched two edges after the write is performed, and ``abort_valid``
reaches the engines at the fourth edge. The places of
an encode job are those of section 8.9. The outcome in each place
is listed below.

.. table:: Abort by place

   =====================================  =================================================================
   Place of the job                       Action
   =====================================  =================================================================
   offered to ``bxb_load``, not taken     the abort is kept until the job is taken, and the rate matcher
                                          starts with ``job_abort`` high, so no read is issued. The job
                                          ends as in the loading case
   loading                                ``job_abort`` to the rate matcher, which waits for the responses
                                          of earlier jobs, raises the client aborts and waits until the DMA
                                          reports the three clients drained. The job ends with
                                          ``ST_ABORTED`` on port 1 and is never presented to the decoder
   loaded, waiting for the decoder        the job is presented as usual because the load half is full, and
                                          ``bxb_load`` repeats the abort in the cycle after the frame starts
   decoding                               the frame stops, ``ST_ABORTED`` on port 0
   output stage                           ignored
   =====================================  =================================================================

The repeated abort takes the decoder's abort input for one cycle. An abort
from ``bxb_regs`` in that cycle can only name a job in another place, because
the decoder then holds no other running frame, so it still reaches
``bxb_load``.

Symbols that the intrinsic unit had already accepted for an aborted job are
written into the load half, which is free, and ``bxb_load`` starts the next
job only when the intrinsic unit is idle, so they never mix with the lists
of the next frame.

7.5 Code-table window
---------------------

``bxb_codetab`` keeps words 1 to 96 of the window of both slots of every
code in one 1R1W RAM, which the ASAP7 build tiles into 24 register-file
macros. Word 0 of each slot is a register that reset clears. Host writes,
host reads and the block reads of validation share the RAM. A host read
takes the read port, and validation waits for the next free cycle.

The RAM read address leaves registers. The RAM wrapper is built with
``READ_AHEAD``, which registers one read enable per tile row and one copy of
the word address per group of eight tile rows, so an address net reaches at
most eight macros. The read of a cycle is therefore decided in the cycle
before. ``bxb_regs`` requests a window read one cycle before it performs it,
from the next state of its AXI4-Lite channel registers (``bxb_regs_axil``)
and of ``CT_SEL``, and ``bxb_codetab`` forms the next validation read from
the next state of its validation sequence and of the active bits. The read
timing seen by the host is listed below for a ``CT_DATA`` read accepted in
cycle 0 with no write pending and ``RREADY`` high.

.. table:: CT_DATA read timing

   =====  ==========================================  ==========================================
   Cycle  bxb_regs                                    bxb_codetab
   =====  ==========================================  ==========================================
   0      AR handshake, window read requested         next RAM read decided, address registered
   1      read performed, ``CT_SEL`` word advanced    RAM read at the end of the cycle
   2      window word taken into ``RDATA``            window word at the RAM output
   3      ``RVALID`` high
   =====  ==========================================  ==========================================

Assertions in both units compare the read decided a cycle ahead with the one
that the current state asks for, in every simulation.

7.6 Clock gates
---------------

Data registers that load under an enable sit behind ``bxb_clk_gate``, one
gate per write, and their control state stays on ``clk``. The gates of the
DMA, the rate matcher and the message memory are listed below.

.. table:: Clock gates of the DMA, rate matcher and message memory

   ==============================  ==========================================  ================================
   Registers                       Enable                                      Gates
   ==============================  ==========================================  ================================
   DMA read beat (data, ID,        R handshake                                 1
   response, last)
   DMA burst address and beats     command accepted or burst issued            1 per splitter, 8
   Rate matcher job                job handshake                               1
   LLR and soft input windows      push or take                                1 per window
   Soft output window              emit or give                                1
   Edge counts                     decision write of that count word           1 per word, 72 per bank
   Decisions                       decision write of that word                 1 per word, 72 per bank
   ==============================  ==========================================  ================================

The read data FIFO of the DMA (``bxb_fifo``, 2,080 flops) is not gated, as
the FIFO primitive has no gate per entry. ``make synth-units`` reports the
share of flops behind a gate for every unit.

7.7 Port budgets
----------------

Each unit must meet the clock when synthesized alone with the port budgets
of ``syn/bxb.sdc``, and ``make synth-units`` checks this for the thirteen
units of the block, with the VNU and CNP lanes as black boxes. The
handshakes between ``bxb_dma``, ``bxb_ratemat``, ``bxb_load`` and the
decoder stay combinational on both sides and carry no skid register,
because each of these units meets its input and output budgets on those
paths.

7.8 Intrinsic search
--------------------

The rate matcher withdraws its offer of a symbol when the job is aborted,
which the lane skid buffer of ``bxb_intrinsic`` does not allow. The unit
therefore takes every offer into an outer skid register (``u_sym_skid``),
whose output is the symbol gate of ``bxb_load``. The gate ports are listed
below.

.. table:: Symbol gate of the intrinsic unit

   ==============  =========  ==============================================================
   Port            Direction  Meaning
   ==============  =========  ==============================================================
   ``sym_open``    in         the load stage takes the symbol shown, from ``bxb_load``
   ``gate_valid``  out        a symbol waits in the outer skid register
   ``gate_index``  out        its index, for the load limit of ``bxb_load``
   ``gate_ready``  out        registered ready of the lane skid buffer
   ``idle``        out        both skid registers and every lane empty
   ==============  =========  ==============================================================

A symbol passes when ``gate_valid``, ``sym_open`` and ``gate_ready`` are all
high. ``sym_open`` must stay high in the cycle after an offer that was shown
and not taken, which ``bxb_load`` keeps with its ``sym_shown`` register, and
an assertion checks it. ``idle`` is low while a symbol waits at the gate,
because that symbol belongs to the job being loaded.

``bxb_intrinsic`` orders the bits of each symbol once for all lanes and
passes the symbol to the lane of its index mod 16. Because the keys
(out-of-field flag, magnitude, index) are distinct, the sorted position of a
bit is the number of smaller keys, so the order takes one level of
comparators and a count, and each position then names its bit.

Each lane holds a 2-entry symbol FIFO, a prepared symbol with its magnitudes
in sorted order, the symbol being searched and a frontier of (nm_max + 1) / 2
flip sets sorted by key (algorithm, section 3). Every cycle of a search emits
one entry from the head of the frontier and merges both successors of the
head into the rest of it. The two successor sums of the head are formed one
cycle ahead and registered, for the second set and for the move successor
alike, and the one that becomes the next head is picked after the register.
The two successor masks of the next head are registered too. They need no
adder, so they are picked ahead of the register by the comparison that picks
the next head. The frontier loop therefore holds the key comparators and the
merge multiplexers and the 4-bit increment of the successor count, but no
metric adder and no shift by the top position. The
highest position of a set is always its top position, so the move successor
exchanges two mask bits instead of adding.
The next symbol is taken in the cycle of the last extraction, so lists follow
each other without an idle cycle.

The register groups below load under an enable and are clocked through their
own ``bxb_clk_gate``. The FIFO, the valid and busy flags and the entry counter
stay on the free clock.

.. table:: Gated lane registers

   ===============  =======================================  ==========================
   Group            Contents                                 Gate enable
   ===============  =======================================  ==========================
   prepared symbol  node, channel record, sorted magnitudes  FIFO pop of a valid symbol
   current symbol   copy of the prepared symbol              take of the next symbol
   frontier         flip sets, successor sums and masks      search in progress
   buffered entry   one per entry slot 0 to 14 of a beat     write of that slot
   output beat      node, beat, last flag, record, entries   end of a beat
   ===============  =======================================  ==========================

The header, solve constants and sizes of each slot (``bxb_codetab_slot``)
load only on a header write or at the end of the slot's validation, and sit
behind one clock gate per slot. The valid, encodable and active bits stay on
the free-running clock.

7.9 Code-table rows
-------------------

The row table holds one ``row_info_t`` per block row of every slot, 384 rows
of 372 bits in the default configuration, in a 1R1W RAM that the ASAP7 build
tiles into three tile rows of six ``fakeregfile_128x64`` macros. It sits in
``bxb_codetab_rows`` together with its read port. The scheduler and the
encoder share the port, and the scheduler is served first, so
``enc_req_ready`` is low in every cycle with a scheduler request.

The wrapper is built with ``READ_AHEAD``, ``LATE_WRITE`` and
``GROUP_ROWS`` = 1. The read enable, read word address, write enable, write
word address and write data are registered inside it with one copy per tile
row, so no address or data net reaches more than six macros. The row address
(slot times ``mb_max`` plus row) is formed ahead of these registers. A
request in cycle 0 is therefore read from the macros at the end of cycle 1,
and its row is at the RAM output in cycle 2, where ``ct_rsp_valid`` or
``enc_rsp_valid`` is high. The slot's ``code_info_t`` and solve constants are
taken at the request and travel beside the read. The row leaves the unit
straight from the macro outputs through the tile-row select, and the column
table of ``bxb_sched_table`` takes it in the same cycle.

A validation write lands in the macros one cycle after it is given, and a
read of the same word in that cycle takes the pending word, as for the
window. Validation writes only the inactive slot, which no job reads.

7.10 Register file
------------------

``bxb_regs_axil`` holds the AXI4-Lite channel registers and the response
registers. Each channel register (``aw_full``, ``w_full``, ``ar_full``,
``BVALID``, ``RVALID``) loads from one next-state block, and the window read
of the next cycle is formed from the same next state. A write or a read is
performed one at a time, a write first, and a read waits until the previous
read response has been taken.

A size write clears the indices of its ring in ``bxb_regs_fetch``,
``bxb_regs_cpl`` and the abort masks through ``ring_clear`` and
``cq_clear``, which are decoded from the write itself. The clears therefore
land at the edge that performs the write, together with ``Rn_PROD`` and
``CQ_CONS``, and a read performed in the next cycle sees every index at 0.
The interrupt unit compares the count of unsignalled completions and the
elapsed cycles with ``count_next`` and ``timer_next``, the settings that the
same edge leaves in ``IRQ_COUNT`` and ``IRQ_TIMER``, so a write that lowers a
setting raises its event at its own edge.

The register file holds two offset tables of 15 words, the EMS table at
``0x100`` and the min-max table at ``0x180``, and each resets from its own
generated table (``OFFSET_RESET`` or ``OFFSET_MM_RESET``). A register access
selects the table by address bit 7. Validation step 2 selects it by the
descriptor's ``MIN_MAX`` flag before the field and nm selects, because the
field arrives late from the code lookup. The offset and ``minmax`` are
registered with the job, and an encode job carries ``minmax`` = 0.

The register banks below load only on a write and sit behind clock gates.
Each gate is enabled in exactly the cycles its bank is written, and the
flops behind it are reset asynchronously, so the reset needs no clock.

.. table:: Clock gates of the register file

   ==================================  =======  =====================================
   Bank                                Gates    Enable
   ==================================  =======  =====================================
   offset table word                   30       write of that register
   job table entry fields              4        allocation, validation, drop, result
   descriptor step 2 register          1        descriptor entering step 2
   AXI4-Lite write data and strobes    1        W handshake
   read value                          1        read performed
   read data and response              1        read value moved to ``RDATA``
   ==================================  =======  =====================================

The flags of the job table, the abort masks, the ring and queue registers,
the counters and the channel registers stay on the free-running clock.
``bxb_regs_fetch`` and ``bxb_regs_cpl`` have no clock gates.

8 Encoder
=========

``bxb_enc`` turns the K information symbols of an encode job into a codeword
of N symbols: the information followed by the parity blocks p0 to
p(mb - 1), where block pt is column kb + t of the code and kb = nb - mb. It
encodes the codes that the interface specification calls encodable
(section 5.5), whose parity part is block dual-diagonal and whose first
parity block is found from a circulant C of one or two terms. The datapath is
16 symbols wide, one AXI beat, so each pass handles 16 rows of one circulant
per cycle. Symbols are held in the polynomial basis in 8 bits, with the bits
above m always 0.

8.1 Equations
-------------

The names u_t, l_t, w_r, C, T, a and b are those of the interface
specification, section 5.5. For information x, the information part of
check i (0 to Z - 1) of block row r is

   Q_r[i] = sum of h·x[j·Z + ((i + s) mod Z)]

over the blocks of row r with column j < kb, shift s and coefficient h. The
weighted sum S = w_0·Q_0 + ... + w_(mb-1)·Q_(mb-1) satisfies C·p0 = S. Commit
reduces C to the solve constants below, with (P^s x)[i] = x[(i + s) mod Z].

.. table:: Solve constants

   ==========  ==========================  ======================================
   Constant    T = 1, C = a·P^s            T = 2, C = b·P^sb + a·P^sa, sb < sa
   ==========  ==========================  ======================================
   c           0                           a / b
   beta        1 / a                       1 / b
   tau         s                           sb
   delta       0                           sa - sb
   L           1                           Z / gcd(delta, Z)
   kappa       1                           1 / (1 + c^L)
   ==========  ==========================  ======================================

With e[j] = beta·S[(j - tau) mod Z], every symbol of the first parity block
obeys p0[j] = c·p0[(j + delta) mod Z] + e[j]. The indices fall into g = Z / L
cosets, and coset k (0 to g - 1) is the cycle j_i = (k - i·delta) mod Z,
i = 0 to L - 1, of length L. Around coset k the first parity block is

   H_k = c·(... c·(c·e[j_1] + e[j_2]) ...) + e[j_L]       (j_L = k)

   p0[k] = kappa·H_k

   p0[j_i] = c·p0[j_(i-1)] + e[j_i]                       for i = 1 to L - 1

H_k is a Horner sum from H = 0, and kappa exists because (a/b)^L is not 1.
For T = 1 every coset has one element and p0[k] = e[k].

The other parity blocks follow down the dual diagonal. Row r (0 to mb - 2)
has the block u_(r+1) of column kb + r + 1, the block l_r of column kb + r
when r >= 1, and possibly a block of column kb with shift s_f and coefficient
h_f. With mu_r = 1 / u_(r+1), lambda_r = l_r / u_(r+1) (0 for r = 0) and
phi_r = h_f / u_(r+1) (0 when row r has no block in column kb),

   p(r+1)[i] = mu_r·Q_r[i] + phi_r·p0[(i + s_f) mod Z] + lambda_r·p(r)[i]

Row mb - 1 is then met as well, because the weighted sum of all rows is.

8.2 Choice of the solve
-----------------------

Two ways of solving C·p0 = S were weighed. The first keeps the first row of
the inverse circulant for every code slot and forms each symbol of p0 from Z
products. It covers every invertible C, but needs 512 bits per slot (16,384
bits for 32 slots), a circulant inversion over GF(q) in the code table at
commit, and 64 general multipliers with a 64-input adder tree in the encoder.
The second, used here, needs 44 bits per slot, a walk of at most Z cycles at
commit and three constant multipliers per solve stage, and covers every C of
one or two terms after equal shifts are merged. A first parity column of
weight 2 always gives such a C, so does a weight-3 column with two equal
shifts, and a weight-3 column with three distinct shifts is not encodable.

8.3 Stages and sets
-------------------

The work on one codeword is split into the five stages below. Each stage
takes one codeword at a time, in job order, and starts the next as soon as
the previous stage has finished it. The memories of a codeword form a set,
which it holds from the input stage to the end of the output stage. The unit
has ``ENC_SETS`` = 3 sets, so up to three codewords are in flight and the
solve of one codeword runs while its neighbours are in their passes. Three
sets are used rather than two because a codeword holds its set through both
solve stages, which take up to 2·Z cycles together, and with two sets the
interval of some codes with mb = 2 would exceed mb·Z.

The stages and their cycle counts without stalls are listed below. G = Z / 16
is the number of beats per block, and a block of pass 1 costs G cycles, plus
one when its shift is not a multiple of 16 and G > 1.

.. table:: Encoder stages

   ======  ==================================================  ==================
   Stage   Work                                                Cycles
   ======  ==================================================  ==================
   input   DMA read of K/16 beats into the information memory  K/16, as delivered
   pass 1  Q_r into the sum memory, S, row coefficients        block costs + 8
   seed    H_k of every coset into the seed FIFO               Z + 3
   walk    p0 from the seeds                                   Z + 3
   output  DMA write of N/16 beats: information, p0, pass 2    N/16 + 2
   ======  ==================================================  ==================

Back-to-back codewords leave at the pace of the slowest stage, and because a
codeword holds its set from its read command to its last output beat, also
no faster than one every third of that time. Because the row weight is at
most 8 and every column has weight 2 or 3, an encodable code has
nb <= 4·mb, K <= 3·mb·Z and at most 6·mb information blocks. When the DMA
returns the information without gaps within 16 cycles of the read command
and the output is not held back, both limits stay within mb·Z cycles for
every encodable code, which is one circulant row per cycle. The smallest
codes (Z = 16, mb = 2) are the tightest, at 30 of 32 cycles. At the top level
the read latency depends on the other DMA traffic, so the interval is
measured on back-to-back encode jobs with no decode traffic. For the reference
code (Z = 64, mb = 3, six information blocks) the stages take 12, at most 38,
67, 67 and 26 cycles, so codewords leave about every 70 cycles against a
bound of 192. ``make test-enc_smoke`` (seed 1, read data and output without
stalls) measures 745 cycles between the first and the twelfth result of
back-to-back reference codewords, 68 cycles per codeword.

The input stage issues the read command of the next codeword as soon as a
set is free, so the read latency of one codeword overlaps the input of the
one before. The seed stage may begin the next codeword while the walk stage
finishes the current one.

8.4 Pass 1
----------

The rows of the code are read through the code-table port (section 8.8), one
request per block row, from the cycle the job is accepted, with up to
``ENC_CT_PENDING`` = 2 requests outstanding and two responses buffered, so
they wait for pass 1 rather than pass 1 for them. A row preparation of three
stages finds, among the
row's ports, the information blocks (the ports with column below kb, which
come first because ports are in column order), the blocks of columns kb,
kb + r and kb + r + 1, and forms w_r, mu_r, lambda_r and phi_r through the
log and antilog tables of ``bxb_gf_tables_pkg``. log w_r is kept as a running
sum modulo q - 1 of log u_r - log l_r. mu_r, lambda_r, phi_r and s_f go into
the set's row coefficient table for the output stage.

For each information block (column j, shift s = 16·sh + sl) pass 1 reads the
information words of the column in the order W(sh), W(sh + 1), and so on,
where W(v) is word j·G + (v mod G). Group g (checks 16·g to 16·g + 15) needs
lane k = symbol k + sl of the 32 symbols of W(sh + g) followed by
W(sh + g + 1), so consecutive groups share a word and a block takes G reads,
or G + 1 reads when sl is not 0 and G > 1. With G = 1 both words are the same.
The 16 symbols of a group are multiplied by h through the constant-multiply
matrix of ``bxb_perm`` (columns h·alpha^k, applied as an XOR network) and
added into one of G accumulators. At the last block of the row the result
Q_r[g] is written to the sum memory and w_r·Q_r[g] is added into S[g]
(written for r = 0). The pipeline has a read stage, a data stage that rotates
and multiplies, an accumulate stage that writes the sum memory and an S
stage, so pass 1 ends 4 cycles after its last read. The preparation passes
one row per cycle, and a row waits in its output register until pass 1 has
issued the last read of the row before.

The information memory has one read port. The output stage has priority on
it, and a pass 1 read that loses the port is retried in the next cycle.

8.5 Solve
---------

The seed stage walks the cosets k = 0, 1, ... until Z symbols have been
visited. Each cycle it forms the next index j_i (one subtraction modulo Z),
reads S at (j_i - tau) mod Z, multiplies by beta and updates
H = c·H + e. At the end of a coset it pushes H_k into a 4-entry seed FIFO,
and it stalls rather than overflow the FIFO. The walk stage takes the seeds
in order. For each coset it writes p0[k] = kappa·H_k and then p0[j_i] for
i = 1 to L - 1 from the same sequence of e, one symbol per cycle. Each stage
has its own read port on S and its own constant matrices for c, beta and
kappa, built at the start of a codeword. The loop path of both stages is one
constant multiply and one XOR.

A codeword whose pass 1 was skipped (section 8.9) is skipped by both stages,
and no seed is pushed for it.

8.6 Output and pass 2
---------------------

The output stage starts a codeword once its walk has finished. It issues one
write command of N/16 beats at the codeword address and streams the beats
below, one per cycle, into a 4-entry FIFO in front of the DMA. A beat is
issued only with room for it in the FIFO, so the stream has no gap while the
DMA takes beats.

#. K/16 words of the information memory.
#. G words of p0.
#. For r = 0 to mb - 2 and g = 0 to G - 1, beat g of p(r+1).

Beat g of p(r+1) is computed from word r·G + g of the sum memory, the
window of p0 rotated by s_f (built from two words of p0 like the pass 1
groups) and beat g of p(r) from the previous row, which is kept in a G-entry
history. The row coefficients give the matrices of mu_r, phi_r and lambda_r.
Beat g of row r + 1 uses the history entry written G cycles before, so the
recursion is one constant multiply and one XOR per cycle even at G = 1. After
the last beat the set is free for the input stage, and the job waits in a
4-entry result FIFO for the write response.

8.7 Memories
------------

The memories of the encoder are listed below for the default build, with all
three sets. K is at most 432 and mb·Z at most 560.

.. table:: Encoder memories

   =====================  ===================  ===========  ==============================
   Memory                 Organization         Bits         Storage, ports
   =====================  ===================  ===========  ==============================
   Information            3 x 27 words x 128   10,368       RAM (bxb_ram_1r1w), 1R1W
   Sums Q_r               3 x 35 words x 128   13,440       RAM (bxb_ram_1r1w), 1R1W
   Weighted sum S         3 x 64 x 8           1,536        flops, 1 word RMW, 2 symbol R
   First parity p0        3 x 64 x 8           1,536        flops, 1 symbol W, 2 word R
   Row coefficients       3 x 12 x 30          1,080        flops
   Seed FIFO              4 x 8                32           flops
   Output FIFO            4 x 129              516          flops
   =====================  ===================  ===========  ==============================

8.8 Code-table data
-------------------

The encoder reads the code table through its own request port, one block row
per request (``enc_ct_req_t``: code, slot, row). The response
(``enc_ct_rsp_t``) carries the slot's ``code_info_t``, the same
``row_info_t`` that the scheduler reads, and the slot's solve constants
(``enc_solve_t``). Requests use valid/ready. Responses come back in request
order with ``ct_rsp_valid`` and no ready, one or more cycles after their
request. The encoder never has more than ``ENC_CT_PENDING`` = 2 requests
without a response and always accepts a response. The scheduler and the
encoder share the read port of the row table, and the scheduler is served
first: ``enc_req_ready`` is low in every cycle with a scheduler request, and
an accepted encoder request is answered two cycles later (section 7.9).

``bxb_codetab`` derives the encodable flag and the solve constants of a slot
during its validation, in hardware, after the checks of the interface
specification, section 5.3, have passed. The steps below use the log and
antilog tables of ``bxb_gf_tables_pkg``. Logs are kept modulo q - 1, and the
antilog table of 512 entries takes a sum of two logs without a modulo.

#. While the block pass writes the row table (one block per cycle), each
   block of column kb is recorded as a first-column entry (row, shift,
   log h), at most three. A block of column kb + t (t >= 1) must have shift 0
   and row t - 1 or t, and its log h is recorded as log u_t or log l_t.
   Column kb + t must have weight 2, which the column pass already knows.
   Any other case clears the flag.
#. log w_0 = 0 and log w_t = log w_(t-1) + log u_t - log l_t, one row per
   cycle (mb - 1 cycles).
#. For each first-column entry, the product w_r·h is antilog(log w_r + log h),
   one entry per cycle. Entries of equal shift are added and zero sums are
   dropped, which gives T, a, b and their shifts. These terms are registered,
   and their logs are taken in the next cycle (5 cycles in all). T = 0 or 3
   clears the flag. T = 1 sets the constants of the T = 1 column of the table
   in section 8.1.
#. For T = 2, log c = log a - log b, log beta = -log b, tau = sb and
   delta = sa - sb are set, and a walk finds L and log c^L: from v = delta, L = 1, e = log c, each
   cycle sets v = (v + delta) mod Z, L = L + 1 and e = (e + log c) mod (q - 1),
   until v = 0 (at most Z - 1 cycles).
#. e = 0 means c^L = 1 and clears the flag. Otherwise kappa is
   antilog(-log(1 + antilog(e))) (2 cycles).

The constants and the flag are written to the slot under validation, which
is the inactive one, and take effect with the active bit in the cycle the
validation ends, with the same busy rules as the row table. A slot that fails
validation is not encodable. The lookup of descriptor validation reports the
flag of the active slot in ``code_info_t.encodable``, and ``CT_ENCODABLE``
shows it for every code.

``bxb_codetab_enc`` runs steps 2 to 5 in the states listed below. The unit
starts in ``ENC_IDLE`` in the cycle of ``VAL_ROWS_END`` and raises ``done``
as it returns there. The merge and the order of the terms are registered in
``ENC_MERGE`` and their logs taken in ``ENC_LOG``, because the merge, the
order and the log table lookup together do not fit the 2.5 ns clock. In
``ENC_PRODUCTS`` the log sums of all first-column entries are formed side by
side, and a one-hot select that steps with the entry index passes the sum of
the entry in turn to the single antilog table. This keeps the entry index off
the path into the table.

.. table:: Solve states

   ==================  ===============================================  ===================
   State               Work                                             Cycles
   ==================  ===============================================  ===================
   ``ENC_IDLE``        takes the structure flag at the start            1
   ``ENC_WEIGHTS``     log w_t, one row per cycle                       mb - 1
   ``ENC_PRODUCTS``    w_r·h of each first-column entry                 1 to 3
   ``ENC_MERGE``       merge of equal shifts and order of the terms     1
   ``ENC_LOG``         log a and log b, T = 0 or 3 clears the flag      1
   ``ENC_SETUP``       constants of T = 1, or c, beta, tau and delta    1
   ``ENC_WALK``        coset walk to L and log c^L                      L - 1, T = 2 only
   ``ENC_INVERT``      test of c^L = 1 and 1 + c^L                      1, T = 2 only
   ``ENC_KAPPA``       kappa                                            1, T = 2 only
   ==================  ===============================================  ===================

Counted from ``VAL_ROWS_END`` to ``VAL_DONE``, both included, the solve adds
at most mb + Z + 9 cycles, reached at T = 2 with three first-column entries
and L = Z. The block passes before it, from ``VAL_HEADER`` to the end of
``VAL_ROWS``, take 2·blocks + nb + 4 cycles when no host read takes the read
port of the window. Every host read of a block word during the block passes
delays them by one cycle, and a read at any other time delays nothing. With
R such reads a validation runs within 2·blocks + nb + mb + Z + 13 + R
cycles, against the 2·blocks + nb + mb + Z + 24 + R cycles of the interface
specification, section 5.3.

Host reads are not held back for validation. The window RAM has one read
port, and ``bxb_regs`` decides a window read one cycle ahead and takes the
word at a fixed cycle (section 7.5), so serving validation first would need a
stall path through the AXI4-Lite read channel, and a second read port would
double the 24 macros of the window. ``bxb_regs`` performs one register read at
a time, so host reads can never starve the validation.

8.9 Jobs, aborts and errors
---------------------------

``bxb_regs`` hands validated encode jobs (``enc_job_t``) to the encoder from
the same dispatch queue as decode jobs, in sequence order. The encoder
accepts a job whenever a set is free. Between acceptance and its result a job
is in one of the places below.

.. table:: Encode job places

   ==============  ===========================================================
   Place           Work
   ==============  ===========================================================
   reading         information read command issued or its beats arriving
   encoding        pass 1, seed or walk, or waiting for the next stage
   writing         codeword beats streamed, waiting for the write response
   ==============  ===========================================================

An abort (``abort_valid`` with the job's sequence number) marks a job that is
reading or encoding. The information read still runs to its end, pass 1 and
the solve skip the job if the mark is set when pass 1 would start, and the
output stage writes nothing for a marked job and reports ``ST_ABORTED``.

A job aborted while it waits at the port arrives with ``job_aborted`` high.
It is marked at the take and issues no information read. Its set passes the
read stage once every beat of the jobs before it has arrived, so that no beat
can be counted against it, and it then follows the marked jobs above. The
abort cannot come through ``abort_valid`` instead, because the read command
of a job can leave in the cycle after its take. An
abort that arrives in or after the cycle in which the output stage takes the
job is ignored. A read error on any information beat is handled in the same
way and reports ``ST_BUS_ERR``, and the abort takes precedence. A write
response with an error reports ``ST_BUS_ERR`` after every beat has been
written. Results leave in job order with valid/ready, each after the write
response of its codeword when one was written.

8.10 Ports
----------

The ports of ``bxb_enc`` are listed below. Its parameters are ``CFG``
(``cfg_t``) and the types ``job_t``, ``result_t``, ``ct_req_t``, ``ct_rsp_t``,
``dma_cmd_t``, ``dma_rdata_t``, ``dma_wdata_t`` and ``dma_wrsp_t``, whose
defaults are ``enc_job_t``, ``enc_result_t``, ``enc_ct_req_t``,
``enc_ct_rsp_t`` and the DMA client structs of ``bxb_pkg``. Every valid/ready pair follows the usual rule
that valid, once high, stays high with its payload unchanged until ready.

.. list-table:: bxb_enc ports
   :header-rows: 1
   :widths: 34 8 14 44

   * - Port
     - Dir
     - Type
     - Timing
   * - ``clk``, ``rst_n``
     - in
     - logic
     - ``rst_n`` asynchronous, active low
   * - ``job_valid``, ``job_ready``
     - in, out
     - logic
     - ready while a set is free
   * - ``job``
     - in
     - enc_job_t
     - with ``job_valid``
   * - ``job_aborted``
     - in
     - logic
     - with ``job_valid``, high for a job aborted while it was offered
   * - ``abort_valid``, ``abort_seq``
     - in
     - logic, 8 bits
     - one-cycle pulse naming a sequence number
   * - ``ct_req_valid``, ``ct_req_ready``
     - out, in
     - logic
     - code-table row request
   * - ``ct_req``
     - out
     - enc_ct_req_t
     - with ``ct_req_valid``
   * - ``ct_rsp_valid``, ``ct_rsp``
     - in
     - enc_ct_rsp_t
     - in request order, one or more cycles after the request
   * - ``rd_cmd_valid``, ``rd_cmd_ready``
     - out, in
     - logic
     - one command of K/16 beats per job
   * - ``rd_cmd``
     - out
     - dma_cmd_t
     - information address and beats
   * - ``rd_data_valid``, ``rd_data_ready``
     - in, out
     - logic
     - ready high except in reset
   * - ``rd_data``
     - in
     - dma_rdata_t
     - beats in order, ``err`` per beat
   * - ``wr_cmd_valid``, ``wr_cmd_ready``
     - out, in
     - logic
     - one command of N/16 beats per codeword written
   * - ``wr_cmd``
     - out
     - dma_cmd_t
     - codeword address and beats
   * - ``wr_data_valid``, ``wr_data_ready``
     - out, in
     - logic
     - beats in order, ``last`` on beat N/16 - 1
   * - ``wr_data``
     - out
     - dma_wdata_t
     - 16 symbols per beat, symbol n in byte n mod 16
   * - ``wr_rsp_valid``, ``wr_rsp_ready``
     - in, out
     - logic
     - one response per write command
   * - ``wr_rsp``
     - in
     - dma_wrsp_t
     - ``err`` when any burst of the command had an error
   * - ``result_valid``, ``result_ready``
     - out, in
     - logic
     - results in job order
   * - ``result``
     - out
     - enc_result_t
     - sequence number and status

No port accepts a transfer during reset or in the cycle reset is released:
``job_ready``, ``rd_data_ready`` and ``wr_rsp_ready`` are low, and no valid
output is high. Reset empties every set, stage and FIFO. The memories keep
their contents, which are never read before they are written for a codeword.

9 Symbol soft output
====================

A decode job with ``SYM_OUT`` receives the extrinsic list E(n) of every
symbol (algorithm specification, extrinsic symbol lists). The decoder forms
the lists in a soft pass after its last iteration, stores them in the decode
half of the intrinsic memory, and the output stage reads them out while the
next frame decodes from the other half. The units that take part are listed
below.

.. table:: Units of the symbol output

   ==================  ==============================================================
   Unit                Part
   ==================  ==============================================================
   bxb_regs            ``SYM_OUT``, ``sym_k`` and ``sym_addr``, validated in steps 1 and 3
   bxb_sched_frame     soft pass state, owner flags of the intrinsic halves
   bxb_sched_soft      soft group issue, pass 2 hold, write delay line
   bxb_perm            soft VNU requests, soft beats kept from the multiply
   bxb_vnu             soft mode of the merge and union networks, output gamma
   bxb_msgmem          one intrinsic RAM per half, soft beat register, soft write and readout ports
   bxb_sched_out       readout, record formatter, symbol output write client
   bxb_load            claim and release of the load half, trailing gate
   ==================  ==============================================================

9.1 Soft pass
-------------

A frame whose job has ``SYM_OUT`` enters the soft pass once it has drained,
after an early stop or at its iteration limit. Group a (a = 0 to N/16 - 1)
reads node index a in every bank, so lane k takes node 16a + k, the read
shifter rotates by 0 and no multiply by h applies, because the stored
messages are in the variable-node domain. Pass 1 reads edge slots 0 and 1 of
the node as V1 and V2. The VNU merges them and passes the merged list
through its union network with the merged gamma forced above every merged
value and a channel record of 0, so no intrinsic candidate is kept ahead of a
merged one and the latency stays ``VNU_LATENCY``. The count of the output is
the number of merged entries kept, at most nm, and the VNU forms the gamma of
the output list in the cycle after each beat. ``bxb_msgmem`` registers each
soft beat once so that it meets its gamma and writes entries, count and gamma
into the decode half of the intrinsic memory, and ``bxb_perm`` keeps the beat
from the multiply. Count and gamma sit in the low bits of the channel record
of the word.

A node of a weight-3 column takes a second pass. Pass 2 reads the stored
pass-1 list from the intrinsic word as V1, with its count from the record,
and edge slot 2 as V2, and writes the final list over the first. Pass 2 runs
over the weight-3 indices after pass 1 of every index has been issued. The
hazard tracker holds it until pass 1 of the same index has written, because
the soft group sets the pending bits of index a in every bank at issue and
its last soft write clears them. The write request of a soft beat comes from
a delay line in ``bxb_sched_soft`` matched to the fixed read, VNU and write
latency, so the group tag is not widened.

The soft pass ends when every issued soft group has written. Only then does
the frame record reach the output stage and may the next frame start. An
abort of the job during the soft pass stops further soft issue, and the
frame ends with the aborted status once the issued groups have written. An
abort between the stop of a flagged frame and its soft pass skips the soft
pass and also ends the frame aborted, because its output has not been
formed yet. A frame without the flag ignores an abort after its stop, as
before.

9.2 Owner flags of the intrinsic halves
---------------------------------------

Each half of the intrinsic memory carries the flags below. Each flag has one
writer, so that events on one half in the same cycle compose.

.. table:: Owner flags of one intrinsic half

   ================  ======================  ==================================================
   Flag              Values                  Changes
   ================  ======================  ==================================================
   ``load_owner``    none, loading, full     ``load_claim`` sets loading, ``load_release``
                                             returns none, ``load_done`` sets full, frame
                                             start returns none
   ``readout_busy``  0, 1                    set when a frame leaves its soft pass not
                                             aborted, cleared by the end of its readout
   ================  ======================  ==================================================

The decode half is owned by the frame control from its start to its record.
A load may claim the load half when its ``load_owner`` is none, even while
the half is still read out. Symbol n of that load then enters the intrinsic
unit only when the readout has read every word of symbol n, because
``load_limit`` follows the readout position of that half (``sym_pos`` while
the output stage reports ``sym_active`` on that half, 0 while it is still on
an earlier frame, and all ones when the half is not read out). A frame
starts only on a half that is full and not read out.

A job with ``HARQ_OUT`` is taken only when the load half is not read out.
The DMA issues a write burst once its client offers the first beat, so a
soft output burst of such a job that waits on the trailing gate would hold
the W channel in front of the readout bursts that the gate waits on.

Every end of a job releases what it holds, as listed below.

.. table:: Releases of the intrinsic half

   ===========================================  ===========================================
   End of the job                               Release
   ===========================================  ===========================================
   abort or read error in the load stage        ``load_release`` once the intrinsic unit
                                                is idle
   abort during decode or the soft pass         no readout, the half is free at the record
   job without ``SYM_OUT``                      the half is free at its record
   readout end, also after a decision or        ``readout_busy`` cleared
   symbol output write error
   ===========================================  ===========================================

9.3 Readout
-----------

The output stage issues the symbol output of a flagged frame as one command
of N·S/16 beats at ``sym_addr`` on write client 4 once its decision command
has been accepted, with S = 16·ceil((2 + 2K)/16) bytes per record. The two
commands then stream side by side, and the DMA issues bursts of both, each
burst's W beats whole and in AW order. The stage reads the records in symbol
order, word 0 of every symbol and word 1 when K > 16, from the
readout port of the message memory, and forms each beat from the count, the
gamma and the first K entries, with the entries beyond the count and the
padding written as 0. Reads are issued only with room in the output FIFO, so
a stalled W channel loses no word. The readout always streams every beat,
also after a write error, so that its end releases the half. The result
waits for the responses of both commands.

9.4 Budget
----------

The soft pass takes N/16·B cycles for pass 1, the same again for the
weight-3 share in pass 2, and about 18 cycles of read, VNU and write
latency. The reference code (N = 384, nm 16, all columns of weight 2) takes
about 42 cycles, and N = 576 at nm 32 with every column of weight 3 about
162. At K = 16 the reference frame writes 384 records of 48 bytes, 1,152
beats (18,432 bytes), which the output stage streams at one beat a cycle
while the W channel accepts them. The measured figures are given in the
verification specification.
