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
       per buffer, read data and write responses held back on request (read
       data from a given burst of a buffer on), AXI4 rule checks, the cycle
       of every request and write response of a buffer
   * - Host
     - ``bxb_tb_host.svh``, ``bxb_tb_axil_if.sv``
     - AXI4-Lite master with random gaps on every channel, code windows with
       read-back and commit, offset table, rings, aborts
   * - Loader
     - ``gen_vectors.py``, ``bxb_tb_env.svh``
     - LLR frames, soft input buffers and descriptors in memory, canary
       fill of every output buffer
   * - Encoder monitor
     - ``bxb_tb_enc_mon.sv``, ``bxb_tb_enc_watch.svh``
     - Bound into ``bxb_enc``: cycles of each job's offer, take, read and
       write commands, last information beat and result, seen at the
       unit's ports only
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
     - One class per scenario of section 4. ``regs`` drives the AXI4-Lite
       port with its own driver, which offers a write's address and data in
       the same cycle and keeps every valid high from one access to the next

Every random choice goes through one seeded generator per component, so a
seed gives the same traffic in both simulators. Inputs of the design change
one time unit after the rising clock edge and its outputs are sampled at the
falling edge, which keeps the testbench free of races in either simulator.
The hierarchical paths of the monitors are kept in ``bxb_tb_paths.svh`` and
nowhere else. The encoder monitor is bound into ``bxb_enc`` by module name
and reads only its ports. A frame starts with the job handshake of the frame
control, which carries the job's sequence number. ``vnu_out`` is the output
of the VNU array. ``wr_msg`` is taken at the divide output of the
permutation unit, which is already rotated into bank order, so the
scoreboard turns each port back by its shift modulo 16 before comparing.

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
   * - fixed
     - 100 %
     - 2
     - none

A write response is sent 1 to 3, 1 to 21 and 1 to 126 cycles after the last
data beat in the fast, random and slow profiles, and one cycle after it in
the fixed profile. With the fixed profile and a host that inserts no gaps, a
job repeats its cycles from its doorbell, which lets ``abort_enc`` aim its
aborts.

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
     - Fixed-point model in the job's mode (EMS or min-max), or the outcome
       the test forces (abort, bus error, invalid descriptor or code)
   * - Offset of a decode job
     - When the job is submitted, the table of its mode holds the offset
       that the model used for its vector, as reset or as written by the
       test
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
   * - Symbol output
     - Every record byte (count, gamma, the first K entries, zeros past the
       count and padding) against the model's lists E(n), packed at the
       job's K. Where the model packed the vector's K itself, its bytes must
       equal that packing when the vectors are read. Written in full by a
       decoded job, also after a decision or soft output write error, and
       with only the failed burst missing after a symbol output write error.
       The 64 bytes on each side of the buffer keep their guard value
   * - Symbol output traffic
     - AXI ID 4 for symbol output bursts and for nothing else, at most 8 of
       them in flight, one stream in address order, every strobe set. The
       completion record's AW comes after the last B response of the
       job's decisions and symbol output
   * - Untouched buffers
     - Decision buffers keep their canary after an abort or a read error;
       symbol output buffers keep theirs, with no burst issued, for a job
       without ``SYM_OUT`` and after an abort before the end of the soft
       pass, a read error or a refused descriptor; invalid and failed
       descriptors cause no data traffic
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
     - Allowed only after an early stop or an abort, at most one iteration.
       Soft-pass beats of the VNU are counted apart and not compared with
       the trace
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
* A decision write burst of a job shows that its decode has finished, and a
  codeword write burst that its codeword write has started, because an abort
  in any earlier state leaves those buffers unwritten. A job reports its
  result only after every write response of its data, so an abort performed
  while such a response is held back meets the job after its decode or
  encode, and the job must complete with the model's result.
* A job whose descriptor has been read while the job ahead of it waits for
  held LLR data, and which has issued no LLR read, has not been handed to the
  decoder. Aborted then, it must complete ``ABORTED`` and never read its LLR
  buffer. A decoder that had already taken the job would be loading it, and
  a load aborted before its first burst has no outstanding burst to finish
  either.
* A job whose LLR reads have been issued has passed validation step 2 and
  holds its slot. A code is committed only when every job submitted on it
  has done so, and no job is submitted on it until its active bit has
  turned, so each job's code is known.
* An ``ABORT`` write performed at edge W shows ``BVALID`` from the cycle
  after W, and the job table compares it in the cycle that ends at edge
  W + 2. An encode job taken by the encoder (``job_valid`` and
  ``job_ready`` of ``bxb_enc``) in that cycle or later had not been handed
  to the encoder when it was judged, so it must complete ``ABORTED`` and
  never read its information buffer. A job taken earlier is judged by the
  encoder, which receives the abort in the cycle that ends at edge W + 4.
* An encode job whose write command (``wr_cmd_valid`` of ``bxb_enc``) is
  raised in or before that cycle is writing its codeword and must complete
  with its own status. The test takes the output stage to raise the command
  at most two cycles after it takes the job, so a job that completes ``OK``
  with its command raised more than two cycles after that cycle fails.
  Between the two either outcome is accepted.
* A decode job whose LLR or soft input read error has returned while later
  bursts of the same buffer are outstanding is still loading, and an encode
  job in that state is still reading its information, so an abort then
  must give ``ABORTED``. A decode job whose decision write has met its error
  has finished its decode, and an encode job whose codeword write has met
  its error is writing its codeword, so an abort then is ignored and the job
  reports ``DATA_BUS_ERR``, as it does once its record write has started.
* The register port handles one write and one read at a time. The next
  write address is taken only once the previous write response is shown
  (``BVALID``), in that cycle or earlier. The next read address may be
  taken before the previous read data is shown, but only once the data of
  the read before that has been accepted.
* A read whose address is taken in the cycle in which the last half of a
  write is taken, or later, returns the written value. A read taken earlier
  may return the old or the new value.
* A refused ``CT_DATA`` access has no effect, so it does not move
  ``CT_SEL``. ``CT_DATA`` bits [31:24] read 0, since a window word has 24
  bits.
* The strobe rule holds for every register, including ``IRQ_STATUS``,
  ``CTRL.CNT_CLEAR`` and ``CT_COMMIT``. A write to ``ABORT`` with partial
  strobes, which section 2.1 of the interface specification refuses with
  SLVERR, is not tested.
* ``Rn_PROD`` and ``CQ_CONS`` are read back only with ``LOG2`` = 8, where
  the modulo of the ring size keeps every bit. The reset value of
  ``CT_DATA`` (word 0 of a code window reads 0 after reset) is not tested.

3 Vector files
==============

``dv/tb/gen_vectors.py`` writes one folder per test under
``build/tb/vectors``. It encodes random information (with a CRC-32 tail
where the job checks it) with the model's encoder, checks each codeword with
galois, sends it over BPSK and AWGN with a fixed seed, decodes it with the
model's job function in the job's mode, and converts the model trace. The
offset is the reset value of the table of that mode unless the plan names
a value for the test to write. A test whose frames would need two values
of one table entry is refused by the generator, because the entry holds one
value for every job that reads it. Where a test needs a given outcome (an early stop, a limit
failure, a CRC failure, short check messages or saturation) the generator
tries up to 12 fixed seeds and fails when none reaches it. Saturation is
reached when some message entry has LDR 31 and some message of fewer than q
entries has its last LDR plus the offset above 31, so that gamma_mm is
clipped to 31.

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
     - field (0 to 2), nm, reset value of the EMS offset table, for every
       field and nm of the test's EMS jobs
   * - ``offset_mm``
     - field, nm, reset value of the min-max offset table, for every field
       and nm of the test's min-max jobs
   * - ``job``
     - vector, definition, nm, iteration limit, flags (bit 4 ``MIN_MAX``,
       bit 5 ``SYM_OUT``),
       punctured start and length, shortened start and length, offset of
       the job's mode that the model used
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
   * - ``symk``
     - K of the vector, 0 without ``SYM_OUT``. Written with ``symlist`` and
       ``symout`` for the decode vectors of ``random`` and of the ``sym_``
       tests only
   * - ``symlist``
     - N, then one line per symbol with the count and gamma of E(n) in
       decimal and nm entries in hexadecimal as symbol times 32 plus LDR,
       0 past the count
   * - ``symout``
     - the model's symbol output bytes at K (count 0 without ``SYM_OUT``)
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
     - Reset value of every register but the offset tables, decoding after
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
     - Only the named job is aborted, and the later jobs in the empty and
       the completed slot complete with the model's result (DR-14)
   * - ``abort_late``
     - Ten abort cases of short GF(16) decode and encode jobs, each
       performed in a state that the memory holds (section 4.4), from an
       abort left pending in a ring that is then resized to an abort with
       the completion ring halted, followed by a reset
     - Each state reached, or the test fails; every outcome of section 4.4
   * - ``abort_queued``
     - Abort of a job that was read and validated while the job ahead of it
       waits for its held LLR data
     - ``ABORTED`` with no LLR read and no decision write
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
     - 64 jobs per seed and one more per code rewrite, in four batches over
       both rings. Fourteen
       directed frames (nm = q at GF(16), limits 1 and 32 with and without
       early stop, a wrong CRC, two limit failures, Z = 48, dc = 8 at
       N = 576, mixed column weights, HARQ input and output, a fully
       shortened block column with a punctured parity column), two directed
       min-max frames (GF(64) at nm = 32 with CRC and HARQ input and output,
       GF(256) at Z = 48 with shortening and puncturing) and a pool of 22
       drawn frames over the eight test codes, nm 4 to 32, limits 1 to 32,
       CRC on and off, puncturing and shortening. Each pool frame is in
       min-max mode with probability 0.4, drawn by a generator of its own so
       that the other draws of the pool are unchanged. Mixed in at random:
       aborts with LLR bursts held outstanding, aborts at a drawn point of
       the job or of its decode, aborts before the descriptor read with
       ring 1 stopped, SLVERR on LLR and soft input reads, on decision and
       soft output writes and on a descriptor read, invalid descriptors, an
       unprogrammed code, ring and completion ring sizes of 4 to 16, a
       memory profile drawn per batch, and a rewrite and commit of a code
       entry per batch while jobs of its old contents run. Each decode job
       has ``SYM_OUT`` with probability 0.35 and K drawn from 1 to nm, by a
       generator of its own, and the first flagged job of a plain mix and
       about one in ten after it get SLVERR on a symbol output write.
       Encode jobs: two
       of each of the eight codes and of ``gf64_w3_z48_n480`` (weight-3
       first parity column of three shifts) and ``gf64_singular_z16_n64``,
       which are not encodable, and drawn among the decode jobs about one
       job in four, with aborts while the information reads are held, aborts
       at a drawn point, SLVERR on an information read and on a codeword
       write. The rewritten entries hold encodable codes only, and each
       rewrite holds the information of an encode job of the old code until
       after the commit
     - Every check of section 2 on every job; a decoded job matching the
       model in each mode, a successful job in every field, early stop,
       limit failure, CRC failure, limits 1 and 32 and
       a fully shortened column all reached, every armed error met, no
       decision write and no ``SOFT_OUT_FULL`` after a load abort, no LLR
       read for a job aborted before its fetch; a symbol output matching
       the model and a symbol output write error met. Every codeword equal to the
       model's and galois H·c = 0 of each; an encoded codeword in every
       field and of a weight-3 first parity column, ``NOT_ENCODABLE``
       records, an information read error and a codeword write error met, an
       encode aborted with its reads outstanding and no codeword written by
       it, and a rewrite with encode jobs of the old code in flight
   * - ``sym_out``
     - Eleven flagged jobs on both rings: GF(16) at nm = q = 16 and K = 16,
       GF(16) min-max at K = 1, GF(64) of mixed column weights at K 7 with
       shortening and puncturing and at K = nm = 12 in min-max with a fully
       shortened column, GF(256) at K = nm = 32 and in min-max at K 23, the
       GF(16) code of weight 3 in every column at K 15 and in min-max at
       K = nm = 6, an early stop in iteration 1, an iteration limit of 1 and
       a limit failure
     - Every record byte against the model; a matching job in every field,
       mode and column-weight kind, at nm = q, K = 1, K < nm, K = nm, with
       puncturing and shortening, stopping in iteration 1, at a limit of 1
       and with ``DECODE_FAIL``; the guard bytes around each buffer
   * - ``sym_small``
     - Nine flagged jobs at nm 4, back to back on one ring with a fast
       memory and no host gaps: GF(16) at N = 64 with weight 2 in every
       column (K 1 to 4, one min-max) and with weight 3 in every column
       (K 2 and 4, one min-max, one at one iteration). Two jobs without the
       flag that stop in iteration 2 are placed two places behind flagged
       ones
     - A matching symbol output for each column weight whose job found the
       output stage idle, with every job ahead completed before its first
       soft-pass message, so the output stage waited for the last soft write
       (DR-SO-2). An early stop with and without the flag, and a job without
       the flag whose first LLR read came between the first soft-pass
       message of a flagged job ahead and that job's completion
   * - ``sym_fields``
     - ``VERSION`` as 0x00010002. Flagged GF(16) jobs with ``sym_addr`` 1
       and 8 bytes off alignment, K of 0, 33 and 255 (step 1), K above nm at
       nm 8 and nm = q = 16 (step 3), K 0 and a misaligned address on an
       unprogrammed entry, K above nm on an unprogrammed entry; valid jobs
       at K = nm, K = 1 and K = nm = q with the reserved bytes 0x06 and
       0x07 written; jobs without the flag carrying K 0, K 40 and a
       misaligned address
     - ``INVALID_DESC`` for steps 1 and 3, ``INVALID_CODE`` where step 2
       fails first, no data traffic and an untouched buffer for each
       refused job, the model's records for the valid ones, and no symbol
       output without the flag
   * - ``sym_abort``
     - Ten cases on flagged GF(16) jobs at N = 64: an abort before the
       fetch, while offered behind a job whose LLR reads are held, while
       loading with its LLR reads held, in the third iteration, right after
       the last check message of a flagged N = 576 frame at nm 32 (between
       its stop and its soft pass, with no soft-pass message seen), once the
       first soft-pass message of the same frame is seen (in its soft pass)
       and with its symbol output under way and its responses held; SLVERR
       on an LLR read, on a decision write and on a symbol output write.
       Each case is followed at once by a flagged job and a job without the
       flag
     - ``ABORTED`` with an untouched symbol output buffer for every abort
       up to the soft pass, the abort during the readout ignored and the
       records written, the records written after a decision write error,
       partial after a symbol output write error; both jobs behind each
       case match the model and no watchdog fires; every case reached
       (DR-SO-1)
   * - ``sym_mix``
     - Reference frames: a flagged job (K 16) then two jobs without the
       flag that stop after two iterations, run once with the flag
       dropped and once with it, on a fixed-latency memory; twelve flagged
       (K 16 and 5) and plain jobs back to back on the random profile,
       among them plain jobs two places behind flagged ones; two flagged
       jobs (K 16 and 5), a job with ``HARQ_OUT`` and a plain job back to
       back on the random profile; four flagged frames of N = 576 at
       K = nm = 32 and four fixed iterations with a fast memory
     - Every record and message against the model under random write
       response latency. Printed: the wait of the job whose load trails a
       readout (its frame start after the job ahead, flagged against
       plain), the readout rate in beats a cycle, and the frame interval at
       K = nm = 32 and N = 576 (DR-SO-3, DR-SO-4). The job with
       ``HARQ_OUT`` must be offered while the first job's records are read
       out of its load half, start its LLR reads and soft output writes no
       earlier than that readout can end, and match the model with its soft
       output, and the count of such jobs is printed (DR-SO-8)
   * - ``sym_throughput``
     - The eight frames of ``throughput`` with ``SYM_OUT`` at K = 16
     - Frame interval between completion record writes at most 4,500
       cycles, printed with the make target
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
       cycles before its timer event, and one completion with ``CPL``
       masked that is enabled once it has set the bit. Before that
       completion the host's service is stopped and ``CPL`` is cleared, so
       only the completion sets the bit. Last come two failed completion
       record writes with the host's polling stopped, each followed by a
       reset: the first with ``ERR`` enabled, the second with ``ERR`` masked
       and enabled once it is set. Then ``IRQ_COUNT`` is lowered from 8 to 2
       with three completions counted and the timer off, which must set
       ``CPL`` at the edge of the write
     - ``irq`` in every cycle and every ``IRQ_STATUS`` and ``IRQ_ENABLE``
       read against the interrupt model (section 2.1), ``GLOBAL_ERR`` after
       each failed record write. Count, timer and error events, clears of
       both bits, every enable value, each bit enabled while set and a W1C
       at the edge of a setting event all occur. The enables after the
       masked completion and the masked ``ERR`` must each be seen as a bit
       enabled while set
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
   * - ``regs``
     - Every register read after reset, ``VERSION`` as 0x00010002 and the
       offset tables against ``OFFSET_RESET`` and ``OFFSET_MM_RESET``.
       Every word below 0x200 that the map does not name, among them the
       34 words that interface section 6 leaves out of the offset tables,
       and 33 words above it, read and written, also through addresses
       with other bits [31:12] and [1:0]. A walking one and a walking zero
       on every field bit of every RW register (per nibble in the offset
       tables, with the reserved nibbles of nm below 4 and above 32
       written and read as 0), strobes other than 0xf on every RW register, ``IRQ_STATUS``,
       ``CTRL.CNT_CLEAR``, ``CT_DATA`` and ``CT_COMMIT``, writes to every RO
       register, the code window of two codes up to word 96 and the refused
       words 97 and 127. Bursts of writes and of reads back to back, with
       ready stalls, and a write and a read offered in the same cycle or
       one or two cycles apart, also on ``CT_DATA``. Then four GF(16) jobs:
       one completion with ``CPL`` masked, one job held in flight by its LLR
       reads, and the size writes of a stopped ring holding an aborted slot
       and of a completion ring that has wrapped
     - SLVERR with data 0 for every refused access, and no register changed
       by it; ``IRQ_STATUS`` W1C of each bit, ``CNT_CLEAR``; ring and
       completion ring registers refused while a job is in flight and
       ring 1 writable beside it; a commit mask with a busy code refused
       whole; a busy window read but not written; the indices, fetch
       index, pending abort and phase reset by the size writes; the
       ordering readings of section 2.1
   * - ``minmax``
     - Min-max jobs on both rings: GF(16) at nm = q with CRC, GF(16) at
       nm = 8 with offset_mm 15 written and LLRs at 8 dB Eb/N0 that drive
       LDRs to 31 and clip gamma_mm at 31 (section 3), the reference code,
       GF(64) at nm = 20 with offset_mm written one above its reset value
       (one below where that is 15),
       GF(256) at nm = 32 and a GF(256) limit failure. Among them an EMS job
       of GF(16) at nm = 8 and two encode jobs whose descriptors carry flags
       0x10 and 0xff
     - Every message entry, decision, status and iteration count against
       the model in min-max mode; a matching min-max job in every field, at
       nm = q, at offset_mm 15 and at a written offset_mm. Each written
       nibble reads back, and the nibble of the other table at the same
       field and nm keeps its value. Both codewords equal to the model, with
       ``iterations`` and ``flags`` 0 in their records, and galois H·c = 0
   * - ``mode_switch``
     - Nine decode jobs at five fixed iterations, submitted back to back on
       ring 0 with a fast memory. EMS and min-max take turns on the
       reference code at nm = 16, then across codes: GF(256), GF(16) at
       nm = q, the reference code at nm = 12, GF(256) and GF(16)
     - Every message entry against the model in both modes. A switch to
       each mode, on the same code and on another code, with the LLR read of
       the later job issued before the decision write of the job ahead, so
       that it loaded while that job decoded
   * - ``abort_enc``
     - Encode jobs of ``gf16_z16_n64`` on ring 0, fixed memory profile,
       host without gaps. Each group is one doorbell for the jobs ahead, the
       aborted job and one job behind it, with one abort per group at an
       offset from the doorbell. A group without an abort gives the cycles
       of each event first. With four jobs ahead, three of which hold the
       encoder's sets by held information reads, the offsets cover the
       ring, the descriptor fetch, validation, the offer and the take.
       Alone, they cover the take, the information read, pass 1, the solve,
       the codeword write, the result and the completed job
     - A job taken in or after the cycle of the compare completes
       ``ABORTED`` with no information read; a job whose write command came
       by the encoder's abort cycle keeps its status (section 2.1); every
       codeword of a job that was not aborted equals the model and passes
       galois; every job completes once, in order. An abort in each stage
       and a take in the cycle of a compare must occur
   * - ``abort_bus_error``
     - Fifteen cases: SLVERR on an LLR read, a soft input read, a decision
       write, an information read and a codeword write, each with an abort
       performed before the error reaches the job, after it while the job
       still reads or writes, and after the job has reported its result
       (its record write response held). A read error is met on the first
       burst of a buffer of several bursts, with the later bursts held,
       where the abort comes after it. Each case is followed by an encode
       job
     - ``ABORTED`` before the error and after a read error; ``DATA_BUS_ERR``
       after a write error and after the result (section 2.1); every armed
       error met a transfer, or no write was issued after the abort;
       ``SOFT_OUT_FULL`` 0 and no decision write for an aborted decode;
       every job completes once, in order, and every case is reached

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
     - Every codeword write held back while three jobs fill the sets, then a
       job offered with ``job_aborted`` and a normal job behind it. The
       aborted job must complete ``ABORTED`` with no read command and no
       write, and the job behind it must read and encode as usual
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

4.2 Gate-level test of the block
--------------------------------

``make gls-top`` runs the reference-code test and the min-max test on the
synthesized netlist of the whole block at the reduced configuration (``CFG_REDUCED``, four lanes).
The block is synthesized in the parts of ``make synth``. The wrapper
``dv/gls/bxb_top_reduced.sv`` is synthesized with the VNU and CNP lanes as
black boxes, then one VNU lane and one CNP lane with the parameters that the
top netlist gives their boxes. ``dv/gls/gls_netlist.py`` joins the three
netlists and fails unless every box of a lane carries the parameters that
the lane was synthesized with, each lane netlist defines its module once and
no module is defined in two netlists.

The joined netlist stands behind the shell ``dv/gls/bxb_top_gates.sv`` in
place of ``bxb_top``, with the ASAP7 cell models and the macro models, and
every flop, latch and memory starts from X. The shell fails the run unless
every control output is known on every cycle after reset is released. These
are the valid and ready outputs of both AXI ports and ``irq``.

The reference-code run takes the vectors ``gls_ref``, which are the last
three frames of ``ref_ebn0`` (a CRC failure, a frame at the iteration limit
and an early stop), so every check of that test applies. The min-max run
takes the full vectors of ``minmax`` (min-max jobs of all three fields, one
at nm = q, one at offset_mm 15 with saturated LDRs and one with a written
offset_mm, an EMS job and two encode jobs). The pairs of test and vectors
are listed in ``GLS_TOP_RUNS``. The netlist keeps none of the decoder nets
that the message monitors watch, so ``dv/gls/bxb_tb_msg_mon_gates.sv`` takes
their place and no message trace is compared, and the min-max test's check
that messages of a min-max job were compared applies only where the monitors
run. Completions, statuses, iteration counts, decisions and encoded
codewords are checked as in the RTL runs. ``GLS_TOP_REUSE=1`` runs the netlists of an earlier
synthesis again.

4.3 Seeds outside CI
--------------------

Before the release, ``random`` and the protocol tests were run on seeds that
CI does not run, in the simulator at the full configuration (16 lanes).
These runs are outside CI and were made once, one at a time, on the RTL and
testbench of this commit. A seed that a test does not list is run by giving
the test's seed list on the make command line, and the target writes the
test's vectors first. The simulator's seed N sets the stimulus seed printed
at the start of the log. The runs were made with ``RUN_TIMEOUT=2400``
because the core was shared with other work, and the cycle watchdog of
every test kept its usual value. The extra seeds and their results are
listed below.

.. list-table:: Extra seeds in the simulator
   :header-rows: 1
   :widths: 18 16 36 30

   * - Test
     - Seeds
     - Result
     - Make command
   * - ``random``
     - 4 to 17
     - Pass, 68 to 71 jobs each, all matching the model, and 18 to 23
       codewords confirmed by galois
     - ``make prun-top_random-N TOP_SEEDS_random=N``
   * - ``abort``
     - 3 to 7
     - Pass
     - ``make prun-top_abort-N TOP_SEEDS_abort=N``
   * - ``reset``
     - 3 to 7
     - Pass
     - ``make prun-top_reset-N TOP_SEEDS_reset=N``
   * - ``bus_errors``
     - 3 to 7
     - Pass
     - ``make prun-top_bus_errors-N TOP_SEEDS_bus_errors=N``
   * - ``irq``
     - 3 to 6
     - Pass
     - ``make prun-top_irq-N TOP_SEEDS_irq=N``
   * - ``code_swap``
     - 3 to 6
     - Pass
     - ``make prun-top_code_swap-N TOP_SEEDS_code_swap=N``
   * - ``priority``
     - 3 to 6
     - Pass
     - ``make prun-top_priority-N TOP_SEEDS_priority=N``
   * - ``harq_chain``
     - 3 to 6
     - Pass
     - ``make prun-top_harq_chain-N TOP_SEEDS_harq_chain=N``
   * - ``abort_wrap``
     - 3 to 6
     - Pass
     - ``make prun-top_abort_wrap-N TOP_SEEDS_abort_wrap=N``

All 49 runs passed, so no seed was added to CI and no known failure was
listed. A run of ``random`` took 2.7 to 7.5 minutes of wall time and a run of
the other tests 1.8 to 5.4 minutes, on one core shared with other jobs. The
first run of each test includes the vector generation, about two minutes.

``random`` counts its aborts after the last ``vnu_out`` message of a job
(``late_aborts`` in its log) but does not require one, and in these runs
such an abort was met in only two of the fourteen seeds (13 and 17). It may
also meet a decode that has not finished, so ``random`` accepts either
outcome. The abort after the end of a decode is therefore reached in every
CI run by ``abort_late``, with the outcome fixed (section 4.4).

4.4 Abort cases
---------------

The interface specification (section 9.5) decides the outcome of an abort
by the state of the job in the cycle the ``ABORT`` write is performed. The
states are listed below with the test that reaches each one in every run.
``abort_late`` holds a descriptor read, a write response or the completion
ring until the abort has been performed, and checks the state again once
the write response of the abort has returned. It prints each case reached
with its cycle and fails when a state was missed or fewer than its ten
cases were reached.

.. list-table:: Abort cases
   :header-rows: 1
   :widths: 30 34 36

   * - State of the job
     - Outcome
     - Reached by
   * - Slot empty, or its job already completed
     - Ignored, the next job in the slot completes with the model's result
     - ``abort_wrap`` (both, each slot reused), ``abort`` (empty slot)
   * - ``slot`` not below the ring size
     - Ignored
     - ``abort_late``, slot + 16 and slot + 128 of a waiting job in a ring
       of 16 slots
   * - Abort pending when the ring's size is written, or at reset
     - Dropped, the next job in the slot completes with the model's result
     - ``abort_late``, both
   * - Submitted, descriptor not read
     - ``ABORTED``, no data traffic
     - ``abort``, ``abort_wrap`` (ring stopped)
   * - Submitted, and the descriptor read then fails
     - ``DESC_BUS_ERR`` with ``tag`` 0, no data traffic, ``iterations``
       and ``flags`` 0
     - ``abort_late`` (ring stopped)
   * - Descriptor read under way
     - ``ABORTED``, no data traffic, ``iterations`` and ``flags`` 0
     - ``abort_late`` (descriptor data held)
   * - Read and validated, waiting for the decoder
     - ``ABORTED``, no data traffic
     - ``abort_queued`` (LLR data of the job ahead held)
   * - Loading
     - ``ABORTED``, no decision write, ``SOFT_OUT_FULL`` 0, soft input
       unchanged
     - ``abort`` (LLR data held)
   * - Decoding
     - ``ABORTED``, no decision write, at most one iteration of messages
       after the abort
     - ``abort``, ``dr1_early_stop``, and ``abort_late`` with the
       completion ring halted
   * - Decode finished, decisions being written
     - Ignored, the model's result
     - ``abort_late`` (decision write responses held)
   * - Decode finished, result waiting for space in the completion ring
     - Ignored, the model's result
     - ``abort_late`` (a completion ring of one record left full)
   * - Completion record being written
     - Ignored, the model's result
     - ``abort_late`` (record write response held), a decode and an encode
       job
   * - Encode job validated and offered to the encoder, not taken
     - ``ABORTED``, information buffer not read
     - ``abort_enc`` (encoder sets held)
   * - Encode job taken in the cycle in which its abort is compared
     - ``ABORTED``, information buffer not read
     - ``abort_enc``
   * - Encode job reading its information
     - ``ABORTED``, codeword buffer unwritten
     - ``encode`` (information data held), ``abort_enc``
   * - Encode job in pass 1 or the solve
     - ``ABORTED``, codeword buffer unwritten
     - ``abort_enc``
   * - Encode job writing its codeword
     - Ignored, the model's codeword
     - ``abort_late`` (codeword write responses held), ``abort_enc``
   * - Job with a bus error, aborted before the error, after it while the
       job still reads or writes, or after its result
     - Section 2.1
     - ``abort_bus_error``
   * - Completion ring halted, job decoding
     - No decision write and no record, the job behind it still writes the
       model's decisions
     - ``abort_late``

An encode job whose information has arrived and whose codeword write has
not started shows no sign of it at the ports, and ``abort_enc`` reaches it
by aiming its aborts from the doorbell. One state is not reached on purpose.
An abort performed in the cycle in which the job's result arrives cannot be
aimed from the ports, and ``random`` accepts either outcome near the end of a
job. Every test checks that an aborted job completes in its dispatch order.

4.5 Elementary step unit test
-----------------------------

``tb_ecn`` in ``dv/unit/ecn`` drives the ports of ``bxb_ecn`` with four
check slots (make test ``ecn``). It plays the operand rings, whose entries
arrive at a drawn rate, and withholds output space at random. Every check is
compared entry for entry with ``ecn()`` of
``dv/common/bxb_tb_ecn_ref_pkg.sv``, which sorts every pair of the two
inputs by (value, i, j) in the check's mode and applies the limit, filter
and stop rules of algorithm section 7. The checks are listed below.

.. list-table:: Elementary step unit checks
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Checks
   * - Directed
     - nm = q at GF(16), saturated sums, all ties, an 8-symbol subspace,
       single entries and thin inputs, slow producers. Each runs in EMS and
       then in min-max mode
   * - Rectangle case
     - GF(16), nm 8, A = (0,0) (1,1) (2,2) (3,3) (8,4) (9,5) (10,6) (12,7)
       and B = (k, k) for k = 0 to 7, as (symbol, LDR), in both modes. The
       reference must give 5 entries in EMS and 4 in min-max
   * - Stall case
     - GF(64), nm 32, both inputs led by the same subspace {0, u, v, u^v}
       at LDRs 0 to 3 and their other entries at LDR 20, in both modes
   * - Subspace at LDR 0
     - GF(16) at nm 4 and 16, both inputs led by the same subspace at
       LDR 0, in both modes
   * - Random
     - 1,500 checks, the mode drawn per check, one in ten skipped, GF(16),
       GF(64) and GF(256), nm 4 to 32, short inputs. One check in six starts
       both inputs with runs of LDR 0, one in six has ties at 90 %, and one
       in six leads both inputs with one subspace at LDRs 0 to 3
   * - Bursts
     - Twelve checks each at nm 4, 16 and 32 with every operand present and
       the modes alternating. The start-to-start interval must be at most
       nm + 4

The test also fails when a check is not taken exactly once, when either mode
was never compared, or when no start changed the mode while the previous
check took its last extraction. The assertions of ``bxb_ecn`` and the bound
output checker run in both simulators. Because the first LDR of every legal
input is 0, the start values of a check are the same in both modes, so the
test cannot tell whether they select on ``next_minmax``. The proof of
section 9.2 covers that select.

4.6 CNP unit test
-----------------

``tb_cnp`` in ``dv/unit/cnp`` drives ``bxb_cnp`` at four lanes (make test
``cnp``) and compares every output beat, count and decision with a
forward-backward reference built from ``ecn()`` and ``decide()`` of
``dv/common/bxb_tb_ecn_ref_pkg.sv``. It issues checks as the scheduler does,
with the check-table and input-ring credits of microarchitecture section
2.3.4, and never stalls the output in its rate cases. The latency of a check
runs from its first input beat to its credit. Its credit loop is that latency
plus the 21 cycles that the scheduler, the VNU and the multiply add
(``LOOP_OUTSIDE``), and its budget is the checks in flight times nm + 4,
where the checks in flight are min(``CNP_CHECKS``, ``CNP_ENTRIES`` / A(nm))
from ``bxb_pkg``. A rate case fails when a loop exceeds its budget. Two more
runs of the same build are selected by plusargs and kept out of ``make
test``. The three runs are listed below.

.. list-table:: Runs of the CNP testbench
   :header-rows: 1
   :widths: 16 22 62

   * - Test
     - Plusarg
     - Checks
   * - ``cnp``
     - none
     - Directed, padded, apart and random checks, the rate cases of
       microarchitecture section 2.3.6 in both modes, then the idle-gap runs
   * - ``cnp_nm17``
     - ``+nm17_repeats=24``
     - Duplicate-heavy GF(64) checks at dc = 8 and nm 17, 24 rate cases
       in each mode
   * - ``cnp_hunt``
     - ``+hunt_checks=16``, ``+verilator+error+limit+100``
     - The credit loop hunt below, 28 checks per input kind and case

The idle-gap runs reuse a check slot after the CNP has drained. Each run
issues checks until the next one takes slot 0, waits for a gap longer than
the CNP latency, issues ``CNP_CHECKS`` checks from slot 0, waits again and
issues two more, so slot 0 is reused twice after a gap. The checks are drawn
at nm 4 to 16 and dc 4 to 8. The first check after a gap arrives a set
offset after the last output beat of the check before it, which is one
cycle earlier, the same cycle, or 1, 2, 3 or 30 cycles later. For the first
two offsets the testbench holds that beat with ``out_ready`` low until the
new check has arrived. Every offset runs in both modes, with ``out_ready``
always high in one mode and high at random in 70 % of the cycles in the
other. A run fails when an arrival misses its offset, and the six runs of
a seed compare 145 checks.

The hunt (``make prun-cnp_hunt-1``, ``make vrun-cnp_hunt-1``) looks for the
longest credit loop where the budgets are smallest. It runs dc = 8 at nm 17,
18, 19, 20, 24 and 32, and dc 7 and 6 at nm 17, in GF(64) and GF(256) and in
both modes, which makes 32 cases. Every case runs the eight input kinds
below, each as 28 checks issued every nm + 4 cycles, so a run compares 7,168
checks with the reference. A credit is handed back to the issue side 21
cycles after its pulse, as the scheduler receives it. The credits are
therefore full in steady state, and a loop above its budget delays the next
issue, which the log counts as a slip. Each kind prints its worst latency,
loop, budget, longest interval and slips, and each case its worst over the
kinds. The run ends with one summary line that gives the longest loop and
the case closest to its budget. A case whose worst loop exceeds its budget
fails the run, which goes on to the last case. The input kinds are listed
below.

.. list-table:: Input kinds of the hunt
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Messages of a check
   * - ``dup``
     - Each message from its own random subspace of 2^⌈log2 nm⌉ symbols or
       twice that, as in the rate cases
   * - ``shared``
     - Every port of a lane from one subspace of 2^⌈log2 nm⌉ symbols, so
       that every pair sum of every step falls inside it and the steps run
       short of distinct entries. The LDR rises by 1 to 3 at half of the
       entries
   * - ``ties``
     - As ``shared``, with the LDR rising by 1 at 15 % of the entries
   * - ``head``
     - A head of the 2, 4 or 8 symbols of a subspace inside the lane's
       subspace, at LDR 0, at 0 then 1, or rising by 1, followed by the
       rest of the lane's subspace at an almost flat LDR of 2 to 20
   * - ``back``
     - U_1 as in the plain rate cases and U_2 to U_dc as ``head``, so that
       the duplicates fall on the backward chain
   * - ``mix``
     - Each port drawn from the plain, ``dup``, ``shared`` and ``head``
       messages
   * - ``stall``
     - The stall case of microarchitecture section 2.3.7 at the case's nm
       and field
   * - ``stall-mm``
     - The min-max stall case of microarchitecture section 2.4 at the
       case's nm and field

The hunt was run on the RTL, with ``CNP_ENTRIES`` at 160 (five checks at
nm 17 to 32), and on a copy whose package sets ``CNP_ENTRIES`` to 192 (six
checks), built for this measurement only. The copy is not the RTL, so its
figures give the margin at six checks before any other change of the CNP.
Both runs are seed 1 in the simulator. The worst loop of every case over the
eight kinds is listed below in cycles, first at five checks.

.. table:: Worst credit loop at five checks

   ====  ====  ======  =========  =========  =========  =========
   nm    dc    Budget  EMS        EMS        Min-max    Min-max
                       GF(64)     GF(256)    GF(64)     GF(256)
   ====  ====  ======  =========  =========  =========  =========
   17    8     105     156        156        156        156
   17    7     105     145        145        138        138
   17    6     105     120        120        120        120
   18    8     110     155        155        155        155
   19    8     115     154        154        154        154
   20    8     120     154        154        154        154
   24    8     140     165        170        158        162
   32    8     180     215        216        209        209
   ====  ====  ======  =========  =========  =========  =========

Every case exceeds its budget at five checks. The ``stall`` kind gives the
worst loop at nm 17 to 20, and ``head`` and ``back`` at nm 24 and 32. A
stall check is slow without any queue ahead of it: the first check of the
stall run at nm 20, issued into an empty CNP, took 133 cycles, a loop of
154 against 120. The kinds of the rate cases stay near the budget at nm 17
and dc = 8 (106 for ``dup``, 108 for ``shared``, 106 for ``ties``), while
``head``, ``back``, ``stall`` and ``stall-mm`` reach 146 to 156. With the
credits full, 973 of the 7,168 issues were delayed, the longest interval
being 67 cycles. Seed 1 in Verilator gave the same worst loop in 26 cases.
At nm 24 and 32, where the drawn inputs differ, its loops were 168, 166,
164 and 163 at nm 24 and 212, 215, 209 and 209 at nm 32, in the column order
of the table, and every case exceeded its budget.

The same cases at six checks gave the loops below.

.. table:: Worst credit loop at six checks

   ====  ====  ======  =========  =========  =========  =========
   nm    dc    Budget  EMS        EMS        Min-max    Min-max
                       GF(64)     GF(256)    GF(64)     GF(256)
   ====  ====  ======  =========  =========  =========  =========
   17    8     126     156        156        156        156
   17    7     126     145        145        139        139
   17    6     126     136        136        136        136
   18    8     132     155        155        155        155
   19    8     138     154        154        154        154
   20    8     144     154        154        154        154
   24    8     168     169        170        164        164
   32    8     216     228        230        209        209
   ====  ====  ======  =========  =========  =========  =========

At six checks 28 of the 32 cases still exceed their budget. Only the
min-max cases at nm 24 and 32 meet it, with 4 and 7 cycles to spare. The
sixth check in flight lengthens the latency where the steps queue: dc 6 at
nm 17 rose from 120 to 136 and EMS at nm 32 from 215 and 216 to 228 and
230. The stall loops at nm 17 to 20 do not change, as a stall check takes
about as long alone (133 cycles at nm 20). The kinds of the rate cases keep
18 cycles or more in every case, and 387 issues were delayed. Seed 1 of the
copy in Verilator exceeded the budget in the same 28 cases, with the same
loops except 170 at EMS, GF(64) and nm 24, and 223 and 231 at EMS and
nm 32 in GF(64) and GF(256).

The RTL of this release has six checks and registers the paths across the
CNP control, which adds three cycles to every latency (microarchitecture
section 2.3.6). The hunt on that RTL (``make prun-cnp_hunt-1``, seed 1)
gave the loops below.

.. table:: Worst credit loop on the RTL

   ====  ====  ======  =========  =========  =========  =========
   nm    dc    Budget  EMS        EMS        Min-max    Min-max
                       GF(64)     GF(256)    GF(64)     GF(256)
   ====  ====  ======  =========  =========  =========  =========
   17    8     126     161        161        161        161
   17    7     126     148        148        143        143
   17    6     126     140        140        140        140
   18    8     132     160        160        160        160
   19    8     138     159        159        159        159
   20    8     144     158        158        158        158
   24    8     168     172        173        167        167
   32    8     216     229        230        214        212
   ====  ====  ======  =========  =========  =========  =========

28 of the 32 cases exceed their budget, the longest loop being 230 cycles
against 216 (EMS, GF(256), nm 32) and the largest excess 35 cycles (nm 17,
dc = 8, ``stall``). The min-max cases at nm 24 and 32 meet their budget by
1 to 4 cycles. At nm 17 and dc = 8 the kinds of the rate cases stay within
the budget (109 for ``dup``, 106 for ``shared``, 109 for ``ties``, 118 for
``mix``), while ``head``, ``back``, ``stall`` and ``stall-mm`` reach 149 to
161 and delay 22 issues of that case. The run remains a known failure.

``cnp_nm17`` on the RTL at five checks was run in Verilator, seed 1, with
the error limit raised so that all 48 repeats ran (2,976 checks). Its worst
loops were 109 cycles in EMS mode (three repeats above 105) and 108 in
min-max mode (one repeat), against the budget of 105, and every interval
was 21 cycles. It issues without holding the credits, so a long loop does
not move the next issue there.

The hunt took 268 s of wall time and 210 s of processor time in the
simulator, compile included, at a load average of about 25 on the shared
8-core machine, and 181 s and 187 s on the copy at six checks. An earlier
simulator run at a load average of 35 to 50 reached the 20-minute limit of
the make target after 18 of the 32 cases. In Verilator it took 2,169 s of
wall time and 1,110 s of processor time at a load average of 20 to 30, on
the ``cnp`` build, which took 29 minutes of wall time and 1,091 s of
processor time to verilate and compile at two jobs. The Verilator run
therefore needs a longer limit than the make target's 20 minutes
(``make vrun-cnp_hunt-1 RUN_TIMEOUT=3600``). On the copy at six checks it
took 1,798 s of wall time and 1,139 s of processor time. ``cnp_nm17`` took
822 s of wall time and 353 s of processor time in Verilator. On the RTL of
this release ``cnp_nm17`` passes in the simulator (``make
prun-cnp_nm17-1``, worst loop 112 against 126) but stays out of CI for its
run time. The hunt fails on the RTL and stays out of CI, and both of its
runs are listed in ``dv/known_failures.txt``.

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
       decode, code rewrite with old jobs in flight, encoded codeword in
       every field and of a weight-3 first parity column, ``NOT_ENCODABLE``
       record, information read and codeword write errors met, encode abort
       with information reads outstanding, code rewrite with encode jobs in
       flight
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
   * - Each of the ten abort cases of ``abort_late`` (section 4.4)
     - test counter, one log line per case
     - ``abort_late``
   * - Abort of a job waiting for the decoder
     - test counter
     - ``abort_queued``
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
   * - Min-max job matching the model in GF(16), GF(64) and GF(256)
     - scoreboard ``min_max_matched``
     - ``minmax``
   * - Switch to each mode, on the same code and on another, loaded during
       the decode ahead
     - test counter
     - ``mode_switch``
   * - Encode job taken in the cycle in which the job table compares an
       abort
     - ``c_enc_job_take`` of the encoder monitor, ``takes_at_compare``
     - ``abort_enc``
   * - Encode abort in the ring, at the descriptor fetch, offered, at the
       take, in the information read, in pass 1, in the codeword write and
       after completion
     - test counter per stage
     - ``abort_enc``
   * - Each of the fifteen cases of ``abort_bus_error``
     - test counter, one log line per case
     - ``abort_bus_error``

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

``make tb-vectors-NAME`` writes the vectors of one test, and the runs of
that test depend on it (``make tb-vectors`` writes them all). Each test's
vectors are one make job, so a test starts as soon as its own vectors are
written. The target fails when ``rtl/bxb_top.sv`` is missing, so the
top-level tests fail rather than skip without the design. The Verilator
build does not wait for the vectors. The plusargs are listed below.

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
   * - ``+stop_after_errors=N``
     - Ends the run with a failure once N errors are counted (0, the
       default, runs to the end). The mutant runs set 1
   * - ``+random_jobs=N``
     - Jobs of the ``random`` test, at least 49 (64 by default)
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
results of ``make test`` are listed below. The rows of ``minmax`` and
``mode_switch`` and the min-max figures of ``random`` and ``regs`` were
measured on the RTL of main f38bd56, the first with min-max mode in every
unit and the offset_mm table of the full sweep. On that RTL ``reset`` also
passed, seed 2 in the simulator and seed 1 in Verilator, with ``VERSION``
read as 0x00010001. The simulator runs of ``ref_ebn0``, ``fields``,
``throughput``, ``bus_errors``, ``dr1_early_stop``, ``dr3_short``,
``abort``, ``code_swap``, ``harq_chain``, ``abort_wrap``, ``abort_late``,
``short_column``, ``irq``, ``priority``, ``encode`` and ``enc_rate`` passed
there as well, with the testbench of min-max mode. ``abort_queued`` and
their Verilator runs were not run on it.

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
   * - ``abort_late``
     - 1
     - Pass in the simulator (``make test-top_abort_late``) and in Verilator
       (``make vtest-top_abort_late``), each with all ten cases reached
   * - ``abort_queued``
     - 1
     - Passes in the simulator and in Verilator in the CI run on 3487533
       (``make test-top_abort_queued``, ``make vtest-top_abort_queued``).
       Before the fix of the load stage (DR-41) it failed in both: the job
       completed ``ABORTED`` without a decision write, but its LLR buffer
       was read in one burst once the job ahead had received its LLR data,
       193 and 254 cycles after the abort, where the interface
       specification (section 9.5) allows no data traffic for a job not yet
       handed to the decoder
   * - ``load_rate``
     - 1
     - Pass in the simulator, outside ``make test`` (``make load-rate``). Not
       built in Verilator, whose 4-lane build does not give the 16-lane cycles
   * - ``random``
     - 1, 2, 3
     - With min-max frames, seed 3 passes in the simulator (``make
       test-top_random``) with 69 jobs, of which 20 EMS and 4 min-max
       decode jobs (one GF(16), two GF(64), one GF(256)) matched the model
       on every message, and 19 codewords confirmed by galois. Seeds 1 and
       2 pass in Verilator (``make vtest-top_random``) with 70 jobs each, 5
       and 6 min-max decode jobs matching the model and 21 and 19 codewords.
       Before min-max mode: pass in the simulator with 69 to 72 jobs
       each, all matching the model, 20 or 21 codewords confirmed by galois,
       5 to 9 encoded codewords per field, 6 of a weight-3 first parity
       column, 6 or 7 ``NOT_ENCODABLE`` records and an encode job of the old
       code in flight at each of the 4 rewrites. Pass in Verilator with 68 or
       69 jobs each and 18 to 21 codewords confirmed by galois, the runs of
       ``make vtest-top_random`` made by hand on one build
   * - ``irq``
     - 1, 2
     - Pass in the simulator (``make test-top_irq``). Seed 2 gave 16 count
       events with the lowered ``IRQ_COUNT``, 26 timer and 2 error events,
       and 413 ``IRQ_STATUS`` reads. The figures below come from the runs
       before that round was added. Per run: 15 count, 26
       timer and 2 error events, 410 to 462 ``IRQ_STATUS`` and 76 to 81
       ``IRQ_ENABLE`` reads, over 30 clears of ``CPL``, 2 of ``ERR``, every
       enable value written at least 16 times, ``CPL`` enabled while set 1
       or 2 times and ``ERR`` once, and 5 or 7 W1C writes at the edge of a
       setting event. Every write edge that ``irq`` showed fell one edge
       after the edge that ends the last request handshake cycle. Pass in
       Verilator (``make vtest-top_irq``) with 15 count, 26 timer and 2
       error events, ``CPL`` enabled while set 2 or 3 times and ``ERR``
       once, 4 and 7 W1C writes at the edge of a setting event, and the
       same write edge in every run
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
   * - ``regs``
     - 1
     - Passes in the simulator (``make test-top_regs``). A write and a read
       of one register were taken in the same cycle 9 times, and a window
       write and read 3 times. The first run, against the earlier reading
       that a read address waits for the previous read data, failed on
       that check alone, and the interface specification (section 1) now
       states when the next read address can be taken. With the min-max
       table it passes in the simulator with the same counts and in
       Verilator (``make vtest-top_regs``), every ``OFFSET_MM`` nibble
       against ``OFFSET_MM_RESET`` and walked, and the 34 words outside the
       tables refused
   * - ``minmax``
     - 1
     - Passes in the simulator (``make test-top_minmax``). Two min-max jobs
       in each field match the model, among them the GF(16) job at
       nm = q, the saturation job at offset_mm 15 and the GF(64) job at a
       written offset_mm of 4 (reset value 3), with 6,096 ``vnu_out`` and
       6,096 ``wr_msg`` lane messages of min-max jobs compared. The GF(256)
       limit failure, the EMS job and both encode jobs with flag bit 4 match
       too, and galois confirms both codewords. Passes in Verilator
       (``make vtest-top_minmax``) with the same counts
   * - ``mode_switch``
     - 1
     - Passes in the simulator (``make test-top_mode_switch``). Every job
       loaded while the job ahead decoded, its first LLR read 2 cycles
       after the decision write of the job before that, which gave 3 and 2
       switches to EMS and to min-max across codes and 1 and 2 on the same
       code. Passes in Verilator (``make vtest-top_mode_switch``) with the
       same switch counts
   * - ``abort_enc``
     - 1
     - Passes in the simulator (``make test-top_abort_enc``) on the RTL
       with the encode abort handed over with the offer (DR-58). Of 33
       aborted jobs, the 5 compared while the job was offered and the 2
       taken in the cycle of the compare complete ``ABORTED`` without a read
       of their information buffer. The aborts in the ring (3), at the
       descriptor fetch (1), in validation (3), in the information read (5),
       pass 1 (3), the solve (4), the codeword write (3), before the record
       (3) and after completion (1) give the outcome of section 2.1, and
       every other job and its codeword match the model. On the RTL before
       that fix the 7 offered or taken jobs read their buffer 4 to 71 cycles
       after the write edge, in both simulators
   * - ``abort_bus_error``
     - 1
     - Passes in the simulator (``make test-top_abort_bus_error``) with all
       fifteen cases reached: ``ABORTED`` for the five aborts before an error
       and the three after a read error, ``DATA_BUS_ERR`` for the two after
       a write error and the five after the result, with every armed error
       met or, for the decision and codeword cases aborted before it, no
       write issued. Passes in Verilator (``make vtest-top_abort_bus_error``)
       with the same outcomes
   * - ``ecn`` (unit)
     - 1, 3 and 2
     - Pass in the simulator, seeds 1 and 3 (``make test-ecn``), with 1,562
       checks sent and 1,390 and 1,388 compared, 717 and 707 in EMS and 673
       and 681 in min-max, and 289 and 286 back-to-back starts that change
       the mode. Pass in Verilator, seed 2 (``make vtest-ecn``), with 1,416
       compared (716 EMS, 700 min-max) and 310 such starts. The self-check
       of the reference at time 0 (gamma 0 of an absent message in both
       modes, 5 and 11 for one entry at GF(64), offset 3 and GF(256), offset
       0, and the decision against an absent message) passes in both. The
       reference before its fix gave gamma 6 for an absent message of
       GF(16) at offset 0 in Verilator and 0 in the simulator, so only the
       Verilator run of the check would have failed on it
   * - ``enc`` (unit)
     - 1, 2
     - Pass in both simulators, 68 cycles per codeword for the reference
       code and 20 for ``gf16_z16_n64``; ``make enc-long`` passes
   * - ``cnp_hunt`` (unit)
     - 1
     - Fails in the simulator (``make prun-cnp_hunt-1``), outside ``make
       test``. On the RTL of this release 28 of its 32 cases exceed their
       loop budget, by at most 35 cycles, and the longest loop is 230 cycles
       against 216 (section 4.6). The Verilator run (``make
       vrun-cnp_hunt-1``) was measured at five checks and on the six-check
       package copy only, where 32 and 28 cases exceeded their budget. Both
       runs are listed in ``dv/known_failures.txt``
   * - ``cnp_nm17`` (unit)
     - 1
     - Passes in the simulator (``make prun-cnp_nm17-1``), outside ``make
       test`` for its run time, with worst loops of 112 cycles in EMS mode
       and 108 in min-max mode against 126. The Verilator run (``make
       vrun-cnp_nm17-1``) was measured at five checks only, with loops of up
       to 109 cycles against 105 (section 4.6)

The times of ``abort_enc`` and ``abort_bus_error`` were measured on the RTL
before the encode abort was handed over with the offer. ``make
prun-top_abort_enc-1`` ran 7,337 cycles and ``make
prun-top_abort_bus_error-1`` 6,054. In the simulator they took 103 s and
113 s of wall time, of which about 41 s was the compile, under a load
average of 19 to 25 on the eight cores, so both exceed 90 s on the loaded
machine. An earlier run of ``abort_enc`` under a load of 42 took 134 s. In
Verilator, on the shared build, they took 25 s of wall time each, the galois
check included, and ``abort_enc`` failed on the same cycles in both.

``make prun-top_abort_late-1`` took 108 s of processor time on the loaded
machine, of which about 18 s were the compile of the simulator, and its
Verilator run took 97 s on a build whose fast C++ was partly compiled at -O0
rather than -O1. ``abort_queued`` ends within 2,000 cycles.

One seed of ``random`` with its encode jobs took 2.8 to 5.8 minutes of
processor time in the simulator, and one run that the simulator restarted
after an internal fault took 22 minutes of wall time, more than the
20-minute limit of the make target. In Verilator a seed took 2.6 to 3.2
minutes. ``irq`` and ``priority`` took
under a minute each in Verilator, and about 1.5 minutes and 40 seconds in
the simulator, and the extended ``irq`` about 1 to 1.5 minutes per seed in
the simulator and under a minute in Verilator. ``regs`` runs 12,547 cycles,
which took 72 s of processor time in the simulator after a compile of 16 s,
under a load average of about 30. The top-level Verilator build
took about an hour of wall time at two jobs under a load average of 20 to
30. All were measured on a shared and loaded machine. The vector generator spends about two minutes on
the ``random`` set, in one process beside the other tests' sets.
On one core of the loaded machine, ``minmax`` and ``mode_switch`` took
118 s and 137 s of wall time in the simulator, vector generation and
compile included, and 42 s and 78 s in Verilator on a built binary. The
shared Verilator build took 1,900 s on one core at a peak of 2.1 GB, with
``VERILATOR_GROUPS=16``. A Verilator seed of ``random`` with min-max frames
took about 5 minutes.

The decoder-core test of ``dv/unit/dec`` compares the same interfaces at 16
lanes in the simulator. ``make test-dec`` also requires every group that
left the VNU to be written in full, past an early stop too, and an early stop
whose zero-test stall holds a beat at the CNP output, which its test 8 gives
(``dv/unit/dec/README.rst``, section 1.3). Four of its frames set ``SYM_OUT``,
and the testbench takes their symbol output from the decoder's symbol output
write client and compares the count, gamma and first K entries of E(n) of
every symbol with the model's extrinsic lists. ``make test-dec_rate`` runs it on
14 frames of dc = 8 codes and 8 frames of the full-credit codes, and also measures the interval between checks at the scheduler's issue
pulse and at the CNP input, the issue-to-credit time and the checks in flight
(microarchitecture, section 2.3.6). ``make test-dec_rate_mm`` runs the same
frames as min-max jobs, from the vector set ``rate_mm`` of
``dv/unit/dec/gen_dec_vectors.py``. Their Verilator builds do not fit in the
build machine's memory and are listed as known failures.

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

The min-max tests were checked against vectors whose expected values come
from the model in EMS mode while every descriptor still carries
``MIN_MAX`` and the offset of the min-max table. The vectors were written by
a wrapper of ``gen_vectors.py`` outside the repository, and ``minmax`` and
``mode_switch`` ran on them at seed 1 in the simulator against the RTL of
main 2fed4f0. These runs are deliberate test bugs as well.

.. list-table:: Planted vector faults
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Outcome
   * - ``minmax``
     - Fails: every one of the six min-max decode jobs has message
       mismatches, the first in each on ``wr_msg`` of iteration 1. The EMS
       job and both encode jobs pass
   * - ``mode_switch``
     - Fails: the four min-max jobs mismatch and the five EMS jobs pass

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
assertion sections, declarations (a variable of a named type included),
module and loop headers, register reset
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
  ``PASS`` (the testbench's cycle watchdog counts, and so does the error
  limit below);
- survived: every seed passed;
- not built: the simulator refused the copy, which is never a kill;
- timed out: the wall clock limit ``MUTANT_TIMEOUT`` (900 s) ran out, which
  is never a kill.

A mutant run ends at its tenth assertion error (``MUTANT_ERROR_LIMIT``), and
a top-level run at its first mismatch (``+stop_after_errors=1``), because a
mutant that breaks a handshake can raise errors on every lane in every cycle.
Such a run stops in seconds with a failure rather than filling the disk until
the wall clock limit. The test runs of ``make test`` keep no such limit.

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
new unit, which is how the encoder rows will be drawn. ``draw.py add-changed
COMMIT [COUNT]`` draws rows over the lines of ``rtl/`` added or changed since
a commit, under the rules of section 8.1 and with the same seed and
operators. Whitespace is ignored in that diff, so a line that only moved to a
new indent is not counted. The rows go to the changed files in turn, the file
with the most candidate lines first, one row a file unless COUNT is given,
and half of them are control where the files allow it. Existing rows are
never drawn again, and row names are never reused. ``refresh`` compares the
exact text, so it counts a line whose spacing alone changed as gone. Such a
row must be realigned in the table instead of removed.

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
     - Waived
     - The changed default of ``next_code`` is read only with ``next_found``.
       ``make mutant-proof-M05`` proved it on the earlier code table. Since
       the code table gained its row RAM and slot units the proof ends
       without an answer at its 20 min limit, so the row is waived
   * - M06
     - Waived
     - Every CNP lane now reads the one first and last register of
       ``bxb_cnp``, so lane 1's last flag is the same net as lane 0's.
       ``make mutant-proof-M06`` flattens the decoder path and the CNP into
       the decoder and reads the submodules that both designs share as
       black boxes. Run with two jobs and a 7 GB limit per process
       (``MUTANT_PROOF_GB=7``), it proved 185 of its 186 partitions in
       6 min 51 s, but the SAT step of the partition that holds the message
       memory, the permutation and most of the scheduler failed to allocate
       memory at the limit after 2 min, so the row stays waived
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

M05 and M06 are waived, so both allowed waivers are used. To show that the
proof setup can fail, the proof of M05 was also run against the killed row
M04 of the same module, and it ended with a failed partition (exit code 2).

Three rows left the table when their lines were removed by the timing work on
the intrinsic unit, the permutation unit and the output CRC: M11 (the sorting
network of the bit order), M14 (the enable of the first divide stage, now a
clock gate) and M23 (the chained CRC steps). Their replacements M37 to M39
were drawn by ``draw.py refresh`` and are killed by the ``intrinsic``,
``perm`` and ``sched`` tests in the simulator. M13 (the read of the
decision array) left when the decisions moved behind RAM wrappers, and its
replacement M40 is killed by the ``msgmem`` test.

The release closure changed the RTL after commit 5959d5a (the CNP input
rings, the registered CNP control, the split of the CNP lane, the code-table
solve, the encode abort and the reads kept inside their arrays). ``draw.py
add-changed 5959d5a 12`` drew M50 to M61 over the lines changed since then,
spread over the changed files by the script. Parameter checks moved out of
the simulation-only sections at the same time, and a generate condition
whose only body is ``$error`` or ``$fatal`` holds no logic, so the script
leaves such lines out of the draw (reason "elaboration check"), as it did
while they stood inside those sections. The nine rows M50, M51, M54 to M59
and M61 were killed by their tests (``make mutant-ID``). M53 and M60 were
proved equivalent under a bound, and M52 survives as a known issue, because
both waivers are taken.

M53 (``bxb_sched_issue.sv``, the ``CAND_MASK`` term of ``need_load``
dropped) survived the ``sched`` test, because the hazard tracker reads its
node mask only on ready cycles, through the conflict input of the issue
decision and the set of an issue, and the extra loads write the mask of the
held placement again. The ``sched`` test checks that mask on every ready
cycle. ``make mutant-proof-M53`` proves the row in two parts on
``bxb_sched_issue`` alone. ``M53.eqy`` compares every output except
``need_load``, with the wrapper ``M53_observe.sv`` passing the shared
conflict answer on ready cycles and a separate free answer for each design
on all other cycles. ``M53.sby`` then proves by PDR, once for each design,
that a mask loaded on ``need_load`` from the placement outputs equals the
held placement on every ready cycle. The equivalence check took 3 min 27 s
of wall time and the two bound proofs 16 s and 31 s.

M60 (``delta_valid`` taken from the decision enable of bank 1 instead of
bank 0) survived the ``msgmem`` test. The write slot gives every bank one
decision enable, which ``a_dec_en_uniform`` asserts in the ``msgmem`` test,
and ``M60_bound.sv`` gives every bank the enable of bank 0 in both designs.
At full size the partition step of the proof alone ran past 20 min, so
``make mutant-proof-M60`` builds the memory at four lanes with 64 symbols
and 128 edges. The changed register reads only the write valid and the
enables of banks 0 and 1, which the bound makes equal at every size, and the
rest of the memory is the same text in both designs. The RAM wrappers and
clock gates are read as black boxes with the port widths of each instance,
and the bounded request is left unmatched, so that the bound lies inside the
compared cone. The proof took 2 min 8 s. Without the bound the same setup
fails (exit code 2).

M52 (the reader lookup of the CNP lane) survives the ``cnp`` test, because
every output ring and V ring of a step has exactly two readers and the mutant
only swaps them ahead of a room test that ANDs both. Its proof on the lane
reads every submodule except the front ends as a black box. Grouped into one
partition, its SAT step ran out of its 7 GB, because the ring reads of the 18
front ends are bit-blasted, and split by signal, the partition step ran past
10 min. Run by hand under a 14 min limit with one partition a step,
``M52.eqy`` proved 18 of its 20 partitions, but the partition of the ring
write ports was still in its first SAT step when the limit ended it. The row
stays ``survived``. ``make mutants`` reports it as known and fails when a row
not recorded as ``survived`` is not killed. ``make mutant-proofs`` fails on
M05, M06 and M52, whose proofs do not close. The M75 proof passes there but is
not counted, for the reason given below.

In the same change M01 of the CNP decision unit timed out once instead of
being killed. Its assertion errors in every lane and port filled the log
(171 MB) until the run limit of 900 s on a loaded machine, so the CNP unit
test now stops after 200 errors of its own, and M01 is killed again.

The min-max check nodes changed the RTL after commit edf99cf. M03 (the EMS
gamma sum of the decision unit) left the table when its line was split into
the clipped distance and a sum whose addend follows the check's mode, and
``draw.py refresh`` drew M41 in its place. ``draw.py add-changed edf99cf 6``
then drew M42 to M47 on commit 2fed4f0, one row in each of the five changed
files that hold candidate lines and a second one in ``bxb_ecn.sv``. The other
changed files hold no candidate line outside assertions, because their
min-max lines only register or connect the mode bit. Each row was run by
``make mutant-ID`` on 2fed4f0 and again on a03f6c5, after the ``regs`` and
``cnp`` tests had changed. The results of the second run are listed below.

.. list-table:: Rows of the min-max lines and the replacement of M03
   :header-rows: 1
   :widths: 8 30 14 48

   * - Row
     - Line
     - Test
     - Outcome
   * - M41
     - ``bxb_cnp_lane.sv``, address of the idle writer 0 of an input ring
     - ``cnp``
     - Survived in the simulator, then removed because it does not build:
       it assigns ``wr_addr[1]`` twice, which the language forbids and slang
       refuses
   * - M42
     - ``bxb_ecn.sv``, order of two bubbles of equal value
     - ``ecn``
     - Killed
   * - M43
     - ``bxb_ecn.sv``, choice between the right and the down successor of
       equal value
     - ``ecn``
     - Killed
   * - M44
     - ``bxb_regs.sv``, write decode of the ``OFFSET_MM`` bank
     - ``regs``
     - Killed
   * - M45
     - ``bxb_vnu_lane.sv``, gamma addend of the mode
     - ``vnu``
     - Killed
   * - M46
     - ``bxb_cnp_dec.sv``, clipped EMS distance of the gamma
     - ``cnp``
     - Killed
   * - M47
     - ``bxb_regs_check.sv``, minmax bit of a decode job taken from the
       descriptor
     - ``regs``
     - Killed. It survived on 2fed4f0, whose ``regs`` test sent no
       ``MIN_MAX`` descriptor

On a03f6c5 the four named tests pass every seed on the RTL in the
simulator. On 2fed4f0 two of them failed on the RTL: the ``regs`` test
expected ``VERSION`` 0x00010000 on every seed, and seed 2 of the ``cnp`` test
missed the credit-loop budget of its duplicate-heavy min-max case at GF(64),
nm 17 and dc 8. The runner then reported M41 and M47 as killed on failures
that the RTL shared, so both were read as survived until the second run.

M41 was then moved to ``removed.tsv`` by ``draw.py refresh``, because it
does not build, and its replacement M48 (``bxb_cnp_lane.sv``, the entry of
step writer 0) failed to build in the same way. The next replacement drawn,
M49 (``bxb_cnp_dec.sv``, ``w_sym[e] = '0`` made ``'1``), survived all three
seeds of the ``cnp`` test. That default is overwritten for every window of
the U ring, and only window values past the ring (5 to 7 for 160 entries)
read it. An equivalence proof with the U base held inside the ring by a
wrapper failed on those values, because the window register is free in its
partitions.

The window register is now reset and loaded from a window clamped to the
ring, so it lies inside the ring in every cycle, which the assertion
``a_window_in_ring`` checks in the ``cnp`` test. ``make mutant-proof-M49``
proves the row equivalent under that bound. In both designs it passes the
register output through ``M49_bound.sv``, which replaces a window past the
ring, and compares from the register output on. The proof closed with all
174 partitions proved. With the bound loosened by one window the same setup
fails on the window multiplexer. A first form of the bound that held only
in the cycles that use the window left the compare cones too large, and its
proof was stopped after 20 min without an answer.

``make mutants`` covers all 13 units, because each unit's own tests pass in
the simulator. It took 3 min 54 s of wall time at ``-j3`` on a shared
8-core machine under a load of about 30, and 5 min of processor time, with
the top-level and decoder-core vectors already built. The proofs run outside CI. On the same
machine they took 17 min (M05), 7 min (M19 at two jobs) and under 1 min
(M28) of wall time.

The symbol soft output changed the RTL after commit a3f02c6, and ``draw.py
add-changed a3f02c6`` drew M62 to M74 over the changed lines. Seven of them
were given the test that runs their line before any was run (``dv/mutants/
mutants.rst`` lists them), and all 13 are killed. M75 and M76 were drawn by
``draw.py refresh`` in place of M06 and M07, whose lines the soft pass only
realigned. M06 and M07 stay in the table with the new spacing, and the
replacements stay as well. M07 (the arms of the V2 select of a bank request
swapped) is killed by seed 1 of the ``dec`` test, which stops at its tenth
``a_distinct`` error of ``bxb_vnu_lane``. M76 is killed by
the assertions of ``bxb_perm`` and ``bxb_cnp`` in the ``dec`` test. M75 (the
count of an absent V1 set to all ones) survives the ``dec`` test, whose
symbol output checks do not reach it, because the VNU lane reads that count
only for a V1 that is present. ``make mutant-proof-M75`` passes on
``bxb_dec`` at four lanes, with the scheduler, message memory, CNP, sorting
networks and clock gates as black boxes, but it passes as well on a copy
with the change of M07, which the ``dec`` test kills. Its SAT steps start
from undefined registers and accept any mutant value where the product's
bit is undefined, and the product registers between the request mux of
``bxb_perm`` and the beat window of the VNU lane, clocked by the boxed
gates, never became defined in the steps checked. The proof cannot see a
change of a request field, so M75 is recorded as ``survived`` and reported
as known, like M52 (implementation, section 8).

The outcomes of the 66 rows of the table are listed below.

.. list-table:: Mutant outcomes
   :header-rows: 1
   :widths: 24 10 66

   * - Outcome
     - Rows
     - Rows named
   * - Killed
     - 57
     - every row not named below
   * - Proved equivalent
     - 5
     - M19, M28, M49, M53, M60
   * - Waived
     - 2
     - M05, M06
   * - Survived
     - 2
     - M52, M75
   * - Not built
     - 0
     - none

9 Formal proofs
===============

The proofs run in SymbiYosys with ``make formal``, and each task has its own
target ``make formal-JOB-TASK``. Each job is a ``.sby`` file in
``dv/formal`` with a wrapper module that drives the unit under proof from
free inputs, constrains them to legal traffic and instantiates a checker
module. The checker keeps a shadow of the state the properties need and
states every property twice: as a single-expression clocked assertion, which
the prover reads when ``FORMAL`` is defined, and otherwise as a concurrent
assertion with ``disable iff`` and an implication. The same checkers are
bound into the design in simulation by ``dv/formal/bxb_ecn_bind.sv`` and
``dv/formal/bxb_regs_bind.sv``, which the file lists of the unit tests
``ecn``, ``cnp`` and ``regs`` and of every top-level test include. A task
that times out or ends undecided fails, as does a missing engine.

Two engines are used. ABC's PDR finds its own invariant. The other tasks run
one-step induction in smtbmc with Bitwuzla, for which the wrapper states the
invariants that close the induction as immediate assertions over the unit's
state, named by hierarchical reference. They are proved together with the
properties. A clocked assertion is checked by the prover on the values of
the cycle before, so each property at a cycle follows from the invariants of
the cycle before it.

9.1 Submission and completion rings
-----------------------------------

The job ``rings`` (``dv/formal/rings.sby``) takes ``bxb_regs_fetch`` (task
``fetch``), ``bxb_regs_cpl`` (task ``cpl``) and the whole job table
``bxb_regs_jobs`` with both units inside it (task ``jobs``), with submission
rings of 4 and 2 slots and a completion ring of 4 entries. The host model
posts a slot only while its ring has a free slot ahead of its own consumer
copy, descriptor reads return four beats in order, and each completion write
gets one response after its command and data. Ring and completion bases are
fixed after reset.

A size write (the ring clear) may arrive in any cycle in which the interface
accepts it (section 2.1 of the interface specification): for a submission
ring while the ring is stopped and holds no job in flight, for the completion
ring while both rings are stopped and no job is in flight. The wrapper then
sets its own producer and consumer copies of that ring to 0. A size write in
any other cycle is refused and has no effect, so it never reaches the units.
A clear keeps the ring size.

In task ``fetch`` a job is in flight from its descriptor read until the host
consumes it, which it does only after the last beat of that descriptor. In
task ``cpl`` the wrapper starts up to four jobs, each from an enabled ring,
offers the oldest for retirement with arbitrary status, tag, ring and slot,
and ends it when its record is written. Both tasks use PDR.

In task ``jobs`` the table holds four jobs. Aborts arrive in any cycle with
any ring and slot, the code-table answer and the offset table are free, and
descriptor words are arbitrary, so every validation outcome occurs. The
decoder and the encoder take jobs when they choose and return a result only
for a job handed to them and not yet answered, on any port. The host takes a
slot back only after its job has completed. The checker
``bxb_regs_jobs_checker`` records the ring and slot of every fetched job in
fetch order. The task uses induction, with these invariants: the table's
sequence counters match the checker's, its live entries are exactly the open
jobs, each with the checker's ring, slot and sequence number; within each
ring the open jobs occupy consecutive slots from the consumer index to the
fetch index, which lies between the host's consumer copy and the producer;
and a record in progress carries the oldest open job. The fetch and
completion rules are proved on their units by the tasks ``fetch`` and
``cpl``. The properties are listed below.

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
   * - ``p_host_reuse``
     - The fetch index never passes the producer index, so the host never
       reuses a slot before it was read. The wrapper measures from the
       host's consumer copy, the job table checker from the consumer index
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
   * - ``p_job_room``, ``p_job_seq``
     - A job is fetched only into a free table entry, under the next
       sequence number
   * - ``p_job_kept``
     - The live table entries are exactly the jobs fetched and not yet
       completed, so no job leaves the table except by its completion
   * - ``p_done_once``, ``p_done_oldest``
     - A completion is the oldest fetched job not yet completed, with its
       ring, slot and sequence number, so every job completes at most once
       and none is skipped
   * - ``p_done_ring_order``
     - Within a ring, jobs complete in slot order from the consumer index
   * - ``p_record_job``
     - A record being written carries the ring, slot and sequence number of
       the oldest open job
   * - ``p_clear_empty``
     - A ring is cleared only when none of its jobs is open

The proofs are safety properties. That every fetched job does complete
depends on the engines answering and the completion writes being taken, and
is not proved. The wrapper form of ``p_host_reuse`` needs the host's
consumer copy, which exists only in the proof, so the simulator runs the job
table checker's form, which measures from the consumer index that the
completions advance.

9.2 Elementary step
-------------------

The job ``ecn`` (``dv/formal/ecn.sby``) takes ``bxb_ecn`` at GF(16) with
``nm_max`` = 4, two check slots and four frontier bubbles, which is the
smallest frontier that holds nm + 4 extractions at nm = 4. The wrapper keeps
the two operand messages of each slot. They are sorted, hold distinct
symbols below 16 and 1 to 4 entries, and their entries may arrive one at a
time after the check starts. A read of an entry that has not arrived returns
an arbitrary value. nm is 1 to 4 per check, and a check arrives in a slot
only after the previous message of that slot has finished. The mode is a
free input (``minmax_in``, the step's ``next_minmax``) in every cycle. The
wrapper keeps the value it has at the load of a check with that slot's
operands, so each check has one mode from load to finish, and consecutive
checks may differ. The wrapper reads the operands through the row and column
ports of the step. The properties are listed below.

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
     - Every entry is the XOR of the symbols of one operand pair of its own
       check, with the saturated sum of their LDRs in EMS mode or the larger
       LDR in min-max mode, by the mode of the check's slot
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
   * - ``p_lag``
     - Entry k of a check loaded in cycle S is written no later than cycle
       S + 2 + k + d + w, where d counts the duplicates of the check and w
       its busy cycles without an extraction before that entry
   * - ``p_write_pair``, ``p_pair_written``
     - Every entry is the pair extracted in the cycle before it, and a pair
       of an open message whose symbol the message does not yet hold is
       written in the next cycle, so entry k comes from extraction k + d
   * - ``p_wait``
     - After j extractions of a check the step goes a busy cycle without an
       extraction only in the cycle that writes entry nm, or while an
       operand that is not complete holds no more than j + 2 entries
   * - ``p_start``, ``p_start_held``
     - A check that has arrived, is active, has ring space and holds two
       entries or a complete message in each operand is started, unless
       the step is busy with a check in that cycle and stays busy in the
       next

The lag rules give the lag of section 2.3.6 of the microarchitecture. The
checker counts d, w and the extractions j itself, from the step's extraction
strobe (``extract``, the one internal signal it reads) and the operand
symbols, and it takes a pair as a duplicate when its own symbol set of the
message holds it. The step makes extraction j in cycle S + 1 + j + w and
writes entry k one cycle after extraction k + d. The ring's count, which
this proof does not cover, shows the entry to a reader one cycle later.
Since w grows only while an entry at most two beyond j is missing, a step
fed one entry per cycle by its upstream lags it by 4 + d cycles. Ring space
delays only the start.

Task ``ecn:prove`` proves every property by induction. Its invariants,
listed below, are the immediate assertions ``h_*`` at the end of
``bxb_ecn_formal.sv``. Task ``ecn:bmc`` checks every property and invariant
to a depth of 8 cycles from reset with ABC's BMC, as a quick check.

.. list-table:: Elementary step invariants
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Statement
   * - Slots
     - An open slot holds legal messages whose arrived counts lie between 1
       and their lengths, complete ones if the check started complete. It is
       either the slot in extraction or has its last pair in the output
       stage, and then its age is within nm + 4
   * - Extraction
     - The check in extraction is open with its own nm, and the step's
       registered mode (``cur_minmax``) equals the mode of its slot
       (``h_busy_mode``). At least one cycle
       is left, and for complete operands the age and the cycles left add up
       to nm + 4. Before its first extraction its message is empty. After
       it, the output stage holds a pair of the same slot or the message is
       open, and the head's LDR is no lower than the pair's and the last
       written LDR
   * - Frontier
     - Valid bubbles are packed and ordered by value, then row. Each sits on
       arrived entries of the current check and holds their value in the
       check's mode, and its right and down flags tell whether the next
       column or row exists, with the successor values where they do
   * - Output stage
     - The pair is one operand pair of its slot with its value in the
       slot's mode, its duplicate flag agrees
       with the emitted set, and a pair that is not the first of its message
       follows an open message no lower than the last written entry
   * - Message being written
     - Its count and symbol set equal the step's distinct count and emitted
       set, the count lies between 1 and nm - 1, and its check is in
       extraction or its last pair is in the output stage
   * - Lag
     - The checker's pair register equals the step's, and its extraction
       count plus the cycles left is nm + 4. A ready check left waiting
       finds the step still busy. The slack of an open slot (due cycle of
       its next entry less the current cycle) is 1 while its check is in
       extraction without a pair in the output stage and 0 otherwise, so
       every entry is written exactly at its bound. Every bubble (r, c)
       has r + c no greater than the extractions made

The step holds four clock gates (``bxb_clk_gate``), on the frontier data,
the row counts, the output pair and the emitted set. Both tasks read them as
the RTL has them, with the latch and AND of the simulation model, and run
with ``multiclock on``, so that the prover models the latch and every
derived clock. The clock is then a free input that may also stay still, and
one cycle takes at least two steps. The induction of ``ecn:prove`` runs at
depth 2 steps, and ``ecn:bmc`` runs to 16 steps, which are the 8 cycles it
covered before the gates. The ASAP7 cell that synthesis places instead of
the model is not read by the proofs.

Every property and invariant holds in both modes, for any order of modes
over the checks, including a check that starts in one mode in the cycle in
which the previous check, in the other mode, takes its last extraction. In
EMS mode each entry is the saturated sum of one operand pair, and in
min-max mode the larger LDR of one pair. In both modes the output of a
check is sorted, distinct and at most nm long, every entry is written by its
lag bound, and a check whose operands are complete at its start finishes
within nm + 4 cycles. The operands need not start at LDR 0, so the proof also covers the
mode select of the start values, which the unit test cannot see. The proof
does not show that the entries are the first nm distinct pairs in
(value, i, j) order, in either mode. That order is checked in simulation
against the reference (section 4.5).

9.3 Results
-----------

The results below were measured by the target named in each row on a shared
8-core machine under a load average of about 10 to 17.

.. list-table:: Formal results
   :header-rows: 1
   :widths: 16 14 70

   * - Task
     - Result
     - Notes
   * - ``rings:fetch``
     - Pass
     - Unbounded proof by PDR of every fetch property, 7 s
       (``make formal-rings-fetch``)
   * - ``rings:cpl``
     - Pass
     - Unbounded proof by PDR of every completion property, 34 s
       (``make formal-rings-cpl``)
   * - ``rings:jobs``
     - Pass
     - Unbounded proof by induction of every job table property and
       ``p_host_reuse``, 6 s (``make formal-rings-jobs``). PDR on the same
       task without the invariants had proved 20 of its 30 properties,
       including the fetch and completion checkers, when it timed out at
       300 s
   * - ``ecn:prove``
     - Pass
     - Unbounded proof by induction of every property and invariant, with
       the clock gates, 35 s and 56 s in two runs (``make formal-ecn-prove``).
       With the free mode per check, 45 s. With the lag rules, 17 to 28 s
       of wall time and 17 to 23 s of processor time in four runs, against
       18 to 22 s and 18 to 20 s in three runs without them, alternated on
       the same machine at a load average of 10 to 23
   * - ``ecn:bmc``
     - Pass, bounded
     - No property or invariant fails within 16 steps (8 cycles) of reset,
       511 s and 215 s in two runs (``make formal-ecn-bmc``). The slower run
       came close to the time-out of 600 s. With the free mode per check,
       335 s in one run. Before the clock gates, at 8
       steps without ``multiclock``, it took 166 s. Not run in CI, because
       it checks the assertions that ``ecn:prove`` proves unbounded, from
       the same files and script. With the lag rules, 219 s of wall time
       and 207 s of processor time in one run

A cover run on a copy of the step's wrapper reached, in each mode, entry 2
of a check written after a duplicate and a wait, and entry 2 of a check
started in the cycle that ended the previous one, after a duplicate, both at
step 15. Three faults of the step's timing, each in a copy, failed the lag
rules. A step that waits for column c + 3 in place of c + 2 failed
``p_wait`` in the induction and at step 5 of a bounded run from reset, and
the unit test on ``p_wait`` alone (seed 1 in the simulator, seed 2 in
Verilator), with every entry still equal to the reference. A step that drops
every later pair of symbol 0 failed ``p_pair_written`` in the induction and
at step 9 from reset, and the unit test on ``p_pair_written`` and ``p_lag``
beside the reference. A step that never starts a check in the cycle that
ends the previous one failed ``h_lag_start`` in the induction and at step 5
from reset, and the unit test on ``p_start_held`` beside its interval
check.

A cover run of task ``jobs``, with two cover statements added to a copy of
its wrapper, reached a completion of a ring 1 job at step 16 and a third
completion at step 20, so the constrained environment does fetch and
complete jobs. Planted faults in copies of the units each made a proof fail.
A step whose pair gate opens only after the first extraction of a check
(enable ``extract && !first``) failed ``ecn:bmc`` at step 5 on
``h_pair_entry`` and ``h_later_head_pair``, and the induction of
``ecn:prove`` on ``h_pair_entry`` and ``h_pair_seen``, so the gated clock
is modelled and not read as a free-running one. Before the gates, a step
without its duplicate filter failed ``ecn:prove`` on ``p_distinct`` and ``ecn:bmc``
at step 6. A step that allows nm + 5 extractions failed both tasks on the
invariants ``h_busy_left`` and ``h_busy_age``. Four faults of the min-max
mode each failed the induction of ``ecn:prove`` and ``ecn:bmc`` at step 3
or 5: a start value that selects on ``cur_minmax`` in place of
``next_minmax`` and a successor value that selects on ``next_minmax`` in
place of ``cur_minmax`` (``h_bubble_right``), a minimum in place of the
maximum (``h_bubble_down`` and ``h_bubble``), and a mode that is never
loaded (``h_busy_mode``). The unit test, seed 1 in the simulator, failed
the last three against the reference, the successor and minimum faults also
on ``a_minmax_operand``, and passed the first, as section 4.5 explains. A job table that stores the
slot plus one failed ``rings:jobs`` on ``h_entry``, and a bounded run of the
same task without the invariants found ``p_record_job`` failing at step 12,
on the first record written. Earlier, a fetch
unit that ignores a ring clear (``p_fetch_in_order``, ``p_pending`` and
``p_host_reuse``), a completion unit that ignores a completion ring clear
(``p_prod``), one that ignores a ring clear in its consumer index
(``p_ring_cons``), a fetch index advanced by two, a phase bit flipped on the
wrong entry and a completion ring that ignores its full test each made the
ring proofs fail. ``p_clear_stopped``, ``p_clear_idle`` and
``p_clear_empty`` hold in the proofs by the wrapper's rules for a clear, so
they check the register block's refusal of size writes only in simulation.

In simulation, the same job table fault failed the unit test ``regs`` at
seed 1 with ``p_done_oldest``, ``p_done_ring_order`` and ``p_record_job``,
and a fetch unit that reads every slot of an enabled ring failed it with
``p_pending``, ``p_fetch_posted`` and the simulation form of
``p_host_reuse``. The same two faults failed the top-level test
``abort_wrap`` at seed 1: the job table fault with ``p_done_oldest``,
``p_done_ring_order`` and ``p_record_job`` next to the scoreboard's own
order errors, and the fetch fault with ``p_fetch_posted``, ``p_pending`` and
the simulation form of ``p_host_reuse``. With the job table checker bound
in, the simulator passed ``regs`` at seed 1 and the top-level tests
``abort_wrap``, ``reset``, ``priority``, ``abort`` and ``irq`` at seed 1,
and Verilator passed ``regs`` at seeds 1 to 3. A Verilator build of
``regs`` with the job table fault stopped on ``p_record_job`` at seed 1.
The other runs of
``make test`` were not repeated with it, and the top-level testbench was not
built in Verilator with it.

The invariants of the elementary step and ``p_entry_pair`` refer to the
wrapper's operand store and run only in the proof. The step's own
assertions (``a_frontier_sorted``, ``a_seen_lookup`` and others) cover part
of them in simulation.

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

Each build is written by Verilator and compiled in one job (``make
vbuild-NAME``, while ``make vgen-NAME`` only writes the C++). The compile is
a make of its own under the calling one, so its jobs take job slots of
``make -j`` rather than adding to them. The C++ is split into as many files
of each kind as the machine has processors (``VERILATOR_GROUPS``) and
compiled at -O0, the CNP unit and top-level builds at -O1 (section 10.3).
The run-time objects of Verilator are compiled once into
``build/verilator/runtime``, by the first build that needs them, and copied
into every build with the same settings.

A point counts as hit when any instance of it was hit, and a source line
takes the count of the narrowest block or branch that holds it. The script
writes ``build/coverage/report.txt`` with the lines and branches of every
file under ``rtl/`` and the total. The target fails when either total is
below 90 %, when the lines or the branches of any measured file of ``rtl/``
are below 90 %, when a cover point of ``dv/coverage/cover_points.txt`` is
missing or was never hit, when a file of ``rtl/*.sv`` has no point in any run
and no exclusion, when a run failed and is not a known failure, when a run
wrote no database, or when a record cannot be parsed. A known failure still
adds its counts. Lines that no test can reach are taken out of a file's
figures only by an exclusion that gives the reason.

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
   * - ``bxb_top.sv``, ``bxb_dec.sv``, ``bxb_sched.sv``, ``bxb_vnu.sv``,
       ``bxb_cnp.sv`` may hold no point
     - Instances and continuous assignments only, which line coverage does
       not count
   * - ``bxb_pkg.sv``, ``bxb_host_pkg.sv``, ``bxb_enc_pkg.sv``,
       ``bxb_ram_pkg.sv``, ``bxb_sched_pkg.sv`` may hold no point
     - Types, constants and functions, in which Verilator placed no counter
   * - ``bxb_intrinsic.sv`` line 163
     - Lane select of a one-lane build, and both configurations have 4 or
       16 lanes
   * - ``bxb_ram_sp.sv`` line 45
     - Zero of an enabled read past ``DEPTH``, which ``a_addr_range`` rules
       out, kept only as a defensive default
   * - ``bxb_msgmem.sv`` lines 87 to 88
     - Edge address, whose one-beat arm no build at ``nm_max`` 32 takes and
       whose two-beat arm ends in a return
   * - ``bxb_msgmem.sv`` line 98
     - Intrinsic address of a one-beat build, which no build at ``nm_max``
       32 takes
   * - ``bxb_cnp_dec.sv`` lines 76 to 77
     - Gamma of a list of all q symbols, an arm that ends in a return and is
       taken by the checks with nm = q
   * - ``bxb_cnp_dec.sv`` lines 243 to 244
     - Candidate pick, whose first arm ends in a return
   * - ``bxb_cnp_dec.sv`` line 260
     - Odd-width arm of the 32-entry minimum tree, whose widths 32, 16 and 8
       are all even
   * - ``bxb_cnp_dec.sv`` line 322
     - Odd-width arm of the four-part tree, whose widths 4 and 2 are both
       even

A rule of the scope ``empty`` only lets a file hold no point, and a point
that such a file gains later still counts.

Verilator 5.052 places no increment in an ``if`` arm of a function that ends
in a ``return``, so such an arm reads as never taken even where it runs on
every call. A small module whose function took such an arm on most calls
gave the same zero count. The three arms of this kind are excluded, because
no test can raise their counts. A rule excludes whole lines, so the other
arm of each of these ``if`` statements is left out with it.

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
unit tests with a Verilator build and the Verilator seeds of each top-level
test at four lanes (seeds 1 and 2 of ``random``, seed 1 of the others). The decoder-core tests have no Verilator build, and the known
failure ``top_throughput/verilator-1`` stops on its error before it writes
its counts, so it is left out. The results are listed below.

.. list-table:: Coverage of make coverage
   :header-rows: 1
   :widths: 40 30 30

   * - Files
     - Lines
     - Branches
   * - Every measured file of ``rtl/*.sv``
     - 3,709 of 3,744 (99.1 %)
     - 1,154 of 1,168 (98.8 %)
   * - Lowest file
     - ``bxb_ratemat.sv``, 92.1 %
     - ``bxb_codetab_enc.sv``, 91.7 %

Every cover point of section 5 was hit, and every file reaches 90 % of its
lines and of its branches. 275 lines and branches were excluded by the rules.

The wiring functions of ``bxb_vnu_sortnet.sv`` run at elaboration only, since
every call sets a parameter of a generate block. They now sit between
``verilator coverage_off`` and ``coverage_on`` comments, so they carry no
counters. The runs of ``make vtest-vnu`` alone then give 10 of 10 lines and 6
of 6 branches for that file, read with ``dv/coverage/report.py`` from the
merged counts of its three seeds.

10.3 Compile level and time in CI
---------------------------------

The C++ of the Verilator builds was compiled at several levels of
``OPT_FAST``, with the processor time (user and system, with children) of
every make recipe recorded. The ``regs`` build was measured on one shared
core, the top-level and CNP builds at -O1 in the CI run below and the
top-level build at -O0 on one shared core, from the same C++ in two files of
each kind. Other file counts were not compared. The figures are listed
below.

.. list-table:: Processor time by compile level
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build and step
     - -O0
     - -Os
     - -O1
   * - ``regs``, verilation and compile
     - 70 s
     - 202 s
     - 169 s
   * - ``regs``, three runs
     - 1.1 s
     - 0.4 s
     - 0.4 s
   * - Top level, compile (verilation 196 s)
     - 712 s
     - not measured
     - 1,400 s
   * - Top level, ``ref_ebn0`` run
     - 901 s
     - not measured
     - 217 s
   * - CNP, verilation and compile
     - 599 s
     - not measured
     - 976 s
   * - CNP, three runs
     - not measured
     - not measured
     - 439 s

The run-time objects are left out of the CNP figures. The shared core ran
about 15 % slower than the CI cores (128 s against 110 s for the same
verilation). The unit builds are therefore compiled at -O0, and the
top-level build at -O1: its 18 runs in CI took 2,018 s at -O1, and the one
run measured at -O0 took four times as long. The CNP build stays at -O1,
where it was a quarter faster to compile than at -Os. At -O0 it compiles in
about 380 s less, but if its runs slow down as the top level's did, its three
runs (439 s at -O1) would lose more than that. Its runs at -O0 were not
measured.

``.ci/run`` under ``taskset -c 0,1`` (two CPUs) on a fresh clone of commit
54017c8 passed in 104 min 57 s against 100, at 11,488 s of processor time,
while the other six cores of the shared machine ran other jobs at a load
average of 5 to 27. With every unit test seed run in one simulator only, a
fresh clone of commit 89de4ab passed in 78 min 40 s at 9,052 s of processor
time, with the other six cores again loaded (load average 5 to 33). The
time per kind of job of both runs is listed in the implementation and
sign-off specification, section 6.4.
