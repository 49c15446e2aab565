==============================
Bixbyite-NBLDPC Design Review
==============================

The architecture was reviewed before design work by reviewers who took no part
in it and worked concrete cases through it. A second review of the plan added
the cases DR-12 to DR-17, and a review of the encoder design, which worked a
dv = 2 code, a weight-3 code and a singular first-parity circulant through it,
added DR-18 and DR-19. The ring storage of the CNP was reviewed the same way
before its RTL was written, which added DR-20 to DR-24, and DR-25 reviews a
latency change made for timing. DR-26 to DR-28 review the registered read
and write of the code-table window (microarchitecture, section 7.5), which
was reviewed after its RTL was written. DR-29 to DR-38 review the timing and
clock-gating changes of the scheduler, VNU, code table, message memory and
CNP, each before its RTL was written. DR-39 and DR-40 come from a review of
the bus side after the RTL was written, and DR-41 from the top-level abort
tests. DR-MM-1 and DR-MM-2 come from the review of the min-max check-node
mode in the architecture, and DR-42 to DR-49 from a review of its
microarchitecture (section 2.4) before its RTL was written. DR-50 to DR-57
come from a review of four changes to the microarchitecture (the CNP credit
loop, the registered paths across the CNP control, one more state of the
code-table solve and the split of the CNP lane into leaf modules) before
their RTL was written. DR-58 carries the fix of DR-41 over to encode jobs.
DR-SO-1 to DR-SO-4 come from the review of the symbol soft output in the
architecture, and DR-SO-5 to DR-SO-10 from a review of its microarchitecture
(section 9) before its RTL was written. DR-SO-11 to DR-SO-17 come from a
reading of its RTL for tape-out by a reviewer who took no part in it.
DR-GL-1 to DR-GL-8 come from a review of the move of the gates and registers
of ``bxb_top`` and ``bxb_dec_path`` into the laid-out units, before its RTL
was written. DR-SB-1 to DR-SB-5 come from a review of the base register of
the CNP output select, worked through on a copy of the changed RTL before
it was committed. DR-TR-1 comes from a review, after their RTL was written,
of three restructures for timing that keep every cycle: the drain of the DMA
read (``bxb_dma_rd``), the successor masks of the intrinsic frontier
(``bxb_intrinsic_lane``) and the products step of the code-table solve
(``bxb_codetab_enc``). It worked a grant without a request, two clients on
one head slot, an issue and a release of one slot in a cycle, an abort in
mid-burst, a restarted search, the gated frontier clock, first-column counts
of 0 to 3, the last weight write before the products and a clear during a
solve, and ran each new module in lockstep with its former version. It
found no fault in the logic. Each row below gives the failing case, its severity, the fix now in the
design, and the test or run that covers it. A row whose test does not exist
yet says so.

1 Findings
==========

The findings and their coverage are listed below.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - An early stop squashes groups of the next iteration, their pending bits
       are never cleared, and the next job of the same code waits forever.
       Abort during decode hangs the same way.
     - high
     - A squashed group still passes its write slot and clears its pending
       bits; only its message and decision writes are suppressed. A frame
       starts only with the pipeline drained and the tracker empty
       (assertion).
     - Top-level test ``dr1_early_stop`` (early stop, then a job of the same code) and the scheduler unit test (abort then a job of the same code, squash clearing pending bits); assertion that the tracker is empty at frame start.
   * - DR-2
     - At dc = 8 and nm = 4, U_1 is still needed by the backward chain and the
       decision unit when the input of check c+2 would overwrite it.
     - high
     - Every message sits in an entry-addressed ring, in a block of nm
       rounded up to a power of two at a base per check. Readers release
       blocks through progress pointers, a step starts a check only when
       its output ring has room past every reader, and the input rings are
       covered by credits in ring entries. Depths come from measured
       occupancy (input rings 160, eight rings 128, ten rings 64).
     - CNP unit test: interval over 50 checks per case at nm 4 to 32, every field, dc 4 to 8 and the stall case (``make test-cnp``); assertions that no write lands on an entry a reader still needs, in every ring.
   * - DR-3
     - A short check-to-variable message was read back with stale entries of
       an earlier frame behind its valid ones.
     - high
     - A 6-bit count per edge slot is stored beside the message.
     - Top-level test ``dr3_short``; message memory unit test.
   * - DR-4
     - Swapping whole code-table banks left a code from two commits ago
       active after two partial updates.
     - high
     - Every code has its own two slots, an active-slot bit, a commit mask
       and a busy bit.
     - Top-level test ``code_swap``; code-table unit test (busy-slot SLVERR, commit mask).
   * - DR-5
     - At nm = q an elementary step can give fewer than q distinct symbols,
       so gamma is needed, but its formula took log(q - nm) = log 0.
     - medium
     - Gamma uses the message's own count c, as
       min(31, last + max(0, Lq(q - c) - offset(q, nm))) where last is the
       LDR of entry c - 1. The offset is subtracted, and gamma never falls
       below the last kept entry.
     - ECN, CNP and VNU unit tests at GF(16) with nm = 16; top-level test ``fields``.
   * - DR-6
     - The extraction loop of the elementary step was estimated at 3.9 ns
       against a 2.5 ns clock.
     - medium
     - Sorted frontier, successor sums a cycle ahead, duplicate filter and
       stop after the loop; the step is synthesized and timed alone.
     - ``make synth-ecn``: bxb_ecn alone meets 2.5 ns at the ASAP7 slow corner with 277 ps of slack. The whole CNP lane still misses by 51 ps (known issues).
   * - DR-7
     - A weight-3 first parity column was required, which excluded the
       dv = 2 reference code from encoding.
     - medium
     - The first parity column may have weight 2 or 3. Commit merges its
       weighted blocks of equal shift into the circulant C and marks the
       code encodable when C has one term, or two terms a, b with
       (a/b)^L not 1 (interface, section 5.5). A weight-3 column with three
       distinct shifts is not encodable.
     - The model's encoder encodes the reference code and galois checks H·c = 0 (model tests). ``make test-enc_smoke`` encodes the reference code in bxb_enc and checks H·c = 0 in the testbench. ``make test-enc`` compares every codeword of every field and circulant size with the model, and the top-level ``encode`` test encodes the reference code and a code with a weight-3 first parity column (``gf64_mixed_z32_n384``), refuses one with three distinct shifts (``gf64_w3_z48_n480``), and galois checks H·c = 0 on every codeword written.
   * - DR-8
     - HARQ write-back to the input buffer left it half combined after a read
       error or abort, and a retry counted the first part twice.
     - medium
     - The combined buffer goes to a separate output address, and the
       completion says whether it was written in full.
     - Top-level tests ``bus_errors`` and ``abort`` (input soft buffer compared unchanged); rate-matcher unit test.
   * - DR-9
     - Early stop needed an unchanged decision as well as zero syndromes, so
       a frame corrected in the first iteration ran a second one.
     - medium
     - The syndrome of the stored decisions is kept per check, and the frame
       stops after the first iteration whose syndromes are all zero.
     - Top-level test ``ref_ebn0`` compares iteration counts with the model; model tests.
   * - DR-10
     - The two serial encoder passes gave about 0.45 circulant rows per cycle.
     - low
     - Five stages of one codeword each (input, pass 1, seed, walk, output),
       16 symbols wide, with three sets of information, sum, S and p0
       memories, so the solve of one codeword overlaps the passes of its
       neighbours and every stage stays within mb·Z cycles
       (microarchitecture, section 8.3).
     - ``make enc-rate`` (top-level ``enc_rate``) measures 68.0 cycles per
       codeword of the reference code back to back against the bound of
       mb·Z = 192, and the encoder unit test checks the interval of every
       code against mb·Z.
   * - DR-11
     - The budget assumed three layer boundaries, which does not hold at
       Z = 48.
     - low
     - The reference code is fixed at Z = 64, and the group latency limit at
       Z = 48 is 69 cycles.
     - Top-level test ``throughput``: 2,457.5 cycles per reference frame at 10 iterations (``make test-top_throughput``).
   * - DR-12
     - The first decision write of the next iteration can follow the last
       write of a successful iteration before the zero test has answered, so
       a changed decision is reported as a success that fails the syndrome.
     - high
     - The first write slot of each iteration is held until the zero test of
       the previous iteration has answered.
     - Scheduler unit test (held write slot, syndrome against H at every zero test); top-level test ``ref_ebn0``.
   * - DR-13
     - A chained HARQ job can read a soft buffer whose writes by the previous
       job have no B response yet, and combine stale values silently.
     - high
     - A job's soft-buffer reads are issued only after every soft-buffer write
       of earlier jobs has its B response.
     - DMA unit test (soft input read issued only after the last soft output B response); top-level test ``harq_chain``.
   * - DR-14
     - With the consumer index advanced at dispatch, the host can reuse a slot
       whose job is still in flight, and an abort by ring and slot matches two
       jobs.
     - high
     - The host-visible consumer index passes a slot only after the job's
       completion record is written; dispatch uses a private fetch index.
     - Top-level test ``abort_wrap``; register unit test.
   * - DR-15
     - A shortened symbol is only weighted by its channel record, so strong
       check messages can outvote it and decide a nonzero symbol.
     - high
     - The channel record carries a forced flag. A forced node sends its
       intrinsic list (symbol 0 at LDR 0, all others at 31), which makes the
       decision 0.
     - Top-level test ``short_column``; VNU unit test with forced symbols; model tests.
   * - DR-16
     - The encoder has no step that solves for the first parity block, whose
       inverse circulant is dense.
     - high
     - Seed and walk stages between the two passes solve C·p0 = S as a
       cyclic recurrence of one constant multiply and one XOR per symbol,
       from a Horner seed per coset, with constants derived at commit
       (microarchitecture, sections 8.1, 8.5 and 8.8).
     - ``make test-enc`` and the top-level ``encode`` test include ``gf256_dense_z64_n512``, whose inverse circulant is dense (coset length 64), and the singular case ``gf64_singular_z16_n64``.
   * - DR-17
     - Duplicates in upstream elementary steps stall downstream steps and
       stretch the lifetime of the input rings beyond three messages, so the
       CNP would have to refuse a check.
     - high
     - The scheduler issues against check-table and ring-entry credits, so
       a stalled check delays the next one instead of corrupting it, and the
       rings are sized for the stretched lifetime of the stall case.
     - CNP unit test with duplicate-heavy inputs and the stall case, every entry compared: nm+4 held in every case (``make test-cnp``).
   * - DR-18
     - At the top level the DMA also serves the LLR and soft-buffer reads of
       decode jobs, so with a decode load running and a slow memory the
       information of the next codeword arrives late and the encode interval
       can exceed mb·Z, although the encoder itself keeps one circulant row
       per cycle.
     - low
     - None in the design. The condition on the read latency is stated with
       the rate (microarchitecture, section 8.3), and the throughput target
       is measured on back-to-back encode jobs with no decode traffic, with
       the traffic named in the result.
     - ``make enc-rate`` (top-level ``enc_rate``): 68.0 cycles per codeword of
       the reference code, back to back with no decode traffic.
   * - DR-19
     - Encode and decode jobs leave one dispatch queue in sequence order, so
       an encode job at the head waits for a free encoder set while the
       decoder is idle, and the reverse.
     - low
     - None, because completions must stay in order. The head-of-line wait is
       stated in the interface, section 9.3.
     - Top-level ``encode``: encode jobs of every field mixed with decode jobs
       on both rings, with an abort and bus errors.
   * - DR-20
     - Stall case at the top level (GF(64), dc = 8, nm = 32): four checks
       of credit cover 144 cycles, but the CNP holds a check 144 cycles and
       the scheduler's read pipeline, VNU and multiply add about 21, so the
       scheduler would issue every 41 cycles instead of 36.
     - medium
     - The input rings hold 160 entries (five checks at nm = 32), with a
       base of their own counted modulo 160.
     - CNP unit test measures 145 cycles from first input beat to credit in the stall case; the loop of 166 cycles against 180 is computed, not measured at the scheduler. ``make test-dec_rate`` measures the scheduler with decoded frames at nm = 32 (at most 119 cycles from issue to credit), not the stall case.
   * - DR-21
     - nm = 17 to 25: blocks of 32 leave four checks, 84 cycles of issue at
       nm = 17 against a loop of about 97.
     - medium
     - No change of the block rule (blocks of exact size would put an adder
       or new pointers into the extraction loop). The 160-entry input rings
       give five checks, 105 cycles at nm = 17 against a measured 81 plus 21.
     - CNP unit test at nm 17, 20 and 24 in GF(64) and GF(256) (``make test-cnp``), and the scheduler at the same nm (``make test-dec_rate``, at most 91 cycles from issue to credit at nm = 17).
   * - DR-22
     - The ring depths of 64 held writers whose output feeds the exit of a
       check (F_7, V_4 to V_7, and F_3 through the forward chain), so a
       space wait could delay the credit in the stall case.
     - medium
     - Every ring whose measured occupancy exceeded 64 has 128 entries. The
       first RTL also read V_dc from F_{dc-1} in place, which made the
       output pointer hold the F rings and cut the stall case to one check
       per 51 cycles; f_{dc-1} now writes V_dc as a second writer.
     - CNP unit test stall case at 36 cycles with an issue-to-credit latency within three cycles of a build with every ring at 128 (``make test-cnp``).
   * - DR-23
     - The depths were taken from occupancies measured on the previous
       storage, at other credits, with no occupancy for nm 5 to 16.
     - low
     - Occupancy re-measured on the new storage at nm 4, 8, 12, 16, 17, 20,
       24 and 32 (microarchitecture, lifetimes).
     - CNP unit test with a monitor of the progress pointers; the monitor itself is not part of the suite.
   * - DR-24
     - The decision unit compares the V entry with every entry of the U
       ring (160 comparators per unit) instead of the 32 of one message.
     - low
     - None. Selecting the 32 entries of the block from the ring takes 32
       multiplexers of up to 160 inputs, more gates than the comparators,
       and a registered copy of the block costs 416 flops per unit.
     - Synthesis of one lane (``make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f``): 59,976 flops. In the second run of the lane the path from the U ring symbols through these comparators to the 16-entry group minima is the worst netlist path (−223 ps, +41 ps in the layout estimate).
   * - DR-25
     - The VNU sorting networks were registered every five comparator levels
       for timing, which raises the VNU latency from 8 to 10 cycles. Worked
       through: the scheduler matches VNU outputs by tag, so no count of the
       latency exists outside the package constant. Every group of a layer
       lands two cycles later, so each layer boundary can stall two cycles
       longer (reference code, 3 layers and 10 iterations: about 60 cycles
       per frame against a frame interval of 2,451 and a limit of 4,500).
       The CNP credit loop grows by the same two cycles (scheduler share
       about 21 cycles), which any later sizing of the CNP credits must use.
     - low
     - None needed. ``VNU_LATENCY`` is 10 and the throughput target is
       measured again.
     - ``make test-vnu``, ``make test-top_throughput`` (2,457.5 cycles),
       every top-level test compares each message with the model.
   * - DR-26
     - Reviewed after the RTL was written. In the ASAP7 macro build a reset
       asserted in the cycle in which ``BVALID`` of a ``CT_DATA`` write is
       high cleared the wrapper's pending write enables asynchronously, so the
       word kept its old contents (code 5 word 20 read back 0x00333333 after
       a write of 0x00C3C3C3). The interface performs the write at the edge
       that asserts ``BVALID`` and keeps the window over reset (sections 8
       and 9.1), and the flop build kept the new word.
     - low
     - Fixed. The pending write enables of the wrapper take a synchronous
       reset, so a write performed before reset asserts reaches the macros
       at the next edge.
     - ``make test-prim_ram_1r1w_late_macro`` and the other RAM wrapper
       tests assert reset in the cycle after a write and read the word back.
       The register-port sequence of the review is not in the suite.
   * - DR-27
     - Reviewed after the RTL was written. The wrapper's bypass for a read
       in the cycle after a write of the same word is never used by the code
       table. Every accepted ``CT_DATA`` write advances the ``CT_SEL`` word,
       a read is never performed in the cycle of a write, and a ``CT_SEL``
       write back takes its own cycle, so a read of a written word comes
       three cycles after the write at the earliest. Validation reads only a
       code that has been busy since the cycle after its commit, and a busy
       code refuses writes.
     - low
     - None needed. The bypass keeps the wrapper's port timing for any
       user, and top-level coverage shows it unhit.
     - ``make test-prim_ram_1r1w_ahead_late_macro`` (at least 3·DEPTH reads
       right after a write of the same word). The unreachability in the code
       table was worked through, not measured.
   * - DR-28
     - Reviewed after the RTL was written. Window read decided a cycle
       ahead, worked through with a ``CT_DATA`` read refused with SLVERR
       (word 97, a code past the build), a refused ``CT_DATA`` write (busy
       code, WSTRB not 0xF), a read held back by a write ready in the same
       cycle, two reads with ``RREADY`` low, a ``CT_SEL`` write in the cycle
       before the read, and a read in the cycle a validation ends. Every
       next-state term in ``bxb_regs`` is the update of its register and
       ``bxb_codetab`` uses the next active bit, so the read decided ahead is
       the read performed in each case.
     - low
     - None needed.
     - Assertions in both units compare the read decided ahead with the
       read performed. ``make test-regs`` runs the flop build. The same test
       built for macros passed on seeds 1 to 3 by hand and is not in the
       suite.
   * - DR-29
     - An abort while the new CRC input stage of the scheduler's output holds an information beat would leave the stage valid into the next job, whose CRC then starts from a stale beat.
     - high
     - None needed. Aborted records skip the data state and an abort after the stop is ignored, so the stage is empty at every abort. An assertion checks that the stage is empty at every record and result.
     - Assertion ``a_crc_stage_empty`` in ``make test-top_abort``, ``make test-top_dr1_early_stop`` and ``make test-sched``.
   * - DR-30
     - VNU registers every three comparator levels (latency 10 to 15) grow the pipeline outside the CNP from 21 to 26 cycles. The full-occupancy credit loop at GF(64), nm 17 becomes 107 cycles against a budget of 105, so the scheduler would wait at full occupancy.
     - medium
     - Not adopted. The VNU keeps its stage plan and latency 10, synthesis aims at 0.85 of the period, and the sort keys lose their valid bit.
     - ``make synth-part-bxb_vnu_lane`` and ``make test-dec_rate``.
   * - DR-31
     - A sort key without its valid bit: an empty slot (all ones) would tie with a valid key whose value field is all ones.
     - low
     - None needed. A merge value is at most 62 in 6 bits and a union value at most 310 in 9 bits, so no valid key is all ones. Assertions check it.
     - Assertions ``a_merge_value`` and ``a_union_value`` in ``make test-vnu`` and the top-level tests.
   * - DR-32
     - Code-table row responses two cycles after the request: a frame abort between a request and its response could count the response into the next frame's sweep.
     - high
     - None needed. A sweep starts only from idle and runs to ``table_done`` even after an abort. Assertions check that no response arrives without an outstanding request and that no sweep starts with rows outstanding.
     - ``make test-sched``, ``make test-dec`` and ``make test-top_abort``.
   * - DR-33
     - With two-cycle row responses and two requests outstanding, the encoder can request at most two rows in three cycles.
     - low
     - None needed. The encoder interval stays at 68.0 cycles against mb·Z = 192.
     - ``make enc-rate``.
   * - DR-34
     - Channel records in the intrinsic RAM word: a load aborted after beat 0 of a node leaves the beat-1 word with the record of an older frame.
     - low
     - None needed. A frame reads only nodes that it loaded. A simulation check compares the records of both beats of a node read back to back.
     - ``make test-msgmem`` and ``make test-msgmem_reduced``.
   * - DR-35
     - Decisions behind RAM wrappers: a clear of a half and a decision write in the same cycle, and a read of the old word in the cycle of its write, which only the flop array returns.
     - medium
     - Written flags replace the clear, an assertion keeps a clear and a decision write apart, and an elaboration check keeps the decision RAMs in flops.
     - Assertion ``a_clear_alone`` and the elaboration check, ``make test-msgmem``.
   * - DR-36
     - The look-ahead of a step's next check is registered a cycle early. A flush between the look-up and its use would start a check of a flushed frame.
     - high
     - None needed. The CNP has no flush input and a slot is reused only after its check has ended. Assertions compare the early copy with the table and check that a started check is live.
     - Assertions ``a_ahead_copy`` and ``a_start_live`` in ``make test-cnp`` and ``make test-dec_rate``.
   * - DR-37
     - Decision over the 32-entry window that holds the U block: at nm 4 eight blocks share a window, and entries of other blocks, some being written, must not become candidates.
     - medium
     - The candidate mask covers only the block's own entries.
     - Duplicate-heavy nm 4 cases of ``make test-cnp``.
   * - DR-38
     - Clock gates on data banks: a bank whose gate enable misses a load term (a clear or a first load) keeps a stale word.
     - medium
     - Every gate enable is the old load condition of its bank. Valid bits and control state stay on the free clock with their reset.
     - Unit tests of every gated unit in both simulators, ``make test-prim_clk_gate`` and the elementary-step proof.
   * - DR-39
     - ``IRQ_COUNT`` lowered below the completions already counted, with the timer off: CPL was compared only in a cycle with a new completion, so the pending records were never signalled if no further job completed.
     - low
     - The count and timer events compare against the settings that the edge leaves in the registers, with no new completion needed, so a lowering write sets CPL at its own edge.
     - ``make test-regs``, which reads ``IRQ_STATUS`` in the first response cycle of a lowered ``IRQ_COUNT`` and ``IRQ_TIMER``. The ``lower_count`` round of ``make test-top_irq``, whose interrupt model accepts a setting written with completions pending.
   * - DR-40
     - A size write cleared ``Rn_CONS`` and ``CQ_PROD`` one edge after the write, so a read in the first response cycle returned the old index, and ``STATUS.CQ_FULL`` could read 1 on an empty completion ring.
     - low
     - ``ring_clear`` and ``cq_clear`` are decoded from the write itself and clear the fetch index, the consumer index, the abort masks and ``CQ_PROD`` at the edge that performs it.
     - ``make test-regs``, which reads ``Rn_CONS``, ``CQ_PROD`` and ``STATUS`` in the first response cycle of a size write.
   * - DR-41
     - A decode job aborted while offered to the load stage, before its load started, still read its LLR buffer in one burst. The abort was sent only after the take, and the load stage cleared its abort flag at the take.
     - medium
     - The job table also sends the abort of an offered decode job. The load stage keeps it until the take, so the rate matcher starts aborted and issues no read.
     - Top-level test ``abort_queued`` (``make test-top_abort_queued``, ``make vtest-top_abort_queued``), assertions ``a_abort_before_take``, ``a_offer_abort_kept`` and ``a_offer_abort_start``.
   * - DR-MM-1
     - The plan formed the min-max value a cycle ahead of the extraction loop, but the built step forms successor values inside the loop from the LDRs it reads that cycle. A compare, a select and a mode select on that path add about two logic levels to a loop that closes at 2.5 ns with thin margin in the CNP lane.
     - medium
     - Sum and maximum are built side by side from the same operands, with one final select level driven by the compare and the registered mode. The timing claim stands only after synthesis.
     - ``make synth-ecn`` and the CNP lane synthesis (``make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f``), netlist slack of zero or more with the mode logic in place. Results are in the implementation and sign-off specification, section 7.
   * - DR-MM-2
     - GF(16), nm = 8, A = (0,0)(1,1)(2,2)(3,3)(8,4)(9,5)(10,6)(12,7) and B = (0,0)(1,1)...(7,7) as (symbol, LDR): within 12 extractions EMS emits 5 distinct entries and min-max only 4, because the 4 by 4 rectangle at LDR 3 or less, whose cells give only symbols 0 to 3, comes out first. Shorter outputs stall downstream steps more often, and the ring depths and credit loop were measured on EMS data only.
     - low
     - The CNP rate and ring occupancy are measured in min-max mode with a stall case built for it. nm + 4 is stated for min-max only from those results.
     - ``make test-cnp`` and ``make test-dec_rate`` in min-max mode, with the stall case and the occupancy checks. The case itself is a model test and an ECN unit-test case.
   * - DR-42
     - The mode type gained ``minmax`` while a mode literal in the VNU lane and two testbenches left it out, and the scheduler did not drive it, so the tree did not build.
     - high
     - Every mode literal sets ``minmax``. The frame configuration takes ``minmax`` from the job and the scheduler drives ``mode.minmax`` from it.
     - ``make lint``, ``make elab``, ``make test-vnu``, ``make test-intrinsic``
   * - DR-43
     - The decision unit forms gamma in two places. With only the partial-stage gamma of V switched, gamma of U in the V-read loop stays EMS: GF(64), nm 8, last LDR of U 10, offset_mm 3 gives 10 + max(0, Lq(56) - 3) = 15 where min-max needs 13.
     - medium
     - The check slot's mode reaches the decision unit through the port stage with the offset, and both gammas select on it.
     - ``make test-cnp`` in min-max mode, with V symbols absent from U and decisions compared with the reference
   * - DR-44
     - The plan rested on a model mode, a sweep and a reset table that did not exist yet.
     - medium
     - The model's min-max mode and the generated ``OFFSET_MM_RESET`` come before the RTL that reads them.
     - ``make model-test`` (min-max ECN and gamma), the sweep that writes the package
   * - DR-45
     - The plan left out the register file. The offset decode compares address bits [11:7] with 0x100 and never reaches 0x180, and the second bank needs its reset, read path and refused words.
     - low
     - The plan lists the second bank, selected by address bit 7, with its reset from the generated table, read path and SLVERR words. Interface section 8 says reset restores both tables.
     - ``make test-regs`` and top-level test ``regs``: reset values, every nibble, SLVERR at the refused words, and a write to 0x180 that leaves 0x100 unchanged
   * - DR-46
     - An encode descriptor with ``flags`` = 0x10 would carry ``minmax`` = 1 in its job, although encode jobs ignore ``flags``.
     - low
     - ``minmax`` is set only for decode jobs.
     - ``make test-regs``: an encode job with bit 4 set gives ``minmax`` = 0
   * - DR-47
     - The elementary-step proof states an output entry as the saturated sum of its pair, and its wrapper has no mode, so a min-max check, or a min-max check started while an EMS check ends, was never checked.
     - medium
     - The proof wrapper keeps a free mode per slot with its operands, states the entry as sum or maximum by that mode, and checks that the step's registered mode equals the mode of its current slot. The lane's look-ahead copy assertion covers the mode.
     - ``make formal-ecn-prove``, ``make formal-ecn-bmc``, assertion ``a_ahead_copy`` in ``make test-cnp``
   * - DR-48
     - ``make synth-ecn`` leaves out the ring read that feeds the extraction loop, and the lane's layout estimate had only +8.7 ps. In the VNU the gammas feed a path already trimmed for 2.5 ns, and a select on the result adds a level to both.
     - medium
     - Gamma selects the addend, not the result, so the select sits beside the read of the last LDR. The step merges the maximum's compare select and the mode select into one AND-OR level. Timing is accepted on the lane's netlist and layout estimate and on the full-size VNU lane, not on the step alone.
     - Synthesis of ``bxb_cnp_lane`` and of the VNU lane against the figures before the change
   * - DR-49
     - The plan gave no acceptance rule for the min-max rate. A slower but correct min-max run would fail the rate test, or its check would be loosened without a rule.
     - low
     - The requirement is the EMS one, a check every nm + 4 cycles within the same credit budgets. The stall case is defined (four symbols of a two-dimensional subspace at LDRs 0 to 3 on every input, later entries at LDR 20, GF(64), nm 32), and where it stalls, its interval and cause are reported.
     - ``make test-cnp`` and ``make test-dec_rate`` in min-max mode
   * - DR-50
     - Registered readiness kept the ports of a slot's previous check. A lane clears its ready word only one cycle after arrival, and a slot is present from that cycle, so in a drained CNP a reused slot (check 12 at a frame start) was chosen from the old word, and all its ports left with old V entries before its input had arrived. Registering only the word of the selected slot also let port 0 of the next check leave before its decision.
     - high
     - The AND over the lanes is registered for all 12 slots (``ready_all``), and the word of a slot is cleared in its arrival cycle. Assertion ``a_load_ready`` in ``bxb_cnp`` requires every lane's ready bit of the loaded port and slot.
     - ``make test-cnp`` with ``a_load_ready``, ``a_port_once`` and ``a_check_complete``. The directed checks after reset and the random checks with gaps reuse every slot. The idle-gap runs of the test (verification section 4.6) reuse slot 0 after a gap longer than the CNP latency, before check 12 and check 24 of each run, in both modes and with the arrival from one cycle before to 30 cycles after the last output. On a copy of the control without the clear in the arrival cycle, the first rate case already fails in seed 1 (check 487 in slot 7, issued into the drained CNP). On a copy that omits that clear for slot 0 only, the other cases pass in the simulator at seeds 1 and 2, and the first idle-gap run fails at check 2844.
   * - DR-51
     - A registered ``out_load`` cannot see ``out_ready`` fall (the decoder stalls the CNP output on an early stop), so the lane output registers would overwrite a held beat. Loading only into an empty output register halves the output rate, which at nm 17 and dc 8 needs 32 cycles per check against 21.
     - medium
     - Slot, port and beat sit in select registers, and ``out_load`` is the select valid AND (NOT ``out_valid`` OR ``out_ready``). The path from ``out_ready`` through that gate to the 16 output clock gates is timed in the synthesis of the control.
     - ``make test-cnp`` (random ``out_ready``, ``a_out_stable``, ``a_select_held``), ``make test-dec_rate``, the synthesis of the control in its layout run (``make pnr-cnp_ctl``). ``make test-dec`` stops a frame early while a beat is held (test 8), and fails when no early stop of its vectors holds one.
   * - DR-52
     - At nm 4 and dc 8 the next check arrives in the cycle after the last beat of the previous one, so a lane that delayed only the entries, count and valid would write the last U_8 beat of check c into U_1 at the block of check c + 1, and step b_7 would wait for it forever.
     - low
     - The whole beat record (valid, slot, port, beat index and both bases) is registered once in ``bxb_cnp_ctl``, and the flags, count and entries of each lane beside it in the lane's beat leaf (``bxb_cnp_beat``). The table write, ring clear and ready clear stay in the arrival cycle.
     - ``make test-cnp``, rate cases at nm 4 and dc 4 to 8 with back-to-back checks, ring assertions ``a_beat_fresh``, ``a_write_after_clear`` and ``a_beat_count_in_last``
   * - DR-53
     - The margin argument took an entry i to be emitted by extraction i + 4, but a duplicate uses an extraction without emitting, and a step makes up to nm + 3 of them. In the stall input f_2 makes 12 duplicates before its entry 4. The lag of a step therefore depends on the duplicates, and the argument had no term for space waits.
     - medium
     - The lag of a step is stated as 4 + d cycles, with d the duplicates of its upstream before the entry it needs (d at most 4 in a message of nm entries), and the bound gains one cycle per duplicate beyond four and per space-wait cycle. The bound is shown for messages of nm entries, and the margin for other inputs is given as measured.
     - ``make test-cnp`` rate cases at nm 4, 12, 16, 17, 20, 24 and 32 in both modes, including the stall inputs, and ``make prun-cnp_nm17-1``. The hunt of the CNP test (``make prun-cnp_hunt-1``) shows the bound and the budget exceeded on inputs with many more duplicates (stall, head and back kinds, loops up to 161 against 126 at nm 17), and it is a known failure. ``make formal-ecn-prove`` proves the lag of one step by induction at GF(16) and nm = 4 in both modes: entry k of a check loaded in cycle S is written by cycle S + 2 + k + d + w, with w the cycles without an extraction, each of them a wait for an operand entry at most two beyond the extractions made, and ring space delays only the start (``p_lag``, ``p_pair_written``, ``p_wait``, ``p_start``, verification section 9.2).
   * - DR-54
     - The plan quoted a worst loop of 106 to 109 cycles at nm 17, but the repeated runs had reached latencies of 87 (EMS) and 90 (min-max), and the registered paths add 3 cycles, so the measured margin is smaller than the plan's figures suggest.
     - low
     - The three cycles are counted in the bound and in every measured latency, which are now taken with the 192-entry rings and the registered paths built together.
     - ``make test-cnp`` and ``make prun-cnp_nm17-1`` (both modes, 50 checks per repeat at nm 17)
   * - DR-55
     - The decoder-core testbench kept 160 ring entries and 12 table entries as its own constants, so after the change it would compute five credits at nm 17 and report a correct sixth check in flight as a failure.
     - low
     - The testbench takes ``CNP_ENTRIES`` and ``CNP_CHECKS`` from ``bxb_pkg``.
     - ``make test-dec_rate`` and ``make test-dec_rate_mm``
   * - DR-56
     - An operand-read leaf that takes the rings' full ``ldr`` and ``sym`` arrays of ``U_DEPTH`` entries, with its read index from a register in another leaf, cannot see that the block address of a 64-entry ring is masked to 6 bits. Step f_5 reads F_4 (64 entries) and U_5, so such a leaf builds ``U_DEPTH``-way multiplexers for the rows r, r + 1 and r + 2 and the two look-ahead reads, and its run signs off logic larger and slower than the lane it replaces.
     - medium
     - Each step has one front end (``bxb_cnp_front``) that holds its look-ahead registers, operand base registers, ring choice, fill state and read multiplexers, so no masked register crosses a leaf boundary. The lane passes each operand ring cut to its depth (``A_DEPTH``, ``B_DEPTH``) and the input ring that replaces A or B at dc = k + 1 whole. A read past a ring of power-of-two depth gives zero, as the ring drives those entries. The output register is a leaf of its own (``bxb_cnp_beat``), beside the decode of the input beat.
     - Synthesis of the front end alone at the parameters of step b_2 (``make synth SYN_TOP=bxb_cnp_front SYN_F=rtl/bxb_cnp.f``, 6,523 cells) against the same logic inside the lane (about 5,900 cells a step), layout runs ``cnp_front``, ``cnp_front_fwd``, ``cnp_front_merge`` and ``cnp_beat`` with their routed proofs (``make pnr-NAME``), and the CNP unit test (``make test-cnp``) with the same output before and after the split. Figures are in the implementation and sign-off specification, sections 2.3 and 2.5.
   * - DR-57
     - Besides the look-ahead, operand reads, fill state and output register, the lane formed the write address of every step ring (``slot_base[wr_slot]`` masked to the depth and ORed with the index), the gating of the second writer of V_3 to V_7 (``slot_dc`` compared with k), and the U beat address. Moving only the first four groups leaves table multiplexers in the lane, which then is not instances and wiring only.
     - low
     - The write addresses of a step's output ring and of its second write into V_{k+1}, and the gating of that write by dc, move into the step's front end, which already reads the check table. The U beat decode and address move into ``bxb_cnp_beat``. The ring-side write-port leaf was not used, because it holds no register and so no clock for the layout flow and its proof, and ``bxb_cnp_ring`` is outside this change. The beat address stays out of the input register proposed for the CNP control until that register exists.
     - Synthesis of the lane with its leaves kept and its rings, steps and ports as black boxes: no logic cell outside the instances, only 84 buffers (83 of them on ``slot_base``) and two tie cells. Routed proofs of ``cnp_front``, ``cnp_front_fwd``, ``cnp_front_merge`` and ``cnp_beat`` (``make pnr-NAME``). Figures are in the implementation and sign-off specification, sections 2.4 and 2.5.
   * - DR-58
     - An encode job aborted while offered to the encoder, which holds it off while all its sets are busy, still read its information. The abort was sent only after the take, and the encoder issues the read command in the cycle after the take, before an abort sent then could reach it.
     - medium
     - The job table offers the job's aborted bit with the encode job (``enc_job_aborted``), together with the abort compare of the current cycle, so that a job taken in the cycle of the compare is also handed over aborted. The encoder starts the job aborted and passes it through the read stage without a command once every earlier beat has arrived. The job writes no codeword and completes ``ABORTED`` in its order.
     - ``make test-enc`` (an aborted job offered to full sets, then a normal job), ``make test-regs`` (the offered encode job is handed over aborted), assertions ``a_abort_before_take``, ``a_no_read_aborted`` and ``a_skip_no_beat`` in the encoder, ``a_enc_abort_offered`` and ``a_enc_abort_kept`` in the job table, top-level test ``abort_enc`` (``make test-top_abort_enc``, ``make vtest-top_abort_enc``), which aborts encode jobs in every stage, the cycle of the take included.
   * - DR-SO-1
     - A flagged job A is aborted in its soft pass, so no readout runs. Job C, two places behind, waits to load A's half until a readout that never comes, and every later completion waits behind C. The same hang follows an abort during decode, a decode skipped after an LLR read error and a decision write error.
     - high
     - Each intrinsic half carries owner flags (load owner, readout busy) and the frame control owns the decode half, so a load claims only a half with no load owner and every end of a job releases what it holds, each end listed in microarchitecture section 9.2.
     - ``make test-top_sym_abort`` aborts a flagged job queued, offered, loading, decoding, in its soft pass and in its readout, and gives one an LLR read error, a decision write error and a symbol output write error, each followed by a flagged and an unflagged job that must complete. ``make test-sched_frame`` checks the releases of the owner flags directly.
   * - DR-SO-2
     - GF(16), Z = 16, N = 64, dv = 2, nm 4: the decode drains at cycle 0, the output stage starts then and reads index 0 near cycle 5, but the soft pass writes group 0 near cycle 11, so symbols 0 to 15 go out with their intrinsic lists and channel bits. A code with every column of weight 3 races pass 2 the same way.
     - medium
     - The frame record reaches the output stage only when the last soft write of its frame has landed, so the decisions and the symbol output both start after it.
     - ``make test-top_sym_small`` runs GF(16), Z = 16, N = 64 codes with every column of weight 2 and of weight 3 at nm 4 against the model, and the assertion ``a_node_owner`` in ``bxb_sched`` fires on a pass-2 read before its pass-1 write.
   * - DR-SO-3
     - Reference code, K = 16: flagged job 0, job 1 without the flag stops after 2 iterations, job 2 without the flag must wait for job 0's readout of about 840 cycles before its load, so it loses about 690 cycles, against jobs without the flag losing no cycle.
     - medium
     - The load trails the readout symbol by symbol instead of waiting for its end, the write bursts in flight are stated in the interface specification, and the wait and the readout rate are measured.
     - ``make test-top_sym_mix`` mixes flagged and unflagged jobs with early stops under random B latency and reports the wait of a load that trails a readout, and ``make test-top_sym_throughput`` measures the reference interval with K = 16 against its 4,500 cycles.
   * - DR-SO-4
     - The plan's memory table keeps channel records apart from the intrinsic RAM, so count and gamma of a soft write would meet a channel-record write of the next frame's load in the same lane.
     - low
     - As built, the channel record shares the intrinsic word, and both split per half with the RAM.
     - ``make test-msgmem`` writes soft lists into one half while load beats enter the other in the same cycles, and ``make test-top_sym_small`` counts the loads that trail a soft pass or a readout and fails without them.
   * - DR-SO-5
     - The trailing limit took the readout position of the output stage whatever frame it was on. Z flagged (N 576, K 32) is read out from one half while A flagged stops early in the other and leaves its soft pass. B, trailing Z, starts, and C claims A's half while the position still reads Z's 576, so C overwrites A's unread lists.
     - high
     - The output stage reports the half it reads and whether a readout runs. The limit is the position only for a readout of the load half, 0 while the stage is on an earlier frame, and all ones when the half is not read out.
     - ``make test-sched_frame`` (a stale position of the other half gives a limit of 0), ``make test-sched_sym`` (no word is read below the position) and the assertion ``a_load_limit`` in ``bxb_top``.
   * - DR-SO-6
     - Codes are chosen per job, so a short load (GF(16), N 64) trailing a long readout (N 576, K 32) completes about 2,500 beats before the readout ends. A plan that takes the half as loaded only at the readout end loses the done, and the job never starts.
     - high
     - The load owner of a half becomes full at the load done whatever the readout does, and a frame starts only on a half that is full and no longer read out.
     - ``make test-sched_frame`` (a short load completes during a readout, waits, and starts after the readout end).
   * - DR-SO-7
     - Events on one half meet in one cycle: a claim and the readout end, a release and the readout end, an abort in the cycle of the last soft write. A single state written by all of them gives FREE under a new load, LOADING with no load, or a readout state with no readout, each a hang.
     - high
     - The state is split into flags that each have one writer (load owner, readout busy, frame state), and the record's aborted bit and the readout flag come from one registered decision.
     - ``make test-sched_frame`` forces each of the three meetings in one cycle.
   * - DR-SO-8
     - The DMA issues a write burst once its client offers the first beat, and W beats follow AW order. A job with HARQ_OUT trailing a readout offers a soft output burst whose later beats wait on the trailing gate, which waits on readout beats queued behind that burst, so both stop.
     - high
     - A job with HARQ_OUT is taken only when the load half is not read out.
     - The assertion ``a_take_free`` in ``bxb_load``. The random test (``make test-top_random``) draws HARQ_OUT and SYM_OUT per job. ``make test-top_sym_mix`` offers a HARQ_OUT job right behind a flagged job while the readout of the job ahead of that one runs in its load half, and checks that its load starts no earlier than that readout can end and that it and the jobs around it match the model without a watchdog.
   * - DR-SO-9
     - The plan's budget took nm 12 for the reference code, counted a second pass for a code of weight-2 columns and kept about 13 KB a frame, where the stride gives 18,432 bytes.
     - low
     - The budget is restated with nm 16, no second pass and 1,152 beats a frame, and each figure names the target that measures it.
     - ``make test-top_sym_throughput`` measures the reference interval with K = 16.
   * - DR-SO-10
     - A job without the flag after a flagged one starts only after that job's soft pass, and its decisions and completion wait behind the readout in the one-frame output stage, so its timing is not that of today.
     - low
     - The claim is restated as measured figures: the start delay and the output wait behind a readout.
     - ``make test-top_sym_mix`` and ``make test-top_throughput`` (the interval of jobs without the flag).
   * - DR-SO-11
     - Section 9.3 of the microarchitecture had the decisions of a flagged frame written first and then the symbol output. The RTL issues the symbol command once the decision command is accepted, and both stream side by side.
     - low
     - Section 9.3 states the RTL's order. Only the text changed.
     - Read against ``bxb_sched_out`` (``sym_start``). ``make test-dec`` checks that the symbol command follows the frame's decision command.
   * - DR-SO-12
     - The readout request of ``bxb_sched_sym`` reaches the read enables and address multiplexers of the 2·16 intrinsic RAMs in ``bxb_msgmem`` without a register, through three levels of hierarchy. The layout run of ``bxb_sched_sym`` does not hold the RAM pins, so this path is timed only in the whole block.
     - medium
     - Not changed. A register on the request in ``bxb_msgmem`` (read latency 3, one more credit) is the fix if the whole-block synthesis misses on it.
     - Not yet run: the whole block was not synthesized again after the symbol output (README, known issues).
   * - DR-SO-13
     - The load gate of ``bxb_load`` compares a count of passed symbols with the load limit, which is right only while the rate matcher passes symbols in codeword order. Only ``a_load_limit`` in ``bxb_top`` would see a rate matcher that passed a symbol out of order.
     - medium
     - ``bxb_load`` takes the index of each passed symbol for its assertions, and ``a_sym_in_order`` checks that it equals the count.
     - ``make test-top_sym_out`` and ``make test-top_sym_mix``. With the assertion inverted on a copy, ``top_sym_out`` failed with 1,280 errors.
   * - DR-SO-14
     - The column index of the soft pass walker can hold 36 to 63 between frames (a pass aborted at column 35 of a 36-column code, then a 12-column code), and the elaboration check reports that its table reads can pass the end.
     - low
     - The index is read into registers only at ``soft_start`` and at the last block of a column, where it lies inside the table for every valid code (nb at most 36, refused at validation otherwise). ``a_enter_col_range`` asserts it. A clamp would lie on the unit's worst path.
     - ``make test-top_sym_out``, ``make test-top_sym_small`` and ``make test-top_sym_abort``. On a copy with ``col_last`` forced to 0 the assertion fired.
   * - DR-SO-15
     - Symbol bytes of a record are not masked to m bits, which interface section 4.5 requires, and the unit testbenches of the output stage fed random 8-bit symbols.
     - low
     - ``a_sym_in_field`` in ``bxb_sched_sym`` checks every symbol byte pushed into a record against the field of its frame. The ``sched_sym`` and ``sched_out`` testbenches now draw symbols below q.
     - ``make test-sched_sym``, ``make test-sched_out`` and the top-level symbol output tests.
   * - DR-SO-16
     - ``readout_end`` of ``bxb_sched_sym``, the stability of its DMA command and the rising load limit of ``bxb_sched_frame`` had no assertion, although the owner flags depend on them.
     - low
     - ``a_end_once``, ``a_end_before_done``, ``a_start_closed``, ``a_cmd_stable`` and ``a_limit_rising``.
     - ``make test-sched_sym``, ``make test-sched_frame`` and the top-level symbol output tests. ``a_limit_rising`` fired in ``sched_frame`` with its condition inverted on a copy.
   * - DR-SO-17
     - The soft write and symbol readout requests were fixed package types in the ports of ``bxb_sched_soft``, ``bxb_sched_sym``, ``bxb_sched_out``, ``bxb_sched`` and ``bxb_msgmem``, against the house style of request structs as type parameters.
     - low
     - Both are type parameters of every module whose ports carry them, with the package types as defaults, and ``bxb_dec_path`` passes them down.
     - ``make lint`` of ``bxb_dec`` and ``bxb_top``, ``make elab-bxb_dec`` and the unit tests of the changed modules.
   * - DR-GL-1
     - The plan left the ports of the symbol gate in ``bxb_intrinsic`` open. An ``idle`` of the lane skid buffer alone reads high while a symbol waits in the outer skid register, so ``bxb_load`` could end its flush and the symbol would join the next job. A ``gate_ready`` that includes ``sym_open`` would be logic from an input on an early border, and random closures of the gate would fire ``a_sym_hold``.
     - medium
     - ``idle`` is low while either skid register holds a symbol, and ``gate_ready`` is the registered ready of the lane skid buffer. ``a_open_held`` checks that ``sym_open`` stays high after an offer that was shown and not taken, and ``a_sym_hold`` reads the offer behind the outer skid register. The intrinsic testbench closes the gate only with no offer shown.
     - ``make test-intrinsic`` (simulator and Verilator), with random closures and offers withdrawn as on an abort, and ``make test-top_sym_mix``.
   * - DR-GL-2
     - With the skid inside ``bxb_intrinsic``, ``a_load_limit`` on the nets of ``bxb_load`` no longer sees what the lane skid buffer takes, so under M73 (offer not gated by ``sym_open``) no check aimed at it would fire.
     - medium
     - ``a_gate_pass`` in ``bxb_intrinsic`` checks that the lane skid buffer takes a symbol exactly when the outer skid register releases one. ``a_load_limit`` in ``bxb_top`` reads the top nets.
     - ``make mutant-M73``, killed in ``top_sym_mix`` by ``a_gate_pass``.
   * - DR-GL-3
     - The three soft write assertions of ``bxb_dec_path`` had no place in the plan. ``a_soft_apart_from_cnp`` reads CNP and divide valids that ``bxb_msgmem`` does not have, and a register of entries and count alone would drop the first flag that ``a_soft_write_beat`` reads.
     - medium
     - ``bxb_msgmem`` registers the whole VNU beat, as before, and holds ``a_soft_write_meets_beat`` and ``a_soft_write_beat``. ``a_soft_apart_from_cnp`` stays in ``bxb_dec_path`` on the VNU valid AND ``soft_busy`` and its past value.
     - ``make test-dec``, ``make test-sched`` and ``make test-msgmem``. ``make mutant-M72`` is killed by ``dec``.
   * - DR-GL-4
     - ``a_in_last_port`` in ``bxb_cnp.sv`` read the field that leaves ``check_ctl_t``, and the scheduler testbench drops its ``last_port`` term, so the flag would lose its independent check.
     - medium
     - ``a_in_last_port`` compares the flag formed in ``bxb_cnp_ctl`` (``in_last_port``) with the dc of the check held by ``bxb_cnp``.
     - ``make test-cnp``, dc 4 to 8.
   * - DR-GL-5
     - The M75 proof had taken 28 of its 30 minutes and had never been shown to fail, while both waivers are taken.
     - medium
     - The proof was run on a copy with the change of M07, which the ``dec`` test kills, and it passed, so it cannot see a change of the request fields. M75 is recorded as ``survived`` and listed among the known issues beside M52.
     - ``make mutant-M75`` (survives the three ``dec`` seeds). ``make mutant-proof-M75`` passes and is not counted (implementation, section 8).
   * - DR-GL-6
     - A ``last_port`` that cuts dc to the port width cannot hold dc 8.
     - low
     - ``bxb_cnp_ctl`` forms the flag with the unchanged formula ``{1'b0, port} == dc - 1``, so dc 8 ends at port 7.
     - ``make test-cnp`` at dc 8, and ``a_in_last_port``.
   * - DR-GL-7
     - The perm figures of the implementation document were stale, and the intrinsic run, at +0.6 ps of fast-corner hold, gains short input-to-flop paths with the skid.
     - low
     - The four changed runs were laid out again and are given as measured. The intrinsic run met without a hold repair margin of its own. The run table of the implementation document gives the runs on 2cfd8ee.
     - ``make pnr-intrinsic`` (BC hold +1.5 ps), ``make pnr-perm`` (+15.2 ps), ``make pnr-msgmem`` (+33.7 ps) and ``make pnr-cnp_ctl`` (+16.2 ps), each with no router DRC and its routed netlist proved. ``make synth-unit-bxb_perm``, ``-bxb_msgmem``, ``-bxb_intrinsic``, ``-bxb_dec`` and ``-bxb_cnp`` meet.
   * - DR-GL-8
     - Exclusion ranges given as line numbers in ``bxb_intrinsic.sv`` and ``bxb_msgmem.sv`` would drop whatever line moved there. A ``bxb_dec_path.sv`` with no coverage point would fail the report. The moved arms count in ``bxb_perm.sv`` and ``bxb_msgmem.sv``, and ``last_port`` moves from the proved ``bxb_dec`` part to the unanswered CNP part.
     - low
     - The ranges were found again by their text, with the same count of lines. ``bxb_dec_path.sv`` keeps two ``always_comb`` blocks of field wiring, so no ``empty`` row was added. Section 3.3 of the implementation document states that the routed netlist of run cnp_ctl covers ``last_port``, and the unit list of ``equiv-part-bxb_top`` stays.
     - ``make coverage``, which passes in the CI run on 75b4260. ``make vtest-perm`` passes. ``make pnr-cnp_ctl`` proves its routed netlist.
   * - DR-SB-1
     - Run cnp_port_3 missed WC setup by 12.0 ps. Its worst path ran from ``out_slot`` (early input, 750 ps) through the slot decode and the 12-way multiplexer of ``slot_base[out_index]`` (about 270 ps) to the read of the 128-entry V ring, the block shift and ``out_entries`` (late output, required at 1,325 ps). The register proposed as the fix was worked through for an arrival into the order slot in the cycle of the load, a select held under an output stall, a slot reused while ``sel_valid`` is low, the width of the copy and reset.
     - medium
     - ``bxb_cnp_ctl`` loads ``sel_base`` with the low 8 bits of ``slot_base[order_slot]`` on the same enable as ``sel_slot``, and ``bxb_cnp`` and the lanes carry it to every port as ``out_base``, from which the beat read takes its base. A check arrives only into a free slot, and the slot in the select registers stays occupied until its last beat is loaded, so the copy always equals the table entry. The slot still selects the count and the decision. Eight bits hold the base of every V depth (64 and 128). The output pointer keeps reading ``slot_base[sel_slot]``.
     - Assertion ``a_select_base`` in ``make test-cnp``, ``make vtest-cnp``, ``make test-dec`` (seed 1), ``make test-dec_rate``, ``make test-top_ref_ebn0``, ``make test-top_minmax`` and ``top_random`` (seed 1). On a copy that loaded the base of the old select slot, ``a_select_base`` and the data check of ``test-cnp`` failed. ``make pnr-cnp_port_3`` meets WC setup by 84.0 ps, and ``make pnr-cnp_port`` and ``make pnr-cnp_port_1`` to ``-cnp_port_7`` meet as well, each with its routed netlist proved.
   * - DR-SB-2
     - The layout wrappers of ports 1 to 7 lacked ``out_base``, and elaboration refused them because ``u_port.out_base`` had no driver.
     - medium
     - Every wrapper has the input ``out_base``. Like ``out_slot``, it takes the default early border.
     - ``make elab-layout`` and ``make pnr-cnp_port_1`` to ``make pnr-cnp_port_7``.
   * - DR-SB-3
     - The layout wrapper of the CNP control lacked a ``sel_base`` output, so synthesis would drop the new register and run cnp_ctl would never time the slot multiplexer into it.
     - medium
     - ``bxb_lay_cnp_ctl`` has the output ``sel_base``, which leaves a register on an early border, as ``sel_slot`` does.
     - ``make pnr-cnp_ctl`` (WC setup +345.0 ps), whose routed netlist holds the ``sel_base`` flops and is proved.
   * - DR-SB-4
     - The coverage exclusion of the slot clamp in ``bxb_cnp_port.sv`` named line 171, and the new port input moves the clamp one line down.
     - low
     - The range was found again by its text and names line 172.
     - ``make coverage`` in the CI run on 75b4260, which passes with the exclusion.
   * - DR-SB-5
     - With the base taken from a register, the comment on the runs of ports 3 to 7 in ``syn/pnr_runs.mk`` still named a miss that no longer holds, and the register table of the CNP control lacked ``sel_base``.
     - low
     - The comment gives the worst paths of port 3 as they are now, and the settings of the runs are unchanged. Section 2.3.3 of the microarchitecture lists ``sel_base``.
     - ``make pnr-cnp_port_3``: worst WC setup path from ``out_base`` (+84.0 ps), then ``out_beat`` (+89.0 ps) and ``out_slot`` through the count (+90.0 ps), each to ``out_entries``.
   * - DR-TR-1
     - Section 7.8 of the microarchitecture said that the frontier loop of the intrinsic lane holds no adder, but the 4-bit increment of the successor count still feeds the merge.
     - low
     - The section names the increment and says that no metric adder and no shift by the top position remain in the loop.
     - Lockstep runs of the former and new ``bxb_intrinsic_lane`` (300,000 cycles with random fields, list sizes and resets), with no mismatch. ``a_head_child_masks`` fired on a copy with a swapped branch.
