==================================
Bixbyite-NBLDPC Verification
==================================

The top-level testbench surrounds ``bxb_top`` with behavioral models of the
system around it: an AXI4 memory, a host on the AXI4-Lite port and a loader
that places channel frames in memory. Every expected value comes from the
fixed-point model in ``dv/model`` or from a check computed in the testbench
from the specification, never from the design. The testbench is written in
plain SystemVerilog classes and runs in the simulator and in Verilator.

1 Testbench
===========

The components of the testbench are listed below. All files are in
``dv/tb``.

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 22 28 50

   * - Component
     - Files
     - Role
   * - Top
     - ``tb_top.sv``
     - Clock, reset, design, models, reset rules of the ports, cycle
       watchdog, test selection by ``+test=NAME``
   * - AXI4 memory
     - ``bxb_tb_axi_mem.sv``, ``bxb_tb_memory.svh``
     - Sparse byte memory with named buffers, random latency, backpressure
       on every channel, read data interleaved between IDs, SLVERR injected
       per buffer, read data held back on request, AXI4 rule checks, times
       of descriptor reads and completion record responses
   * - Host
     - ``bxb_tb_host.svh``, ``bxb_tb_axil_if.sv``
     - AXI4-Lite master with random gaps on every channel, code windows with
       read-back and commit, offset table, rings, aborts
   * - Loader
     - ``gen_vectors.py``, ``bxb_tb_env.svh``
     - LLR frames, soft input buffers and descriptors in memory, canary
       fill of every output buffer
   * - Interrupt model
     - ``bxb_tb_irq_model.svh``
     - Coalescing count and timer, ``IRQ_STATUS.CPL`` and ``irq`` predicted
       from the completion responses and the register accesses seen at the
       ports, checked in every cycle
   * - Scoreboard
     - ``bxb_tb_scoreboard.svh``, ``bxb_tb_code.svh``
     - Completion records, decisions, soft output, syndrome and CRC of the
       decisions, message traces and invariants
   * - Message monitors
     - ``bxb_tb_msg_mon.sv``, ``bxb_tb_paths.svh``
     - ``vnu_out`` and ``wr_msg`` of all 16 lanes, frame start
   * - Tests
     - ``tests/test_*.svh``
     - One class per scenario of section 4

Every random choice goes through one seeded generator per component, so a
seed gives the same traffic in both simulators. Inputs of the design change
one time unit after the rising clock edge and its outputs are sampled at the
falling edge, which keeps the testbench free of races in either simulator.
The hierarchical paths of the monitors are kept in ``bxb_tb_paths.svh`` and
nowhere else. A frame starts with the job handshake of the frame control,
which carries the job's sequence number. ``vnu_out`` is the output of the VNU
array. ``wr_msg`` is taken at the divide output of the permutation unit,
which is already rotated into bank order, so the scoreboard turns each port
back by its shift modulo 16 before comparing.

The memory model runs in one of the profiles below, chosen by the test.

.. list-table:: Memory profiles
   :header-rows: 1
   :widths: 16 28 28 28

   * - Profile
     - Ready and valid rate
     - Read latency (cycles)
     - Read interleaving
   * - fast
     - 100 %
     - 2 to 4
     - none
   * - random
     - 70 to 75 %
     - 2 to 40
     - 20 % of beats
   * - slow
     - 30 to 40 %
     - 40 to 250
     - 30 % of beats

2 Checks
========

The checks below run in every test. A check whose scenario cannot be
reached fails the test instead of passing it silently.

.. list-table:: Checks
   :header-rows: 1
   :widths: 38 62

   * - Check
     - Expected value
   * - Status, iteration count, ``CRC_CHECKED`` and ``CRC_OK``
     - Fixed-point model, or the outcome the test forces (abort, bus error,
       invalid descriptor or code)
   * - Decisions
     - Fixed-point model; shortened symbols and bits above the field are 0
   * - Syndrome of the decisions
     - H times the decisions, computed in the testbench from the code
       definition with its own GF multiply, is zero exactly when the status
       is ``OK`` or ``CRC_FAIL``
   * - CRC flags
     - CRC-32 of the information bytes of the decisions, computed in the
       testbench; ``CRC_FAIL`` exactly when the syndrome is zero, the CRC was
       enabled and it did not match
   * - Iteration count
     - Equals the limit without early stop and with ``DECODE_FAIL``
   * - Soft output and ``SOFT_OUT_FULL``
     - Fixed-point model; the soft input buffer is unchanged after every job
   * - Untouched buffers
     - Decision buffers keep their canary after an abort or a read error;
       invalid and failed descriptors cause no data traffic
   * - Completion order
     - Every submitted job completes once, in order within its ring; the
       record carries its ring, slot and tag, its ``seq`` equals the order
       of its descriptor read, records follow ``seq`` without gaps, reserved
       bits are 0 and the phase bit flips with each pass of the ring
   * - Counters and idle state
     - ``CNT_*`` equal the records seen by status, ``STATUS`` reads idle,
       consumer indices equal producer indices after the last completion
   * - Codewords
     - Fixed-point model for every symbol, information symbols masked to m
       bits; the codeword buffer keeps its canary after ``NOT_ENCODABLE``,
       an abort or an information read error; encode records carry
       ``iterations`` 0 and ``flags`` 0
   * - H·c = 0 of every codeword
     - ``dv/tb/check_codewords.py`` after the run, with galois alone (see
       3.2)
   * - Decode of a codeword
     - The decisions equal the codeword that the design wrote, and their
       first K symbols the information that was encoded
   * - ``vnu_out`` messages
     - Every lane message in issue order against the model trace (count and
       every valid entry)
   * - ``wr_msg`` messages
     - Every lane message and decision of a group against the model trace
       of the port that the tag names at the divide output; each port of a
       group is written once, in any order
   * - Extra messages
     - Allowed only after an early stop or an abort, at most one iteration
   * - Message invariants
     - Count 1 to nm (nm on ``vnu_out``), first LDR 0, LDRs sorted, symbols
       distinct and inside the field
   * - AXI4 requests
     - 16-byte aligned, at most 16 beats, no 4 KB crossing, size 4, INCR,
       cache 0011, prot 000, ``WLAST`` on the last beat, no strobe past the
       end of a buffer, every burst inside one buffer, writes only into
       output buffers, valid and payload held until ready, no X
   * - AXI4-Lite responses
     - Held until ready, no X; refused accesses answer SLVERR with data 0
   * - Reset
     - No AXI4-Lite ready, no AXI4 valid and no ``irq`` while ``rst_n`` is
       low and in the cycle it is released
   * - Progress
     - A cycle watchdog (``+watchdog=N``, 3,000,000 cycles by default)
       fails the test

Mismatching frames are printed as one list at the end of the test, one
line per frame with its job, vector, ring, slot, ``seq`` and first
difference.

2.1 Readings of the specification
---------------------------------

Some checks need a timing or an outcome that the interface specification
leaves open. The readings below are the ones tested.

Cycle c is the clock cycle whose falling-edge sample shows a handshake, and
the handshake takes effect at the rising edge that ends cycle c.

* A completion whose record's write response handshake on ``m_axi_b*``
  falls in cycle c is counted at the edge that ends cycle c + 3. An event of
  the count sets ``IRQ_STATUS.CPL`` at that same edge, so ``CPL`` reads 1
  and ``irq`` is high from cycle c + 4. The timer event falls ``IRQ_TIMER``
  edges after that edge, from cycle c + 4 + ``IRQ_TIMER``. A completion
  counted at the edge of an event is signalled by that event. ``irq``
  equals ``IRQ_STATUS & IRQ_ENABLE`` in every cycle.
* A completion record write that fails with its response in cycle c sets
  ``IRQ_STATUS.ERR`` at the edge that ends cycle c + 3, so ``ERR`` reads 1
  and, when enabled, ``irq`` is high from cycle c + 4.
* An AXI4-Lite write is performed at one edge between its last request
  handshake and the first cycle of its response, and a read returns the
  value of one cycle between its address and data handshakes. The interrupt
  model keeps every value of ``IRQ_STATUS`` and ``IRQ_ENABLE`` that some
  choice of that edge allows and drops each one that ``irq`` contradicts in
  any cycle. A W1C performed at the edge of a setting event leaves the bit
  set, and one performed an edge later clears it.
* The model learns the offset of the write edge from the last request
  handshake from the writes whose edge ``irq`` shows, and places every
  write that ``irq`` leaves open (a W1C of a masked bit, for example) at
  that offset. This decides which W1C met a setting event at the same edge.
  The specification does not fix the offset, so the model stops placing
  writes, and says so in the log, as soon as two shown offsets differ.
* A fetch holds one of the four places in flight from the cycle it is
  chosen. Ring 0 work counts from the response of the ``R0_PROD`` or
  ``CTRL`` write that made it fetchable. Between that response and the
  fetch of the ring 0 descriptor, ring 1 may be fetched at most 4 - F
  times, F being the descriptor reads issued minus the completions counted
  at the response.
* An abort whose write response returns before the decoder has sent its
  last ``vnu_out`` message of the job was performed before the decode
  finished, so the job must complete ``ABORTED``. A later abort may meet
  the finished decode, and the job then completes ``ABORTED`` or with the
  model's result.
* A job whose LLR reads have been issued has passed validation step 2 and
  holds its slot. A code is committed only when every job submitted on it
  has done so, and no job is submitted on it until its active bit has
  turned, so each job's code is known.

3 Vector files
==============

``dv/tb/gen_vectors.py`` writes one folder per test under
``build/tb/vectors``. It encodes random information (with a CRC-32 tail
where the job checks it) with the model's encoder, checks each codeword with
galois, sends it over BPSK and AWGN with a fixed seed, decodes it with the
model's job function at the offset of the reset table, and converts the
model trace. Where a test needs a given outcome (an early stop, a limit
failure, a CRC failure or short check messages) the generator tries up to 12
fixed seeds and fails when none reaches it.

3.1 Vector records
------------------

``vectors.txt`` is a stream of records, each starting with a keyword. Byte
lists are a decimal count followed by that many hexadecimal bytes.

.. list-table:: Vector records
   :header-rows: 1
   :widths: 14 86

   * - Keyword
     - Fields
   * - ``code``
     - definition, q, Z, mb, nb, blocks, then one ``row col shift h`` line
       per block in window order
   * - ``offset``
     - field (0 to 2), nm, offset value used by the model
   * - ``job``
     - vector, definition, nm, iteration limit, flags, punctured start and
       length, shortened start and length, offset
   * - ``llr``
     - LLR buffer bytes; bits [7:6] carry noise and some -31 values are
       written as -32
   * - ``softin``
     - soft input bytes (count 0 without ``HARQ_IN``)
   * - ``expect``
     - status, iterations, CRC checked, CRC ok, lane messages on
       ``vnu_out``, lane messages on ``wr_msg``, short ``wr_msg`` messages
   * - ``dec``
     - N decision bytes
   * - ``softout``
     - soft output bytes (count 0 without ``HARQ_OUT``)
   * - ``codename``
     - definition, name of the code file, 1 when the model's rule finds the
       code encodable
   * - ``encode``
     - vector, definition, status from the model (0 or 8), then ``info``
       (K information bytes) and ``word`` (N codeword bytes, count 0 when
       the code is not encodable)
   * - ``llrrel``
     - after the records of a decode job: the encode vector whose codeword
       it carries, then the model's LLRs of each codeword bit multiplied by
       +1 for a bit 0 and -1 for a bit 1, as signed bytes. The testbench
       gives them back the sign of the bit that the design wrote.

3.2 Codeword dumps
------------------

A test that writes codewords is run with ``+dump=FILE`` by make. The
scoreboard writes every codeword that completed ``OK`` to that file, as read
from memory, in the form ``codeword NAME JOB N`` followed by N hexadecimal
symbols, and the log ends with ``codewords written: COUNT``. After a clean
run, make calls ``dv/tb/check_codewords.py``, which reads the code files of
``dv/tests/cases`` with its own parser, builds H from the definition of a
code and checks H·c = 0 in galois for each codeword. The run fails when a
codeword fails, when the count differs from the log, when a word is all
zero, or when the dump cannot be read. The model tests run the same check on
model codewords and on corrupted ones.

3.3 Message traces
------------------

``job_V.trace`` holds one line per lane message of vector V: the letter
``u`` (``vnu_out``) or ``v`` (``wr_msg``), iteration, block row, group, port,
lane, count and decision in decimal, then nm entries in hexadecimal as
symbol times 32 plus LDR. Entries past the count are 0 and are not
compared. Lines are sorted by iteration, row, group, port and lane, which is
the issue order of the decoder.

4 Tests
=======

The tests are listed below. Each runs as ``make test-top_NAME`` in the simulator and
``make vtest-top_NAME`` in Verilator.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 16 48 36

   * - Test
     - Scenario
     - Also checks
   * - ``ref_ebn0``
     - 21 reference-code frames from 1.5 to 4.0 dB Eb/N0 over both rings,
       limits 4 and 10, early stop, CRC on two frames of three, plus a
       frame with a wrong CRC, a limit failure and an early stop
     - Early stop, limit failure, CRC check and CRC failure all occur
       (DR-9, DR-12)
   * - ``fields``
     - Six codes in entries 0 to 5: GF(16) at nm = q, GF(256) at nm = 32,
       GF(64) with mixed column weights, weight-3 codes of GF(16) and
       GF(64), GF(256) at N = 576
     - A successful frame in every field (DR-5)
   * - ``throughput``
     - Eight reference frames at ten fixed iterations, back to back, fast
       memory
     - Frame interval between completion record writes at most 4,500
       cycles, printed with the make target (DR-11)
   * - ``bus_errors``
     - SLVERR on an LLR read, a soft input read, a decision write, a soft
       output write, a descriptor read and a completion record write, on a
       slow memory; invalid descriptors and an invalid code; refused
       AXI4-Lite accesses; recovery by reset
     - Every armed error met a transfer, soft input unchanged (DR-8),
       ``GLOBAL_ERR`` and ``IRQ_STATUS.ERR`` set, completion ring halted
   * - ``reset``
     - Reset in mid-decode with DMA traffic, reset during a register write,
       accesses in the first cycle after each release
     - Reset value of every register but the offset table, decoding after
       a new setup
   * - ``dr1_early_stop``
     - Four early-stopping frames back to back, then an abort during decode
       followed by two jobs of the same code
     - No hang (DR-1)
   * - ``dr3_short``
     - A frame of the reference code, then frames of another code at
       nm = 32, twice
     - The model and the design both give short check messages (DR-3)
   * - ``abort``
     - Abort with LLR bursts outstanding and held, abort during decode,
       abort before the descriptor read, aborts of an empty slot and of the
       other ring
     - ``SOFT_OUT_FULL`` 0 and no decision write after a load abort, soft
       input unchanged (DR-8), no LLR read before fetch
   * - ``code_swap``
     - Entries 2 and 3 rewritten and committed one after the other while
       their earlier jobs run
     - Each job decodes with the code it was validated with, ``CT_BUSY``
       set while old jobs hold a slot, window write and commit refused then
       (DR-4)
   * - ``harq_chain``
     - Two pairs of reference frames where the second job reads the soft
       output of the first, submitted back to back on a slow memory
     - The second job combines the complete first output (DR-13)
   * - ``abort_wrap``
     - Ring of four slots wrapped twice, abort of a waiting job by ring and
       slot, aborts of an empty and of a completed slot
     - Only the named job is aborted (DR-14)
   * - ``short_column``
     - Reference code with block column 0 or 1 fully shortened, with
       puncturing of a parity column and with HARQ output
     - Shortened symbols decided 0 (DR-15)
   * - ``load_rate``
     - Two frames of one code and nm at ten fixed iterations, for every test
       code at nm 4, 16 and 32 (nm ≤ q), each pair sent to an idle decoder
       with a fast memory. Run by ``make load-rate``, outside ``make test``
     - Load, decode and frame interval cycles printed per case, reference
       frame interval at most 4,500 cycles
   * - ``random``
     - About 37 jobs per seed in four batches over both rings. Fourteen
       directed frames (nm = q at GF(16), limits 1 and 32 with and without
       early stop, a wrong CRC, two limit failures, Z = 48, dc = 8 at
       N = 576, mixed column weights, HARQ input and output, a fully
       shortened block column with a punctured parity column) and a pool of
       22 drawn frames over the eight test codes, nm 4 to 32, limits 1 to
       32, CRC on and off, puncturing and shortening. Mixed in at random:
       aborts with LLR bursts held outstanding, aborts at a drawn point of
       the job or of its decode, aborts before the descriptor read with
       ring 1 stopped, SLVERR on LLR and soft input reads, on decision and
       soft output writes and on a descriptor read, invalid descriptors, an
       unprogrammed code, ring and completion ring sizes of 4 to 16, a
       memory profile drawn per batch, and a rewrite and commit of a code
       entry per batch while jobs of its old contents run
     - Every check of section 2 on every job; a successful job in every
       field, early stop, limit failure, CRC failure, limits 1 and 32 and
       a fully shortened column all reached, every armed error met, no
       decision write and no ``SOFT_OUT_FULL`` after a load abort, no LLR
       read for a job aborted before its fetch. Encode jobs join the mix
       as a job type of their own once the encoder is built
   * - ``irq``
     - Nine batches of short GF(16) frames over both rings, in a seeded
       order, with ``IRQ_COUNT`` of 0, 1, 2, 3, 4, 5, 8 and 255,
       ``IRQ_TIMER`` of 0, 1, 40, 150, 600 and 3,000 and ``IRQ_ENABLE`` of
       0 to 3, written between batches. The host polls and clears
       ``IRQ_STATUS``, one thread reads ``IRQ_STATUS`` and ``IRQ_ENABLE``
       at random times, one writes random enables, and one writes a W1C of
       ``CPL`` aimed at the edge of each timer event of 8 cycles or more, or
       0 to 2 cycles after a record write response. Then six single
       completions with ``IRQ_TIMER`` of 120, each met by a W1C aimed 2 to 4
       cycles before its timer event, one completion with ``CPL`` masked
       that is enabled once the bit is set, and two failed completion record
       writes, each followed by a reset: the first with ``ERR`` enabled, the
       second with ``ERR`` masked and enabled once it is set
     - ``irq`` in every cycle and every ``IRQ_STATUS`` and ``IRQ_ENABLE``
       read against the interrupt model (section 2.1), ``GLOBAL_ERR`` after
       each failed record write. Count, timer and error events, clears of
       both bits, every enable value, each bit enabled while set and a W1C
       at the edge of a setting event all occur
   * - ``priority``
     - Both rings filled while stopped and started by one write; ring 0 work
       submitted while ring 1 holds four jobs in flight and more waiting,
       twice; ring 0 stopped with work in it while ring 1 runs, then
       started. In the first round, ``R0_SIZE``, ``R1_SIZE`` and
       ``CQ_SIZE`` are written with the rings running, and ``R1_SIZE`` and
       ``CQ_SIZE`` again with both rings stopped and ring 1 jobs in flight
     - First start fetches every ring 0 descriptor before ring 1; no ring 0
       fetch while it is stopped; every ring 0 job within the bound of
       section 2.1, with the bound zero at least once. Each size write in
       mid-traffic gets SLVERR, and every job then completes in order with
       consumer indices equal to the producer indices
   * - ``encode``
     - Encode jobs of the reference code, GF(16) and GF(256) codes, a
       weight-3 first parity column, the dense inverse code and a one-term
       C on both rings, with two decode jobs among them, and encodes of
       three codes that are not encodable. Then a decode of each codeword at
       5 dB Eb/N0, and finally an abort while the information is read, an
       information read error, a codeword write error, an encode in place,
       a wrong ``info_len``, an invalid code and a misaligned ``cw_addr``.
       Last, entry 0 takes the singular code and an encode job on it is
       refused
     - ``CT_ENCODABLE`` equals the model's rule and follows the commit, galois H·c = 0 of every
       codeword, each decode returns the information, ``NOT_ENCODABLE``
       records, encode descriptors ignore their decode fields (DR-7, DR-16)
   * - ``enc_rate``
     - Twelve reference-code encode jobs back to back, fast memory
     - Codeword interval between completion record writes at most
       mb·Z = 192 cycles, printed by ``make enc-rate`` (DR-10)

4.1 Encoder unit test
---------------------

``tb_enc`` in ``dv/unit/enc`` drives the ports of ``bxb_enc`` (make test
``enc``, seeds 1 and 2). It plays the dispatch queue, the code table (the
derived fields of the interface specification, section 5.4, and the solve
constants of the model) and the DMA clients. The frames are listed below.

.. list-table:: Encoder unit frames
   :header-rows: 1
   :widths: 30 70

   * - Codes
     - Frames
   * - One drawn code of each field at each circulant size (12), the
       reference code, a one-term C, two weight-3 first columns and the
       dense inverse code, with coset lengths L from 1 to 64
     - Four frames each, among them one information read error, one
       codeword write error, one abort while the information is held or
       one abort in pass 1 while the code-table answers are held, in turn
   * - Four codes
     - Every codeword write held back: exactly ``ENC_SETS`` = 3 jobs are
       taken and the fourth waits until a set is freed
   * - Three codes
     - Reset while three jobs run (at least one must be in flight), then
       three jobs after it; the jobs in flight are dropped
   * - Reference code, and ``gf16_z16_n64`` (Z = 16, mb = 2)
     - Eight frames each, back to back without back-pressure

Every ready and valid of the models is random in the first part,
information bytes carry random bits above m, and now and then an abort names
a job that has already completed. Every codeword symbol is
compared with the model, and the test fails on any difference, on a result
out of order or with the wrong status, on a command with the wrong address or
length, on a port active in reset, or on the cycle watchdog. The interval
between the last beats of back-to-back codewords must be at most mb·Z
cycles. ``make enc-long`` runs the same testbench outside CI on 32 further
codes of random shape (mb from 2 to 12, mixed column weights).

``make gls-enc`` runs the same testbench, seed 1, on the synthesized netlist
of ``bxb_enc`` with the ASAP7 cell models, whose timing paths and checks are
off. Every flop, latch and memory starts from X. The shell
``dv/gls/bxb_enc_gates.sv`` takes the place of the RTL module and fails the
run unless every valid and ready output of the unit is known on every cycle
after reset is released. ``GLS_ENC_NETLIST`` names another netlist of the
unit, such as the routed one.

5 Cover points
==============

The cover points below are counted during the run. The test named in the
last column fails when its count stays at zero.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Counted by
     - Test that requires it
   * - Frame stopped before its limit
     - scoreboard ``early_stops``
     - ``ref_ebn0``, ``dr1_early_stop``
   * - Iteration-limit failure
     - scoreboard ``limit_failures``
     - ``ref_ebn0``
   * - CRC checked, CRC failure
     - ``crc_checks``, ``status_count``
     - ``ref_ebn0``
   * - Short ``wr_msg`` message at nm = 32
     - job ``short_seen``
     - ``dr3_short``
   * - Successful frame per field
     - records by code
     - ``fields``
   * - LLR bursts outstanding at an abort
     - buffer ``reads_open``
     - ``abort``
   * - Armed SLVERR met by a transfer
     - buffer error counts
     - ``bus_errors``
   * - Decoding under way at reset
     - ``frames_started``, records
     - ``reset``
   * - Old slot held after a commit
     - ``CT_BUSY`` read
     - ``code_swap``
   * - Abort with LLR bursts outstanding, abort before the end of a
       decode, code rewrite with old jobs in flight
     - test counters
     - ``random``
   * - Interrupt raised by the count, by the timer and by a failed record
       write, ``CPL`` and ``ERR`` cleared, ``IRQ_ENABLE`` written with 0 to
       3, each bit enabled while set, W1C of ``CPL`` at the edge of a
       setting event
     - interrupt model counters
     - ``irq``
   * - Ring 0 work arriving with four jobs in flight
     - test counter
     - ``priority``
   * - Encoded codeword equal to the model in GF(16), GF(64) and GF(256),
       with a weight-3 first parity column, and written over its information
     - scoreboard encode check
     - ``encode``
   * - ``NOT_ENCODABLE`` record where the model refuses the code
     - scoreboard encode check
     - ``encode``
   * - Encode aborted with information reads outstanding
     - test, job record
     - ``encode``
   * - Information read error and codeword write error met and reported
     - buffer error counts, job record
     - ``encode``
   * - Back-to-back codewords within mb·Z cycles each
     - test interval
     - ``enc_rate``

The run summary also prints the status counts, the message counts, the short
and extra messages and the number of frames, which are not required.

5.1 Planned tests
-----------------

The tests below belong to the plan and do not exist yet.

.. list-table:: Planned tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - CNP under duplicate stalls
     - GF(64), dc = 8, nm = 32, every input starting with symbols 0 to 3 at
       LDRs 0, 0, 0, 0 (U_8) and 0, 1, 1, 1 (the others), all later entries at
       20: the backward chain stalls on duplicates, every entry must still
       match and the acceptance interval is measured.

6 Running
=========

``make tb-vectors`` runs the vector generator, and every top-level test
depends on it. It fails when ``rtl/bxb_top.sv`` is missing, so the top-level
tests fail rather than skip without the design. The plusargs are listed
below.

.. list-table:: Plusargs
   :header-rows: 1
   :widths: 22 78

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - Test of section 4
   * - ``+seed=N``
     - Stimulus seed; without it the simulator's own seed is used
   * - ``+vectors=DIR``
     - Vector folder, ``build/tb/vectors/NAME`` by default
   * - ``+watchdog=N``
     - Cycle limit
   * - ``+random_jobs=N``
     - Jobs of the ``random`` test, at least 24 (36 by default)
   * - ``+random_batches=N``
     - Batches of the ``random`` test (4 by default)
   * - ``+irq_latency=N``
     - Counts each completion N edges after its write response in the
       interrupt model, in place of the 3 of the specification. It is a
       diagnostic for a run by hand and never set by a make target

The make targets start the design from a random state (the simulator with a random
two-state start of ``tb_top.dut``, Verilator with ``--x-initial unique`` and
``+verilator+rand+reset+2``).

7 Status
========

The testbench compiles without warnings in slang and in Verilator lint with
``-Wall``. The simulator runs every top-level test at the full configuration
(16 lanes), and Verilator runs them on the reduced configuration
``CFG_REDUCED`` (4 lanes, the same results) from one shared build. The
results of ``make test`` are listed below.

.. list-table:: Results on the RTL
   :header-rows: 1
   :widths: 18 12 70

   * - Test
     - Seeds
     - Result
   * - ``throughput``
     - 1
     - Pass in the simulator, frame interval 2,451 cycles against the target
       of 4,500 (``make test-top_throughput``). Fails in Verilator, where the
       4-lane build needs 9,649 cycles, as listed in the known failures.
   * - ``ref_ebn0``, ``fields``, ``dr1_early_stop``, ``dr3_short``,
       ``code_swap``, ``harq_chain``, ``abort_wrap``, ``short_column``
     - 1
     - Pass in both simulators
   * - ``bus_errors``, ``reset``, ``abort``
     - 1, 2
     - Pass in both simulators
   * - ``load_rate``
     - 1
     - Pass in the simulator, outside ``make test`` (``make load-rate``). Not
       built in Verilator, whose 4-lane build does not give the 16-lane cycles
   * - ``random``
     - 1, 2, 3
     - Pass in both simulators, each with about 37 jobs, all matching the
       model
   * - ``irq``
     - 1, 2
     - Pass in the simulator (``make test-top_irq``). Per run: 15 count, 26
       timer and 2 error events, about 400 ``IRQ_STATUS`` and 70
       ``IRQ_ENABLE`` reads, over 30 clears of ``CPL``, 2 of ``ERR``, every
       enable value written at least 12 times, ``CPL`` enabled while set 1
       to 3 times and ``ERR`` once, and 6 W1C writes at the edge of a
       setting event. Every write edge that ``irq`` showed fell one edge
       after the edge that ends the last request handshake cycle. Pass in
       Verilator (``make vtest-top_irq``) with 15 count, 27 timer and 2
       error events, 6 and 8 W1C writes at the edge of a setting event,
       and the same write edge in every run
   * - ``priority``
     - 1
     - Pass in the simulator (``make test-top_priority``), 11 ring 0 jobs
       checked, 8 of them with no ring 1 fetch allowed, and five size
       writes refused in mid-traffic. Pass in Verilator
       (``make vtest-top_priority``) with the same counts
   * - ``encode``, ``enc_rate``
     - 1
     - Pass in both simulators with the encode job flow in the top level,
       14 and 12 codewords confirmed by galois; 68.0 cycles per codeword
       (``make enc-rate``, 67.9 in the 4-lane Verilator build).
   * - ``enc`` (unit)
     - 1, 2
     - Pass in both simulators, 68 cycles per codeword for the reference
       code and 20 for ``gf16_z16_n64``; ``make enc-long`` passes

One seed of ``random`` took about 1.5 minutes of processor time in the
simulator and about 3.3 minutes in Verilator. ``irq`` and ``priority`` took
under a minute each in Verilator, and about 1.5 minutes and 40 seconds in
the simulator, and the extended ``irq`` about 1 to 1.5 minutes per seed in
the simulator and under a minute in Verilator. The top-level Verilator build
took about an hour of wall time at two jobs under a load average of 20 to
30. All were measured on a shared and loaded machine. The vector generator spends about two minutes on
the ``random`` set, in one process beside the other tests' sets.

The decoder-core test of ``dv/unit/dec`` compares the same interfaces at 16
lanes in the simulator. ``make test-dec_rate`` runs it on 14 frames of dc = 8
codes and also measures the interval between checks at the CNP input
(microarchitecture, section 2.3.6). Their Verilator build does not fit in the
build machine's memory and is listed as a known failure.

7.1 Deliberate test bugs
------------------------

The faults below were planted in copies of ``rtl/bxb_regs_fetch.sv`` outside
the repository, to show that the ``priority`` test fails on a wrong ring
priority. They are deliberate test bugs and never part of the product. Each
copy ran ``priority`` at seed 1 in the simulator twice, once with the ring
checkers bound in as shipped and once with the fetch checker's bind removed,
so that only the test's own checks could fail it. The product chooses ring
1 only when ring 0 has nothing pending (``!ring_pending[0]``). Every copy
failed both runs through the checks, not through the cycle watchdog.

.. list-table:: Planted priority faults
   :header-rows: 1
   :widths: 26 30 22 22

   * - Fault
     - Ring choice (``alloc_ring``) in the copy
     - With the checkers (errors)
     - Test checks alone
   * - Ring 1 always chosen when it has work
     - ``ring_pending[1]``
     - Fails: ``p_fetch_priority`` (9) and the test checks (14)
     - Fails: all six reads of the first start out of order, eight ring 0
       jobs past their bound
   * - A tie goes to ring 1 on every other fetch
     - ``ring_pending[1] && (!ring_pending[0] || seq_alloc[0])``
     - Fails: ``p_fetch_priority`` (7) and the test checks (8)
     - Fails: two reads of the first start out of order, six ring 0 jobs
       past their bound
   * - Ring 0 enable ignored by the choice
     - ``fetch_idx[0] == ring_prod[0]``
     - Fails: ``p_fetch_posted`` (3) and the test checks (3)
     - Fails: ring 0 fetched while stopped (three reads)

The interrupt model was tested the same way on copies of the testbench,
running ``irq`` at seed 1 in the simulator against the unchanged RTL. The
runs below are deliberate test bugs as well.

.. list-table:: Planted interrupt model faults
   :header-rows: 1
   :widths: 50 50

   * - Fault in the model
     - Outcome
   * - A W1C wins over a setting event at the same edge
     - Fails: ``irq`` and ``IRQ_STATUS`` reads show ``CPL`` still set after
       such races
   * - Completions counted and ``ERR`` set four edges after the response
       (``+irq_latency=4``)
     - Fails: 21 errors, ``irq`` one cycle early
   * - ``ERR`` alone set four edges after the failed record's response
     - Fails: one error, ``irq`` high one cycle before the model's ``ERR``
       in the first failed record write

8 Mutants
=========

A mutant is a deliberate one-line fault in a copy of the RTL. Each one names
the test that must fail on it, which shows that the test can see the fault.
Mutants are never applied to ``rtl/`` itself. The table is
``dv/mutants/mutants.tsv``, its columns are given in the Mutant table
document beside it, and it is only ever extended, as section 8.4 describes.

8.1 Drawing the lines
---------------------

``dv/mutants/draw.py`` groups the files of ``rtl/`` into the units below. The
shared packages of types and constants (``bxb_pkg``, ``bxb_host_pkg``) and
the generated tables take no rows. Every unit gets a share of the 30 rows in
proportion to its lines of logic, which are its lines outside comments,
blank lines and assertion sections, with at least two rows per unit. Half of
the rows overall are control logic and half datapath.

A line can be drawn when it holds at least one place where an operator of
section 8.2 applies and its text occurs exactly once in its file. Lines in
assertion sections, declarations, module and loop headers, register reset
branches and lines that name ``rst_n`` are left out. A changed reset value of
a data register is usually invisible, so such a mutant would only add a
sequential proof. Ranges, part selects, cast widths and replication counts
receive no fault. A line is control when it holds an ``if`` or ``case``, or
when it writes a state, handshake, count, pointer, enable or similar name
(the list is ``CONTROL_PARTS`` in the script). Every other line is datapath.

The lines of each unit and class are drawn by ``shuf -n K`` with a fixed
random source, a SHA-256 counter stream of the seed ``bixbyite-mutants-1``
and a label per draw, so ``draw.py draw`` on the same RTL gives the same
table (GNU coreutils 9.7). The operator of a line is drawn the same way from
those that apply to it, and then its place on the line.

The units of the first draw are listed below.

.. list-table:: Units and their rows
   :header-rows: 1
   :widths: 14 40 12 10 24

   * - Unit
     - Files
     - Lines of logic
     - Rows
     - Own test
   * - regs
     - ``bxb_regs``, ``bxb_regs_*``
     - 1,225
     - 3
     - ``regs``
   * - codetab
     - ``bxb_codetab``
     - 473
     - 2
     - ``codetab``
   * - dma
     - ``bxb_dma*``
     - 929
     - 2
     - ``dma``
   * - ratemat
     - ``bxb_ratemat*``
     - 641
     - 2
     - ``ratemat``
   * - intrinsic
     - ``bxb_intrinsic*``
     - 390
     - 2
     - ``intrinsic``
   * - perm
     - ``bxb_perm*``
     - 232
     - 2
     - ``perm``
   * - cnp
     - ``bxb_cnp*``, ``bxb_ecn``
     - 1,211
     - 3
     - ``cnp``, ``ecn`` for ``bxb_ecn``
   * - vnu
     - ``bxb_vnu*``
     - 574
     - 2
     - ``vnu``
   * - msgmem
     - ``bxb_msgmem``
     - 168
     - 2
     - ``msgmem``
   * - sched
     - ``bxb_sched*``
     - 1,618
     - 4
     - ``sched``
   * - dec
     - ``bxb_dec``
     - 278
     - 2
     - ``dec``
   * - top
     - ``bxb_top``, ``bxb_load``
     - 659
     - 2
     - ``top_ref_ebn0``
   * - prims
     - ``bxb_fifo``, ``bxb_skid``, ``bxb_ram_*``, ``bxb_rst_sync``
     - 505
     - 2
     - ``prim_*`` of the file, the macro test for the macro tiling
   * - enc
     - ``bxb_enc*``
     - none yet
     - none yet
     - to be named with the encoder

``bxb_dec`` has no datapath line that can be drawn, so both of its rows are
control, and the three-row units cnp and regs take two datapath rows each to
keep the halves equal.

8.2 Operators
-------------

The operators are listed below in the order in which the script offers them.

.. list-table:: Fault operators
   :header-rows: 1
   :widths: 22 78

   * - Operator
     - Change
   * - ``invert-condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``eq-ne``
     - ``==`` and ``!=`` are swapped
   * - ``lt-le``
     - ``<`` and ``<=``, ``>`` and ``>=`` are swapped (never the nonblocking
       assignment)
   * - ``add-sub``
     - Binary ``+`` and ``-`` are swapped
   * - ``and-or``
     - ``&&`` and ``||``, binary ``&`` and ``|`` are swapped
   * - ``drop-term``
     - One operand of ``&&`` or ``||`` is removed with its operator
   * - ``const-plus-one``
     - An integer constant is raised by one
   * - ``flip-bit``
     - ``1'b1`` and ``1'b0``, ``'1`` and ``'0`` are swapped
   * - ``swap-operands``
     - The two results of ``c ? a : b`` are swapped

8.3 Running
-----------

``make mutant-ID`` copies ``rtl/`` to ``build/mutants/ID/rtl``, replaces the
row's old text there (it stops when the text is not found exactly once),
writes the test's file list with every ``rtl/`` path turned to the copy, and
runs the test's seeds in the simulator against the copy. The outcome is
decided as follows:

- killed: the run was built and started, and it failed or printed no
  ``PASS`` (the testbench's cycle watchdog counts);
- survived: every seed passed;
- not built: the simulator refused the copy, which is never a kill;
- timed out: the wall clock limit ``MUTANT_TIMEOUT`` (900 s) ran out, which
  is never a kill.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS`` and
fails unless each is killed. Rows proved equivalent or waived in the table are
listed and not simulated. ``make mutants-all`` runs every row,
``make mutant-proof-ID`` reruns the equivalence proof of a row and
``make mutants-record`` writes the outcomes of the last run into the table.

8.4 Changing the table
----------------------

A row leaves the table only when its copy does not build or its line is gone
from the RTL, and it then moves to ``dv/mutants/removed.tsv`` with the reason.
``draw.py refresh`` does this in one step. It also follows a line that moved
to another file of the same unit, and it draws one added row of the same unit
and class for every row that left. ``draw.py add UNIT`` adds the share of a
new unit, which is how the encoder rows will be drawn. Existing rows are never
drawn again, and row names are never reused.

8.5 Results
-----------

All 30 rows of the first draw were run in the simulator. In the first run 21
were killed and 9 survived, and none failed to build. Every survivor was then
dealt with as listed below. Each changed or added test passes its three
seeds on the RTL in the simulator and seed 1 in Verilator.

.. list-table:: Survivors of the first run
   :header-rows: 1
   :widths: 8 22 70

   * - Row
     - Outcome
     - Action
   * - M05
     - Equivalent
     - The changed default of ``next_code`` is read only with ``next_found``.
       Proved by ``make mutant-proof-M05``
   * - M06
     - Waived
     - Every CNP lane loads its last flag from the same signal in the same
       cycle, and the scheduler reads it only with an accepted output. Only
       the value before the first output differs, which no test can see. A
       proof would need the whole decoder core and a sequential check, which
       was not run
   * - M13
     - Killed by ``msgmem_reduced``
     - At 16 lanes every output symbol has offset 0. The new test runs the
       message memory testbench at 4 lanes
   * - M16
     - Killed by ``prim_ram_sp_macro_512x64``
     - The 300 by 70 array of the macro test selects its macro ahead of the
       changed line. The new test is tiled from the 256 by 32 macro
   * - M19
     - Equivalent
     - Both fields of the command are assigned after the default. Proved by
       ``make mutant-proof-M19``
   * - M20
     - Killed by ``regs``
     - The register test now checks all six status counters after every
       batch and after a clear
   * - M24
     - Killed by ``sched``
     - The scheduler test now has a frame without early stop whose
       iterations overlap, fails when a write of such a frame is held, and
       takes each zero answer of such a frame at its iteration's mark
   * - M27
     - Killed by ``top_abort``
     - ``top_ref_ebn0`` aborts no job. The existing abort test kills it
   * - M28
     - Equivalent
     - Every field of ``intr_mode`` is assigned after the default. Proved by
       ``make mutant-proof-M28``

The table now holds 26 killed rows, 3 proved equivalent and 1 waived, so one
of the two allowed waivers is used. To show that the proof setup can fail,
the proof of M05 was also run against the killed row M04 of the same module,
and it ended with a failed partition (exit code 2).

``make mutants`` covers all 13 units, because each unit's own tests pass in
the simulator. It took 3 min 54 s of wall time at ``-j3`` on a shared
8-core machine under a load of about 30, and 5 min of processor time, with
the top-level and decoder-core vectors already built. The proofs run outside CI. On the same
machine they took 17 min (M05), 7 min (M19 at two jobs) and under 1 min
(M28) of wall time.

9 Formal proofs
===============

The proofs run in SymbiYosys with ``make formal``. Each job is a ``.sby``
file in ``dv/formal`` with a wrapper module that drives the unit under proof
from free inputs, constrains them to legal traffic and instantiates a checker
module. The checker keeps a shadow of the state the properties need and
states every property twice: as a single-expression clocked assertion, which
the prover reads when ``FORMAL`` is defined, and otherwise as a concurrent
assertion with ``disable iff`` and an implication. The same checkers are
bound into the design in simulation by ``dv/formal/bxb_ecn_bind.sv`` and
``dv/formal/bxb_regs_bind.sv``, which the file lists of the unit tests
``ecn``, ``cnp`` and ``regs`` and of every top-level test include. A job that
times out or ends undecided fails, as does a missing engine.

9.1 Submission and completion rings
-----------------------------------

The job ``rings`` (``dv/formal/rings.sby``) takes ``bxb_regs_fetch`` (task
``fetch``) and ``bxb_regs_cpl`` (task ``cpl``) with submission rings of 4 and 2 slots and a completion ring
of 4 entries. The host model posts a slot only while its ring has a free slot
ahead of its own consumer copy, descriptor reads return four beats in order,
each completion write gets one response after its command and data, and the
oldest job by sequence number is offered for retirement with arbitrary
status, tag, ring and slot. Ring and completion bases are fixed after reset.

A size write (the ring clear) may arrive in any cycle in which the interface
accepts it (section 2.1 of the interface specification): for a submission
ring while the ring is stopped and holds no job in flight, for the completion
ring while both rings are stopped and no job is in flight. The wrapper then
sets its own producer and consumer copies of that ring to 0. A size write in
any other cycle is refused and has no effect, so it never reaches the units.
In task ``fetch`` a job is in flight from its descriptor read until the host
consumes it, which it does only after the last beat of that descriptor. In
task ``cpl`` the wrapper starts up to four jobs, each from an enabled ring,
offers the oldest for retirement with its ring, and ends it when its record
is written. A clear keeps the ring size. The engine is ABC's PDR, which gives
an unbounded proof. The properties are listed below.

.. list-table:: Ring properties
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``p_fetch_in_order``
     - A descriptor read takes the slot after the last one fetched from its
       ring, wrapping at the ring size, or slot 0 after a clear of the ring
   * - ``p_fetch_posted``
     - A slot is read only from an enabled ring and only when the producer
       index has passed it
   * - ``p_pending``
     - A ring asks for a read exactly when it is enabled and holds a posted
       slot not yet fetched, so no posted slot is left behind
   * - ``p_fetch_priority``
     - Ring 1 is served only when ring 0 has nothing pending
   * - ``p_seq_alloc``, ``p_seq_delivered``
     - Every read takes the next sequence number, and assembled descriptors
       leave in that order
   * - ``p_host_reuse`` (wrapper)
     - The fetch index never passes the producer index, so the host never
       reuses a slot before it was read
   * - ``p_prod``, ``p_seq_retire``
     - The completion producer and the retirement sequence advance by one on
       each successful record write and on nothing else, and the producer
       returns to 0 at a clear of the completion ring
   * - ``p_record_addr``, ``p_record_order``
     - A record goes to the entry at the producer index and carries the next
       sequence number and the phase of the current pass
   * - ``p_write_room``, ``p_write_halted``
     - No record is written into a full completion ring or after a failed
       record write
   * - ``p_ring_cons``
     - Each ring's consumer index advances by one for each record of that
       ring, and returns to 0 at a clear of the ring
   * - ``p_clear_stopped``, ``p_clear_idle``
     - A submission ring is cleared only while it is stopped, and the
       completion ring only while no record is being written

The wrapper property ``p_host_reuse`` is stated only in the proof, because
the wrapper does not run in the simulator. Every checker property also runs
as a concurrent assertion in the simulator. A copy of each checker with
``p_clear_stopped`` or ``p_clear_idle`` inverted failed the ``regs`` unit
test at seed 1 with that assertion's message, which shows that both new
assertions are bound and evaluated there.

The link between the two units, by which the job table offers each fetched
descriptor for retirement under its own sequence number, is not part of the
proof. The top-level tests check it through the completion order check of
section 2, and ``bxb_regs_cpl`` asserts that the offered job carries the
expected sequence number.

9.2 Elementary step
-------------------

The job ``ecn`` (``dv/formal/ecn.sby``) takes ``bxb_ecn`` at GF(16) with
``nm_max`` = 4, two check slots and four frontier bubbles, which is the
smallest frontier that holds nm + 4 extractions at nm = 4. The wrapper keeps
the two operand messages of each slot. They are sorted, hold distinct
symbols below 16 and 1 to 4 entries, and their entries may arrive one at a
time after the check starts. A read of an entry that has not arrived returns
an arbitrary value. nm is 1 to 4 per check, and a check arrives in a slot
only after the previous message of that slot has finished. The properties
are listed below.

.. list-table:: Elementary step properties
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``p_sorted``
     - Every entry has an LDR no lower than the previous entry of its message
   * - ``p_distinct``
     - No symbol is written twice in one message
   * - ``p_symbol_range``
     - Every symbol lies inside the field
   * - ``p_entry_pair`` (wrapper)
     - Every entry is the XOR of the symbols and the saturated sum of the
       LDRs of one operand pair of its own check
   * - ``p_index``, ``p_count_max``, ``p_finish_count``
     - Entries are written at consecutive indices, at most nm of them, and
       the final count equals the entries written and is at least 1
   * - ``p_write_open``, ``p_finish_open``, ``p_load_free``
     - Entries and the final count belong to a check that has started and
       not finished, and a slot is loaded only once its previous message
       has finished
   * - ``p_progress``
     - A check whose operands are complete when it starts has written its
       final count within nm + 4 cycles of the cycle after it was loaded

The job runs in two tasks. ``ecn:prove`` asks PDR for an unbounded proof
within 180 s. ``ecn:bmc`` checks every property to a depth of 8 cycles from
reset with ABC's BMC. The wrapper reads the operands through the row and
column ports of the reworked step, which replace the whole-message inputs.

9.3 Results
-----------

The results below were measured with ``make formal`` on a shared 8-core
machine. The ring jobs were run again with the ring clears free, by
``make formal-rings-fetch formal-rings-cpl``, and the ECN jobs were not.

.. list-table:: Formal results
   :header-rows: 1
   :widths: 16 14 70

   * - Job
     - Result
     - Notes
   * - ``rings:fetch``
     - Pass
     - Unbounded proof by PDR of every fetch property with the ring clears
       free, 17 s (36 s in an earlier run). One run, with the unread count
       of the wrapper written as two conditional updates, ended at the
       300 s limit under a load average of about 30 with almost no processor
       time given to the engine. It was not repeated in that form
   * - ``rings:cpl``
     - Pass
     - Unbounded proof by PDR of every completion property with the ring
       and completion clears free, 82 s (191 s in an earlier run)
   * - ``ecn:bmc``
     - Pass, bounded
     - No property fails within 8 cycles of reset, 24 to 81 s. This depth does
       not reach the end of a check at nm = 4, which needs about 10 cycles,
       so it is short of the proof that the specification asks for
   * - ``ecn:prove``
     - Fails (time-out)
     - PDR proved ``p_write_open``, ``p_finish_open`` and ``p_load_free``
       within the 180 s limit and left the other nine undecided

The ECN results were taken on the reworked step with the row and column
operand ports. Against a step with whole-message operand inputs the ECN
wrapper does not elaborate, and both ECN tasks fail. ``make formal`` fails
as long as ``ecn:prove`` does. With the ring clears free, three planted
faults in copies of the ring units each made the proof fail within a few
seconds: a fetch unit that ignores a ring clear (``p_fetch_in_order``,
``p_pending`` and ``p_host_reuse``), a completion unit that ignores a
completion ring clear (``p_prod``) and one that ignores a ring clear in its
consumer index (``p_ring_cons``). ``p_clear_stopped`` and ``p_clear_idle``
hold in the proof by the wrapper's rules for a clear, so they check the
register block's refusal of size writes only in simulation. Two planted
faults in copies of the ring
units (a fetch index advanced by two, a phase bit flipped on the wrong
entry) and a completion ring that ignores its full test each made a
property fail. In simulation, a duplicate filter removed from a copy of the
step and the same phase fault each made the bound checkers fail the unit
tests ``ecn`` and ``regs``.

With the checkers bound in, the simulator passed ``ecn`` and ``regs`` at
seeds 1 and 2, ``cnp`` at seed 1 and the top-level tests ``ref_ebn0``,
``abort_wrap``, ``bus_errors`` and ``reset`` at seed 1, and the Verilator
coverage builds passed ``regs``, ``ecn`` and ``cnp`` at seeds 1 to 3. The
other runs of ``make test`` were not repeated with the checkers. With
``p_clear_stopped`` and ``p_clear_idle`` added, the simulator passed
``regs`` at seeds 1 to 3, ``priority`` at seed 1 and ``irq`` at seeds 1
and 2, Verilator passed the same runs, and no other test was repeated.

10 Coverage
===========

Every Verilator test build carries line, branch and user coverage
(``VERILATOR_COV`` in the Makefile, ``--coverage-line --coverage-user``), and
every Verilator run writes its counts beside its log as
``build/test/TEST/verilator-SEED.dat``. ``dv/coverage/coverage.vlt`` turns the
counters off in testbench files, so only the RTL is measured. ``make
coverage`` runs the Verilator runs of every test with a Verilator build (the
top-level tests on the reduced configuration of their own runs), merges their
databases with ``verilator_coverage`` into ``build/coverage/merged.dat`` and
runs ``dv/coverage/report.py`` on the result. No second build is made, so in
CI the target shares its runs with ``make test``. ``VERILATOR_COV=`` on the
make command line builds without the counters.

A point counts as hit when any instance of it was hit, and a source line
takes the count of the narrowest block or branch that holds it. The script
writes ``build/coverage/report.txt`` with the lines and branches of every
file under ``rtl/`` and the total. The target fails when either total is
below 90 %, when a cover point of ``dv/coverage/cover_points.txt`` is missing
or was never hit, when a file of ``rtl/*.sv`` has no point in any run and no
exclusion, when a run failed and is not a known failure, when a run wrote no
database, or when a record cannot be parsed. A known failure still adds its
counts.

The cover points are those of section 5, and ``cover_points.txt`` names the
cover property of each. The tests and the scoreboard set a flag in
``bxb_tb_pkg`` when a point is reached, and a cover property in ``tb_top``
counts it, so the counts come from the coverage database.

The exclusions are listed in ``dv/coverage/exclusions.txt``, one rule a
line with its reason. They are given below.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Reason
   * - Assertion blocks of ``rtl/*.sv``
     - Code under ```ifndef SYNTHESIS`` runs in simulation only and is not
       synthesized
   * - ``rtl/macros/*.sv``
     - Simulation models of the ASAP7 macros, replaced by the macros in
       synthesis
   * - ``bxb_gf_tables_pkg.sv``, ``bxb_offset_table_pkg.sv`` may hold no
       point
     - Packages of constant tables without statements
   * - ``bxb_top.sv``, ``bxb_dec.sv``, ``bxb_sched.sv`` may hold no point
     - Instances and continuous assignments only, which line coverage does
       not count
   * - ``bxb_pkg.sv``, ``bxb_host_pkg.sv``, ``bxb_enc_pkg.sv``,
       ``bxb_ram_pkg.sv``, ``bxb_sched_pkg.sv`` may hold no point
     - Types, constants and functions, in which Verilator placed no counter

A rule of the scope ``empty`` only lets a file hold no point, and a point
that such a file gains later still counts.

``COV_TESTS`` selects the tests. By default every test with a Verilator
build takes part, which leaves out ``dec``, whose 16-lane build does not fit
in the build machine's memory.

10.1 Cost of the counters
-------------------------

The counters were measured on the CNP unit test, built once without and once
with ``--coverage-line --coverage-user`` and run at seeds 1 to 3 on each
build. Testbench counters were on in both builds, as before
``coverage.vlt``. The machine was shared, at a load of 15 to 30 on 8 cores,
so the processor times below are the figures to compare.

.. list-table:: Cost of the coverage counters, CNP unit test
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Without counters
     - With counters
   * - Build, user and system processor time
     - 821 s and 11 s
     - 924 s and 147 s
   * - Build, wall time
     - 645 s
     - 1,186 s
   * - Three runs, processor time
     - 121.9 s
     - 122.5 s

The counters add about 13 % of user time and 29 % of processor time to the
build and nothing measurable to the runs. A second build, as in the earlier
flow, costs a whole build again, so the counters stay in the test builds.

The top-level build with the counters (``make vbuild-top_ref_ebn0``) took
4,468 s of wall time and 3,078 s of user and 1,179 s of system processor time
at a load of 5 to 30, most of it in the compile of its largest unit. The same
build without the counters was not timed, so the cost of the counters on the
top level is not known. The runs with the counters took 2 s
(``enc_rate``) to 190 s (``random``) each. The merge and report of 22 databases
took about 1 s.

10.2 Results
------------

``make coverage`` was run to its end by ``.ci/run`` on a clean clone. It
merges the counts of every Verilator run of ``make test``: every seed of the
unit tests with a Verilator build and of the top-level tests at four lanes.
The decoder-core tests have no Verilator build, and the known failure
``top_throughput/verilator-1`` stops on its error before it writes its counts,
so it is left out. The results are listed below.

.. list-table:: Coverage of make coverage
   :header-rows: 1
   :widths: 40 30 30

   * - Files
     - Lines
     - Branches
   * - Every measured file of ``rtl/*.sv``
     - 3,630 of 3,766 (96.4 %)
     - 1,202 of 1,268 (94.8 %)
   * - ``bxb_vnu_sortnet.sv``
     - 10 of 49
     - 6 of 28
   * - ``bxb_cnp_lane.sv``
     - 80 of 140
     - 36 of 58

Every cover point of section 5 was hit, and every file of ``rtl/*.sv`` has
points or an exclusion. 204 lines and branches were excluded by the rules.
The two files listed are the only ones below 90 % of their lines. The missed
lines of these two files that were looked at in the annotated output lie in
functions that compute the network and ring wiring, which appear to run at
elaboration only. No exclusion was added for them, because their callers
were not checked, and no test was added.
