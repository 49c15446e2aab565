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

2.2 CNP
-------

``bxb_cnp`` holds 16 CNP lanes. A check enters as dc messages in port order,
each message in consecutive beats and the whole check in consecutive cycles,
with ``check_ctl_t`` and a tag. The scheduler holds ``bxb_pkg::CNP_CHECKS``
credits and starts a check only with a credit in hand. A credit returns
(``credit``, one cycle pulse) when the last output beat of a check has left.
Outputs leave with valid/ready, all lanes aligned, checks in input order, the
ports of one check in any order and the beats of one port consecutive.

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

   ====================  ========================  =========  ==========  ==============
   Memory                Organization              Word       Storage     Ports
   ====================  ========================  =========  ==========  ==============
   Edge messages         3 RAMs of 48 words        208 bits   RAM         1R1W each
   Edge counts           3 x 24                    6 bits     flops       2R1W
   Intrinsic lists       1 RAM, 2 halves of 72     208 bits   RAM         1R1W
   Channel records       2 halves of 36            49 bits    flops       1R1W
   Decisions             2 halves of 36            8 bits     flops       1R1W and 16R
   ====================  ========================  =========  ==========  ==============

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

A decode read and a decode write of the same RAM word in one cycle never
occur, because a node is read only after the write of its previous group has
cleared its pending bit. An assertion checks this, and another checks that no
edge RAM of a bank receives two reads in one cycle. The edge memory is never
cleared. Slots from an earlier frame are marked absent by the scheduler in
the first iteration, and the decoder core drives absent slots to the VNU as
empty messages with count 0.

3.3 Halves
----------

The intrinsic lists and channel records have a load half and a decode half,
and the decisions have a decode half and an output half. The single bit
``half`` names the decode half of both, and the load half is its complement.
The output stage names its own half. ``half`` flips when a frame starts, and
the decisions of the new decode half are cleared in the following cycle,
because a node that has not been decided in a frame counts as 0.

4 Permutation
=============

``bxb_perm`` contains the two cyclic shifters of the memory interface and the
multiply and divide by h. The shifters are logarithmic, with one stage of 2:1
multiplexers for each bit of the rotation. On the read side lane k takes bank
(k + s) mod L, and on the write side bank b takes lane (b - s) mod L.

Multiplication by a constant is linear over GF(2), so each entry is multiplied
by an m x m bit matrix whose column k is c·alpha^k. Column 0 is h for the
multiply and h^-1 for the divide, which is read from the antilog table at
(q - 1) - log(h). Each further column is the previous one times alpha, which is
a shift and a conditional XOR with the primitive polynomial. The matrix is
built once per beat from the coefficient of its port and applied to all 16
entries of every lane, and for the divide also to the decision. The pipeline
depths are fixed, and the scheduler tracks them in lockstep.

.. table:: Permutation pipelines

   ==========  ================================  =========
   Path        Stages                            Latency
   ==========  ================================  =========
   Read        shift to lanes                    1
   Multiply    matrix, apply                     2
   Divide      matrix, apply, shift to banks     3
   ==========  ================================  =========

5 Schedule
==========

``bxb_sched`` issues the groups of each layer in order and the layers of each
iteration in order. A group is issued when every condition below holds in the
same cycle.

* The frame runs, the iteration limit has not been issued and no stop is set.
* The candidate group has its placement and node mask ready (4 cycles after
  the previous issue).
* A CNP credit is in hand (4 after reset).
* At least nm + 4 cycles have passed since the previous issue.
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

6 Frame control
===============

A frame passes three stages, load, decode and output, each with its own
memory half. ``bxb_sched_frame`` owns the decode stage and the halves. The
handshake with the load path and the job source is listed below.

.. table:: Frame handshake

   ===============  ======  ===================================================================
   Signal           Dir     Meaning
   ===============  ======  ===================================================================
   load_free        out     the load half may be written
   load_done        in      one-cycle pulse, the load half now holds a complete frame
   job_valid/ready  in/out  the job of that frame, accepted in the cycle the frame starts
   abort_valid      in      abort of the job with sequence number abort_seq
   result_valid     out     result of a frame, in start order, with valid/ready
   ===============  ======  ===================================================================

The load path writes the load half only while ``load_free`` is high and
pulses ``load_done`` once the last beat is written. The job source presents
the job of a frame only when that frame has been loaded in full, so a job
whose load failed or was aborted never reaches the decoder. A frame starts
when a job is presented, the load half is full, the previous frame has
drained and the output stage no longer reads the decision half that the new
frame will decode into. In that cycle ``half`` flips, so the loaded half
becomes the decode half and the load path can begin the next frame at once.

The frame then reads its mb rows from the code table, one request per cycle,
into a row table and the column table. Issue begins when the last row has
arrived. An abort that names the decoding job during the sweep or the
iterations stops the frame as a squash does, and the result carries the
aborted status. An abort after the frame has stopped is ignored.

6.1 Output stage
----------------

``bxb_sched_out`` takes one finished frame at a time. For a frame that was not
aborted it issues one DMA write command of N/16 beats at the decision address
and streams the decisions, one byte per symbol and 16 symbols per beat, through
a 4-entry FIFO. While streaming it packs the information bits, 2m bytes per
beat, and updates the CRC-32 with up to four 32-bit steps per beat, leaving
out the last four information bytes, which it keeps as the received value.
The result is reported after the write response. The status follows the
precedence aborted, bus error, decode failure, CRC failure, success, and the
CRC flag reports the comparison whenever the job asks for it.

7 Top level and job flow
========================

``bxb_top`` holds the reset synchronizer and the units of section 1, all
connected by name. The top-level ports are those of the interface
specification, section 1. The AXI4-Lite addresses reach ``bxb_regs`` with
their low 16 bits, of which the register file decodes bits [11:2].
``bxb_load`` controls the load stage and merges the results of the load
stage and the decoder, and a skid register sits between ``bxb_ratemat`` and
``bxb_intrinsic``. Every unit is reset by the synchronized reset, which is
released two clock edges after ``rst_n``, and each unit keeps its ready and
valid outputs low for one further cycle.

7.1 DMA clients
---------------

The DMA clients are listed below. The client index is the AXI ID of its
bursts. The encoder is not built in this version, so its clients are tied to
idle and never issue a command.

.. table:: DMA clients

   ==========  ======  =====================  ===============================
   Direction   ID      Client                 Unit
   ==========  ======  =====================  ===============================
   read        0       descriptors            bxb_regs
   read        1       LLR buffer             bxb_ratemat
   read        2       soft input buffer      bxb_ratemat
   read        3       codeword input         encoder, tied off
   write       0       soft output buffer     bxb_ratemat
   write       1       decisions              bxb_dec
   write       2       codewords              encoder, tied off
   write       3       completion records     bxb_regs
   ==========  ======  =====================  ===============================

``bxb_dma`` holds a soft input read while a soft output write is
outstanding, for the client pair named by ``SOFT_RD_CLIENT`` and
``SOFT_WR_CLIENT``. Only the three clients of the rate matcher are ever
aborted.

7.2 Stages
----------

``bxb_regs`` counts a job in flight from its descriptor read to the write
response of its completion record, and allows four. Between validation and
its result a decode job sits in one of the places below. The load, decode
and output places hold one job each.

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
commands, combines the soft values and sends one channel record per symbol
through the skid register to ``bxb_intrinsic``, which writes the lists and
records into the load half. When the rate matcher reports the end of the load
and the intrinsic unit is idle, ``bxb_load`` pulses ``load_done`` and
presents the job to ``bxb_dec``. The decoder takes it when the frame starts,
``load_free`` rises one cycle later and the next job can begin to load. The
load of job n+1 therefore overlaps the decode of job n, and the output stage
writes the decisions of job n-1 from its own half at the same time.

7.3 Results
-----------

``bxb_regs`` takes results on two ports with no backpressure, each a
``result_t`` with the job's sequence number. Port 0 carries the decoder's
results and port 1 those of jobs that end in the load stage. ``bxb_load``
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
   soft_written      soft output written in full with OKAY                same
   ================  ===================================================  ===================================

A job whose LLR or soft input read returned an error is not handed to the
decoder. Its soft output, if requested, is still written in full and its
result reports ``ST_BUS_ERR`` with ``soft_written`` 0.

7.4 Abort
---------

``bxb_regs`` sends an abort once, as ``abort_valid`` with the sequence
number, for a job that it has dispatched. ``bxb_load`` and ``bxb_dec`` both
see it, and each acts only on a job that it holds. The outcome in each place
is listed below.

.. table:: Abort by place

   =====================================  =================================================================
   Place of the job                       Action
   =====================================  =================================================================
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

8 Encoder
=========

The encoder is not built, and the code table reports every code as not
encodable. The plan keeps two passes of one circulant row per cycle with
double-buffered information and check memories. Between them a solve stage
recovers the first parity block p0 from the weighted row sum S = C·p0, where
C is the circulant left on the first parity block. Commit derives the first
row of the inverse circulant, and the solve stage forms each symbol of p0 as
the sum of Z products of that row with S, pipelined and double-buffered so
that it finishes within the row count of one codeword.
