=========================
Bixbyite-NBLDPC Interface
=========================

Bixbyite-NBLDPC is controlled through a 32-bit AXI4-Lite register port and
moves every byte of job data through one 128-bit AXI4 master. The host places
64-byte job descriptors in two submission rings in memory, announces them by
writing a producer index, and receives one 16-byte completion record per job
in a completion ring. Both AXI ports run on the core clock ``clk``. All
multi-byte values in memory and in registers are little-endian.

1 Ports
=======

The top level has the ports listed below. Signal names of the AXI channels
follow the AXI4 specification with the prefixes ``s_axil_`` and ``m_axi_``.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, all ports are synchronous to its rising edge
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
       inside the block
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 32
     - Register address, bits [11:0] decode a 4 KB window
   * - ``s_axil_awprot``, ``s_axil_arprot``
     - in
     - 3
     - Protection, ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Write strobes, must be all ones
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data, 0 with SLVERR
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 4
     - Transaction ID, one fixed ID per DMA client
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 64
     - Byte address, always 16-byte aligned
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, at most 15, a burst never crosses a 4 KB boundary
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - Always 4 (16 bytes per beat)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
     - Always 0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - Always 000
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data
   * - ``m_axi_wstrb``
     - out
     - 16
     - Byte strobes, all ones, or all zeros on the remaining beats of an
       aborted soft output write
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_bid``
     - in
     - 4
     - Write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY, EXOKAY, SLVERR or DECERR, the last two are errors
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_rid``
     - in
     - 4
     - Read data ID
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response, SLVERR and DECERR are errors
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``irq``
     - out
     - 1
     - Interrupt, active high level, ``IRQ_STATUS & IRQ_ENABLE`` not zero

The AXI4-Lite slave handles one write and one read at a time. A write is
performed once both its address and its data have been accepted. The address
and data of the next write can be accepted while the response is still
pending, but that write is performed only after the previous response has
been accepted. In the same way the address of the next read can be accepted
once the previous read has been performed, before its data is shown, and
that read is performed only after the previous data has been accepted.
Address bits [1:0] and [31:12] are ignored, so every address
above 4 KB aliases into the register window (a read at 0x1000 returns
``ID``). Read responses on the AXI4 master may interleave between IDs, and
arrive in order within one ID, as AXI4 allows.

Every DMA client of the AXI4 master issues its bursts with its own fixed ID,
as listed below. Each write client keeps at most eight bursts in flight, from
the address handshake to the write response. A burst is at most 16 beats and
never crosses a 4 KB boundary.

.. list-table:: AXI IDs
   :header-rows: 1
   :widths: 14 10 76

   * - Channel
     - ID
     - Traffic
   * - Read
     - 0
     - Descriptors
   * - Read
     - 1
     - LLR buffers
   * - Read
     - 2
     - Soft input buffers
   * - Read
     - 3
     - Information buffers of encode jobs
   * - Write
     - 0
     - Soft output buffers
   * - Write
     - 1
     - Decisions
   * - Write
     - 2
     - Codewords
   * - Write
     - 3
     - Completion records
   * - Write
     - 4
     - Symbol output (section 4.5)

2 Registers
===========

The register map below occupies a 4 KB window. Access types are RW (read and
write), RO (read only), WO (write only, reads return 0 with OKAY), W1C (write
one to clear) and W1S (write one to start, reads return 0). Bits not listed
read 0 and ignore writes. Every register resets to the value given.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4E424C44
     - Block identifier (ASCII "NBLD")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010002
     - [31:16] major, [15:0] minor. Minor 1 adds min-max check nodes
       (``flags.MIN_MAX`` and the ``OFFSET_MM`` table), minor 2 the symbol
       output (``flags.SYM_OUT``)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``RING0_EN``, [1] ``RING1_EN``: fetch from the ring.
       [8] ``CNT_CLEAR`` (W1S): clear the status counters
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x6
     - [0] ``GLOBAL_ERR``: a completion record write failed, the completion
       ring is halted. [1] ``IDLE``: 1 while ``IN_FLIGHT`` is 0 and no
       enabled ring holds an unfetched descriptor. [2] ``CQ_FULL``, also 1
       while ``CQ_SIZE`` is 0, follows ``CQ_PROD``, ``CQ_CONS`` and
       ``CQ_SIZE`` in the same cycle. [6:4] ``IN_FLIGHT``: jobs between
       descriptor fetch and completion (0 to 4). It counts a job from the
       cycle its descriptor fetch starts, before its ``ARVALID``, to edge
       E + 2 of its record's response (section 2.3), with ``CQ_PROD``
   * - 0x020
     - ``R0_BASE_LO``
     - RW
     - 0
     - [31:6] ring 0 base address bits [31:6], bits [5:0] read 0
   * - 0x024
     - ``R0_BASE_HI``
     - RW
     - 0
     - Ring 0 base address bits [63:32]
   * - 0x028
     - ``R0_SIZE``
     - RW
     - 0
     - [3:0] ``LOG2``: 0 to 8, the ring has 2^LOG2 slots
   * - 0x02C
     - ``R0_PROD``
     - RW
     - 0
     - [7:0] producer index, host written, taken modulo the ring size
       and read back modulo it
   * - 0x030
     - ``R0_CONS``
     - RO
     - 0
     - [7:0] consumer index, device written
   * - 0x040 to 0x050
     - ``R1_*``
     -
     -
     - Ring 1, same layout as ring 0 at offset 0x040
   * - 0x060
     - ``CQ_BASE_LO``
     - RW
     - 0
     - [31:4] completion ring base address bits [31:4], bits [3:0] read 0
   * - 0x064
     - ``CQ_BASE_HI``
     - RW
     - 0
     - Completion ring base address bits [63:32]
   * - 0x068
     - ``CQ_SIZE``
     - RW
     - 0
     - [3:0] ``LOG2``: 0 to 8, the ring has 2^LOG2 records
   * - 0x06C
     - ``CQ_PROD``
     - RO
     - 0
     - [7:0] producer index, device written
   * - 0x070
     - ``CQ_CONS``
     - RW
     - 0
     - [7:0] consumer index, host written, taken modulo the ring size
       and read back modulo it
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``CPL``: coalesced completion event. [1] ``ERR``: completion
       record write failed
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] ``CPL``, [1] ``ERR``
   * - 0x088
     - ``IRQ_COUNT``
     - RW
     - 1
     - [7:0] completions per event, 0 acts as 1
   * - 0x08C
     - ``IRQ_TIMER``
     - RW
     - 0
     - [23:0] cycles from the oldest unsignalled completion to an event,
       0 disables the timer
   * - 0x090
     - ``ABORT``
     - WO
     - 0
     - [7:0] slot, [8] ring. Aborts the job in that slot
   * - 0x0A0
     - ``CT_SEL``
     - RW
     - 0
     - [3:0] code, [14:8] word of the window
   * - 0x0A4
     - ``CT_DATA``
     - RW
     - 0
     - Selected window word of the inactive slot of the selected code.
       Every read and every accepted write adds one to ``CT_SEL`` word
   * - 0x0A8
     - ``CT_COMMIT``
     - WO
     - 0
     - [15:0] mask of codes to commit
   * - 0x0AC
     - ``CT_ACTIVE``
     - RO
     - 0
     - [15:0] active slot of each code
   * - 0x0B0
     - ``CT_VALID``
     - RO
     - 0
     - [15:0] active slot of the code passed validation
   * - 0x0B4
     - ``CT_ENCODABLE``
     - RO
     - 0
     - [15:0] active slot of the code is encodable, see 5.5
   * - 0x0B8
     - ``CT_BUSY``
     - RO
     - 0
     - [15:0] code has a commit pending, or its inactive slot is held by jobs
   * - 0x0C0
     - ``CNT_DONE``
     - RO
     - 0
     - Completion records written
   * - 0x0C4
     - ``CNT_DEC_FAIL``
     - RO
     - 0
     - Records with status ``DECODE_FAIL``
   * - 0x0C8
     - ``CNT_CRC_FAIL``
     - RO
     - 0
     - Records with status ``CRC_FAIL``
   * - 0x0CC
     - ``CNT_BUS_ERR``
     - RO
     - 0
     - Records with status ``DESC_BUS_ERR`` or ``DATA_BUS_ERR``
   * - 0x0D0
     - ``CNT_ABORTED``
     - RO
     - 0
     - Records with status ``ABORTED``
   * - 0x0D4
     - ``CNT_INVALID``
     - RO
     - 0
     - Records with status ``INVALID_DESC``, ``INVALID_CODE`` or
       ``NOT_ENCODABLE``
   * - 0x100 to 0x150
     - ``OFFSET``
     - RW
     - table
     - Offset table, see section 6
   * - 0x180 to 0x1D0
     - ``OFFSET_MM``
     - RW
     - table
     - Min-max offset table, see section 6

The counters are 32 bits wide, wrap at 2^32 and count a record when its write
response has arrived. Writing 1 to ``CTRL.CNT_CLEAR`` sets all six to 0. A
``CNT_CLEAR`` performed at the edge at which a record is counted also clears
that count.

2.1 Refused accesses
--------------------

An access is answered with SLVERR and has no effect in the cases below. A
read answered with SLVERR returns 0.

* Address bits [11:0] are not in the map above (including 0x054 to 0x05C
  and the gaps between blocks).
* A write has ``WSTRB`` other than 0xF.
* A write goes to an RO register.
* A write to ``Rn_BASE_LO``, ``Rn_BASE_HI`` or ``Rn_SIZE`` while
  ``CTRL.RINGn_EN`` is 1 or a job of ring n is in flight.
* A write to ``CQ_BASE_LO``, ``CQ_BASE_HI`` or ``CQ_SIZE`` while either ring
  enable is 1 or any job is in flight.
* A write of ``LOG2`` greater than 8 to ``Rn_SIZE`` or ``CQ_SIZE``.
* A ``CT_DATA`` access while ``CT_SEL`` word is greater than 96.
* A ``CT_DATA`` write while ``CT_BUSY`` of the selected code is 1.
* A ``CT_COMMIT`` write whose mask has a code with ``CT_BUSY`` set. No code
  of that mask is committed.

Writes to ``ABORT`` with ``WSTRB`` 0xF are always answered OKAY, also when
they are ignored.

2.2 Rings
---------

A ring of 2^LOG2 slots holds at most 2^LOG2 - 1 entries, so it is empty when
its producer and consumer indices are equal and full when the producer index
plus one equals the consumer index, modulo the size. A ring with ``LOG2`` = 0
is therefore always empty. Writing ``Rn_SIZE`` sets ``Rn_PROD``, ``Rn_CONS``,
the ring's internal fetch index and its pending aborts to 0. Writing
``CQ_SIZE`` sets ``CQ_PROD`` and ``CQ_CONS`` to 0 and the phase to 1.

Descriptor slot s of ring n is read from ``Rn_BASE + 64 * s``. The host
submits jobs by writing descriptors and then advancing ``Rn_PROD``. The
device keeps a private fetch index per ring, which advances when a descriptor
read is issued. ``Rn_CONS`` advances past a slot only after the completion
record of that job has been written and its write response received, so a
slot between ``Rn_CONS`` and ``Rn_PROD`` is never overwritten by the host
while the device may still read it or refer to it. The host must only move
``Rn_PROD`` forward and must not pass ``Rn_CONS`` minus one.

Completion record p is written at ``CQ_BASE + 16 * p``. The device writes a
record only while the completion ring is not full, then advances ``CQ_PROD``
when its write response has arrived. The host frees records by advancing
``CQ_CONS``. A ring must not be enabled while ``CQ_SIZE`` is 0.

2.3 Interrupts
--------------

A completion is counted for coalescing three cycles after its record's write
response is accepted with OKAY. When ``m_axi_bvalid`` and ``m_axi_bready`` are
both high at rising edge E of ``clk`` for the record's write, the count takes
the completion at edge E + 3, and the status counters of section 2 advance at
the same edge. ``CQ_PROD`` and the consumer index of the job's ring advance
one edge earlier, at E + 2. The unit keeps a count of counted completions not
yet signalled and a timer. ``IRQ_STATUS.CPL`` is set, and count and timer are
cleared, at the edge at which either of the following holds:

* the count reaches ``IRQ_COUNT`` (1 if it is 0);
* ``IRQ_TIMER`` is not 0 and ``IRQ_TIMER`` cycles have passed since the
  completion that made the count nonzero.

Both conditions are taken with the values that the edge leaves in
``IRQ_COUNT`` and ``IRQ_TIMER``. A write that lowers either setting to what
has already been reached therefore sets ``IRQ_STATUS.CPL`` at the edge that
performs the write, also when no completion arrives at that edge. A
completion counted at the edge that sets ``IRQ_STATUS.CPL`` is part of that
event.

With ``IRQ_COUNT`` reached by a completion whose response is accepted at
edge E, ``IRQ_STATUS.CPL`` is therefore set at edge E + 3, and with the timer
it is set ``IRQ_TIMER`` edges after the edge that made the count nonzero.
Clearing ``IRQ_STATUS.CPL`` does not clear the count. ``IRQ_STATUS.ERR`` is
set at edge E + 3 by a failed completion record write whose response is
accepted at edge E. ``irq`` is high while any bit of
``IRQ_STATUS & IRQ_ENABLE`` is 1, from the edge that sets the bit. A W1C
write and a setting event on the same bit in the same cycle leave the bit
set.

3 Descriptors and completion records
====================================

3.1 Submission descriptor
-------------------------

A descriptor is 64 bytes at a 64-byte aligned address, laid out as below.
Reserved bytes are ignored and should be written as 0.

.. list-table:: Submission descriptor
   :header-rows: 1
   :widths: 10 8 20 62

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0x00
     - 1
     - ``type``
     - 0 decode, 1 encode (see the encode fields below). Other values are
       invalid
   * - 0x01
     - 1
     - ``code``
     - Code table entry 0 to 15, bits [7:4] must be 0
   * - 0x02
     - 1
     - ``nm``
     - Message entries, 4 to 32 and at most q
   * - 0x03
     - 1
     - ``iter_max``
     - Iteration limit, 1 to 32
   * - 0x04
     - 1
     - ``flags``
     - [0] ``EARLY_STOP``: stop at a zero syndrome. [1] ``CRC_EN``: check
       the CRC-32. [2] ``HARQ_IN``: add the soft input buffer.
       [3] ``HARQ_OUT``: write the soft output buffer. [4] ``MIN_MAX``:
       decode with min-max check nodes instead of EMS. [5] ``SYM_OUT``:
       write the symbol output. [7:6] ignored
   * - 0x05
     - 1
     - ``sym_k``
     - Entries per symbol record, 1 to 32 and at most ``nm``, used when
       ``SYM_OUT``
   * - 0x06
     - 2
     - reserved
     -
   * - 0x08
     - 4
     - ``tag``
     - Echoed in the completion record
   * - 0x0C
     - 4
     - ``llr_len``
     - LLR buffer length in bytes
   * - 0x10
     - 8
     - ``llr_addr``
     - LLR buffer address, 16-byte aligned
   * - 0x18
     - 8
     - ``soft_in_addr``
     - Soft input buffer address, 16-byte aligned, read when ``HARQ_IN``
   * - 0x20
     - 8
     - ``soft_out_addr``
     - Soft output buffer address, 16-byte aligned, written when
       ``HARQ_OUT``
   * - 0x28
     - 8
     - ``dec_addr``
     - Decision buffer address, 16-byte aligned
   * - 0x30
     - 2
     - ``punct_start``
     - First punctured symbol
   * - 0x32
     - 2
     - ``punct_len``
     - Punctured symbols, 0 for none
   * - 0x34
     - 2
     - ``short_start``
     - First shortened symbol
   * - 0x36
     - 2
     - ``short_len``
     - Shortened symbols, 0 for none
   * - 0x38
     - 8
     - ``sym_addr``
     - Symbol output address, 16-byte aligned, written when ``SYM_OUT``

A descriptor is valid when every rule below holds. A range of length 0 is
empty and its start is not checked. N, K and q are those of the code's slot
that is active in the cycle of step 2, and m = log2 q.

.. list-table:: Descriptor validation
   :header-rows: 1
   :widths: 8 62 30

   * - Step
     - Rule
     - Status when broken
   * - 1
     - ``type`` = 0, ``code`` < 16, 4 <= ``nm`` <= 32,
       1 <= ``iter_max`` <= 32, ``llr_addr`` and ``dec_addr`` 16-byte
       aligned, ``soft_in_addr`` aligned when ``HARQ_IN``,
       ``soft_out_addr`` aligned when ``HARQ_OUT``, ``sym_addr`` aligned
       and 1 <= ``sym_k`` <= 32 when ``SYM_OUT``
     - ``INVALID_DESC``
   * - 2
     - the active slot of ``code`` is valid
     - ``INVALID_CODE``
   * - 3
     - ``nm`` <= q, ``punct_start + punct_len`` <= N,
       ``short_start + short_len`` <= K, the two ranges do not overlap,
       ``llr_len`` = (N - ``punct_len`` - ``short_len``) * m,
       ``sym_k`` <= ``nm`` when ``SYM_OUT``
     - ``INVALID_DESC``

The first step that fails decides the status. Without ``SYM_OUT`` the
fields ``sym_k`` and ``sym_addr`` are ignored.

An encode descriptor (``type`` = 1) uses the fields below and ignores every
other byte, including ``nm``, ``iter_max``, ``flags``, the soft buffer
addresses, the two symbol ranges, ``sym_k`` and ``sym_addr``.

.. list-table:: Encode descriptor fields
   :header-rows: 1
   :widths: 10 8 20 62

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0x00
     - 1
     - ``type``
     - 1
   * - 0x01
     - 1
     - ``code``
     - Code table entry 0 to 15, bits [7:4] must be 0
   * - 0x08
     - 4
     - ``tag``
     - Echoed in the completion record
   * - 0x0C
     - 4
     - ``info_len``
     - Information buffer length in bytes, must be K
   * - 0x10
     - 8
     - ``info_addr``
     - Information buffer address, 16-byte aligned
   * - 0x28
     - 8
     - ``cw_addr``
     - Codeword buffer address, 16-byte aligned

An encode descriptor is valid when every rule below holds, with K the value
of the active slot in the cycle of step 2.

.. list-table:: Encode descriptor validation
   :header-rows: 1
   :widths: 8 62 30

   * - Step
     - Rule
     - Status when broken
   * - 1
     - ``type`` = 1, ``code`` < 16, ``info_addr`` and ``cw_addr`` 16-byte
       aligned
     - ``INVALID_DESC``
   * - 2
     - the active slot of ``code`` is valid
     - ``INVALID_CODE``
   * - 2
     - the active slot of ``code`` is encodable (section 5.5)
     - ``NOT_ENCODABLE``
   * - 3
     - ``info_len`` = K
     - ``INVALID_DESC``

The rules are checked in table order, and the first that fails decides the
status. A job that fails either rule of step 2 takes no hold on the slot.

3.2 Completion record
---------------------

A completion record is 16 bytes, written as one beat with all strobes set.

.. list-table:: Completion record
   :header-rows: 1
   :widths: 10 8 20 62

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0x00
     - 4
     - ``tag``
     - Descriptor ``tag``, 0 when the descriptor read failed
   * - 0x04
     - 1
     - ``status``
     - Status code, see the table below
   * - 0x05
     - 1
     - ``iterations``
     - Iterations run, 0 when the decoder did not run, any value from 0 to
       ``iter_max`` with ``ABORTED``
   * - 0x06
     - 1
     - ``flags``
     - [0] ``CRC_CHECKED``: ``CRC_EN`` was set and the status is ``OK``,
       ``DECODE_FAIL`` or ``CRC_FAIL``. [1] ``CRC_OK``: checked and matched.
       [2] ``SOFT_OUT_FULL``: the soft output buffer was written in full and
       every write got OKAY, whatever the status. A job aborted while
       loading can report 0 even then, and a job whose LLR or soft input
       read failed reports 0
   * - 0x07
     - 1
     - ``ring``
     - [0] submission ring of the job
   * - 0x08
     - 2
     - ``slot``
     - [7:0] slot of the descriptor in its ring
   * - 0x0A
     - 2
     - ``seq``
     - [7:0] dispatch sequence number, [15:8] read 0
   * - 0x0C
     - 4
     - ``phase``
     - [31] phase, [30:0] read 0

The phase bit is 1 in records written during the first pass through the
completion ring after reset or a ``CQ_SIZE`` write, and it inverts each time
``CQ_PROD`` wraps to 0. A host that clears the ring memory before use finds
new records by the phase bit alone.

The status codes are listed below.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Decode succeeded (zero syndrome) and, with ``CRC_EN``, the CRC matched
   * - 1
     - ``DECODE_FAIL``
     - Iteration limit reached with a nonzero syndrome
   * - 2
     - ``CRC_FAIL``
     - Zero syndrome but the CRC-32 did not match. The CRC covers the
       information bytes as the Bixbyite-NBLDPC Fixed-Point Algorithm,
       section 11, defines
   * - 3
     - ``INVALID_DESC``
     - Descriptor broke a validation rule
   * - 4
     - ``INVALID_CODE``
     - Active slot of the code is invalid
   * - 5
     - ``DESC_BUS_ERR``
     - Descriptor read got SLVERR or DECERR
   * - 6
     - ``DATA_BUS_ERR``
     - A data read or write of the job got SLVERR or DECERR
   * - 7
     - ``ABORTED``
     - Job aborted before its decode finished (with ``SYM_OUT``, before its
       symbol output was formed), or an encode job aborted before its
       codeword write started
   * - 8
     - ``NOT_ENCODABLE``
     - Encode job on a code whose active slot is valid but not encodable

When several apply to one decode job the precedence is ``ABORTED``,
``DATA_BUS_ERR``, ``DECODE_FAIL``, ``CRC_FAIL``, ``OK``. ``CRC_CHECKED`` and
``CRC_OK`` report the CRC comparison with the statuses ``OK``,
``DECODE_FAIL`` and ``CRC_FAIL``, and read 0 with every other status, also
when the decoder ran before a decision write failed.

An encode job that passes validation completes with ``ABORTED``,
``DATA_BUS_ERR`` or ``OK``, with that precedence when several apply. Its
record has ``iterations`` 0 and ``flags`` 0.

4 Memory formats
================

The bit and symbol orders below are fixed by the decoder's algorithm and are
the same in the fixed-point model. Symbol n of a codeword of N symbols over
GF(q), m = log2 q, is a polynomial in the primitive element alpha, and its
bit i is the coefficient of alpha^i. That bit is codeword bit n*m + i.

4.1 LLR input
-------------

The LLR buffer holds one LLR per byte, in bits [5:0] as a 6-bit two's
complement value, and bits [7:6] are ignored. The value -32 is read as -31.
A positive LLR means that bit 0 is more likely. Byte k of the buffer is at
byte k mod 16 of beat k div 16 (little-endian). The buffer holds only the
transmitted bits, in codeword bit order, so the bits of punctured and
shortened symbols are skipped. Its length is ``llr_len`` bytes. The device
may read up to the next 16-byte boundary past the end.

4.2 Soft buffers
----------------

A soft buffer holds one signed 8-bit value per codeword bit for all N*m bits,
at byte n*m + i. With ``HARQ_IN`` each bit gets the combined value
S = sat127(soft_in + L), where soft_in is the soft input byte, L is the bit's
LLR (0 for the bits of punctured and shortened symbols) and sat127 clamps to
-127 to 127. Without ``HARQ_IN``, soft_in is taken as 0. With ``HARQ_OUT`` the
value S of every codeword bit is written to the soft output buffer. The soft
input buffer is never written, and the two buffers must not overlap. How the
decoder uses S is defined in the Bixbyite-NBLDPC Fixed-Point Algorithm,
section 2.3.

4.3 Decisions
-------------

The decision buffer holds one byte per symbol for all N symbols, with the
symbol in bits [m-1:0] and the bits above it 0. Shortened symbols are written
as 0.

4.4 Information and codewords
-----------------------------

The information buffer of an encode job holds one byte per symbol for the K
information symbols, symbol n at byte n, with the symbol in bits [m-1:0].
The bits above m are ignored. It is read as exactly K/16 beats.

The codeword buffer receives the N symbols of the codeword in the format of
the decision buffer, symbol n at byte n with the bits above m written as 0,
as N/16 beats with every strobe set. Symbols 0 to K - 1 are the information
symbols, masked to m bits, and symbols K to N - 1 are the parity symbols, the
only ones for which every check of the code is met (the parity part of an
encodable code is invertible). The codeword is written only after every
information beat has arrived, so the two buffers may overlap, and
``cw_addr`` = ``info_addr`` encodes in place.

4.5 Symbol output
-----------------

A decode job with ``SYM_OUT`` writes the extrinsic list of every symbol n
after its decode has stopped, as one record per symbol at
``sym_addr`` + n * S. The list holds up to ``nm`` entries in ascending LDR,
and is defined in the Bixbyite-NBLDPC Fixed-Point Algorithm, section 10.4.
A record of K = ``sym_k`` entries has the bytes below.

.. list-table:: Symbol record
   :header-rows: 1
   :widths: 16 16 68

   * - Byte
     - Field
     - Meaning
   * - 0
     - count
     - Entries c of the list, 1 to ``nm``
   * - 1
     - gamma
     - LDR of every symbol not in the list, 0 to 31
   * - 2 + 2i
     - symbol
     - Symbol of entry i, for i < K, in bits [m-1:0] with the bits above
       it 0
   * - 3 + 2i
     - LDR
     - LDR of entry i, for i < K, 0 to 31

Entries i >= c and the bytes from 2 + 2K to the end of the record are
written as 0. The stride is S = 16 * ceil((2 + 2K) / 16) bytes, which gives
the values below.

.. list-table:: Symbol record stride
   :header-rows: 1
   :widths: 30 20 50

   * - K
     - S (bytes)
     - Beats per record
   * - 1 to 7
     - 16
     - 1
   * - 8 to 15
     - 32
     - 2
   * - 16 to 23
     - 48
     - 3
   * - 24 to 31
     - 64
     - 4
   * - 32
     - 80
     - 5

The symbol output covers N * S bytes, from symbol 0 to symbol N - 1, and is
written as one stream of N * S / 16 beats with every strobe set. Shortened
and punctured symbols have records like every other symbol.

5 Code table
============

The code table holds 16 codes. Each code has two slots and an active-slot
bit. A reduced build with fewer codes treats the missing codes as never valid,
refuses their window accesses and ignores their commit mask bits. Jobs read
the slot that is active when their descriptor is validated, and the host
edits the other slot through a window and then commits it.

5.1 Window
----------

The window of the inactive slot of code ``CT_SEL.code`` has 97 words of
24 bits, laid out as below.

.. list-table:: Code window
   :header-rows: 1
   :widths: 12 12 20 56

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [1:0]
     - ``field``
     - 0 GF(16), 1 GF(64), 2 GF(256), 3 invalid
   * - 0
     - [3:2]
     - ``zsel``
     - Circulant size Z = 16 * (zsel + 1)
   * - 0
     - [7:4]
     - ``mb``
     - Block rows
   * - 0
     - [13:8]
     - ``nb``
     - Block columns
   * - 0
     - [22:16]
     - ``blocks``
     - Nonzero blocks, the number of block words used
   * - 1 + b
     - [3:0]
     - ``row``
     - Block row of block b
   * - 1 + b
     - [9:4]
     - ``col``
     - Block column of block b
   * - 1 + b
     - [15:10]
     - ``shift``
     - Cyclic shift of block b
   * - 1 + b
     - [23:16]
     - ``h``
     - GF coefficient of block b, polynomial representation

Unused bits read as written. Block b, for b from 0 to 95, lies at word 1 + b,
and blocks must be listed by increasing row and, within a row, by increasing
column. A block in row r and column c with shift s connects check r*Z + t to
variable node c*Z + ((t + s) mod Z) for t from 0 to Z-1, with coefficient h.

5.2 Commit and busy
-------------------

Writing ``CT_COMMIT`` queues every code of the mask for validation. Queued
codes are validated one at a time in increasing code order. When the
validation of a code ends, in one cycle its active bit inverts, its
``CT_VALID`` bit takes the result and its commit is no longer pending. A code
that fails validation is still switched, and jobs that use it complete with
``INVALID_CODE``.

A job whose descriptor passes steps 1 and 2 of the validation holds the slot
that is active in the cycle of step 2, from that cycle until edge E + 2 of
its record's write response (section 2.3), with ``CQ_PROD``. A job that
then fails step 3 releases the slot one cycle later. ``CT_BUSY`` of a code
is 1 while the code has a commit queued or in validation, or while a
job holds its inactive slot. While it is 1 the window of the code refuses
writes and the code cannot be committed. A host that commits a code and waits
for ``CT_BUSY`` to read 0 knows that every later descriptor uses the new slot
and that the other slot can be written.

5.3 Validation
--------------

A slot is valid when every rule below holds. Validation of one code takes at
most 2 * ``blocks`` + ``nb`` + ``mb`` + Z + 24 + R cycles, including the
encodability test of 5.5, counted from the later of the edge that performs
the code's ``CT_COMMIT`` write and the end of the validation before it. R
is the number of ``CT_DATA`` reads of a block word (word 1 to 96 of any
code) that are accepted while the validation runs. Validation reads the
block words through the read port of the window, which a host read takes
first, and each such read delays it by one cycle.

* ``field`` is not 3.
* 1 <= ``mb`` <= 12 and ``mb`` < ``nb`` <= 36.
* N = ``nb`` * Z <= 576.
* 1 <= ``blocks`` <= 96 and ``blocks`` * Z <= 1152 (edges).
* Every block has ``row`` < ``mb``, ``col`` < ``nb``, ``shift`` < Z and
  0 < ``h`` < q.
* Blocks are in strictly increasing (``row``, ``col``) order, so no column
  appears twice in a row.
* Every block row holds 4 to 8 blocks.
* Every block column holds 2 or 3 blocks.

After reset every slot of every code is invalid and every active bit is 0.

5.4 Derived fields
------------------

Validation also derives the description that the decoder reads, one block
row per access. For each block of a row, in increasing column order, it holds
the column j, shift, coefficient h, the column weight dv, the position of the
block among the blocks of its column (its edge slot), the column's node base
j*Z/16 and its edge base, which is the sum of (Z/16)*dv over the columns
before j. K = N - ``mb`` * Z is the number of information symbols.

5.5 Encodable codes
-------------------

Validation also decides whether a slot is encodable. With kb = ``nb`` -
``mb``, column kb is the first parity column and columns kb + 1 to ``nb`` - 1
are the dual diagonal. A valid slot is encodable when both rules below hold.
An invalid slot is never encodable.

* For t = 1 to ``mb`` - 1, column kb + t holds exactly two blocks, in rows
  t - 1 and t, both with shift 0. Their coefficients are u_t (row t - 1)
  and l_t (row t).
* The first-parity circulant C, defined below, has one term, or two terms
  that pass the test below.

The row weights are w_0 = 1 and w_t = w_(t-1)·u_t / l_t, computed in the
code's field. Adding every block row of H·c = 0 times its weight cancels the
dual diagonal and leaves C·p0 = S, where p0 is the first parity block, S
depends on the information only, and C is the sum over the blocks of column
kb of (w_r·h)·P^s. Here r, s and h are the row, shift and coefficient of the
block, and P^s is the cyclic shift (P^s x)[i] = x[(i + s) mod Z]. Terms of
equal shift are merged by adding their coefficients, and a term whose
coefficient becomes 0 is dropped. The number T of remaining terms decides as
below.

.. list-table:: First-parity circulant
   :header-rows: 1
   :widths: 8 26 66

   * - T
     - Encodable
     - Case
   * - 0
     - no
     - C = 0
   * - 1
     - yes
     - C = a·P^s
   * - 2
     - when (a/b)^L is not 1
     - C = b·P^sb + a·P^sa with sb < sa, L = Z / gcd(sa - sb, Z)
   * - 3
     - no
     - three distinct shifts, even when C is invertible

For T = 2, C is singular exactly when (a/b)^L = 1, so every two-term C that
is invertible is encodable. A first parity column of weight 2 always gives
T of 2 or less, and a weight-3 column is encodable only when two of its
blocks share a shift. The reference code is encodable. ``CT_ENCODABLE`` shows
the flag of the active slot of each code, and it changes with the active bit.

6 Offset table
==============

The offset table holds offset(q, nm), a 4-bit unsigned value from 0 to 15, for
each field and each nm from 4 to 32, in the registers below. The nibble of nm
lies in register ``0x100 + 0x20 * f + 4 * (nm div 8)``, bits
[4 * (nm mod 8) + 3 : 4 * (nm mod 8)], with f = 0, 1, 2 for GF(16), GF(64),
GF(256).

.. list-table:: Offset table registers
   :header-rows: 1
   :widths: 14 14 72

   * - Offset
     - Access
     - Contents
   * - 0x100 to 0x110
     - RW
     - GF(16), nm 0 to 39
   * - 0x120 to 0x130
     - RW
     - GF(64), nm 0 to 39
   * - 0x140 to 0x150
     - RW
     - GF(256), nm 0 to 39

The min-max offset table holds offset_mm(q, nm), used instead of offset(q, nm)
by jobs with ``flags.MIN_MAX`` set, in the same layout at ``0x180``: the
nibble of nm lies in register ``0x180 + 0x20 * f + 4 * (nm div 8)``.

.. list-table:: Min-max offset table registers
   :header-rows: 1
   :widths: 14 14 72

   * - Offset
     - Access
     - Contents
   * - 0x180 to 0x190
     - RW
     - GF(16), nm 0 to 39
   * - 0x1A0 to 0x1B0
     - RW
     - GF(64), nm 0 to 39
   * - 0x1C0 to 0x1D0
     - RW
     - GF(256), nm 0 to 39

In both tables, nibbles of nm below 4 or above 32 read 0 and ignore writes,
and the words 0x114 to 0x11C, 0x134 to 0x13C, 0x154 to 0x17C and the same
words of the min-max table (0x194 to 0x19C, 0x1B4 to 0x1BC, 0x1D4 to 0x1FC)
are outside the map. The reset value of every nibble is the value chosen by
sweeping the fixed-point model in the job's mode, held in the generated
tables ``bxb_offset_table_pkg::OFFSET_RESET[f][nm]`` (EMS) and
``bxb_offset_table_pkg::OFFSET_MM_RESET[f][nm]`` (min-max). A job takes the
value of its field and nm from the table of its mode in the cycle of
validation step 2. Encode jobs ignore ``flags``.

7 Error outcomes
================

Every error has exactly one outcome, listed below. A job always completes with
one record, in dispatch order, and its ring's consumer index advances.

.. list-table:: Error outcomes
   :header-rows: 1
   :widths: 34 16 50

   * - Event
     - Status
     - Side effects
   * - SLVERR or DECERR on a descriptor read
     - ``DESC_BUS_ERR``
     - Record carries ring, slot and ``seq``, ``tag`` 0, no data traffic
   * - Descriptor breaks a rule of 3.1
     - ``INVALID_DESC``
     - No data traffic, no slot held
   * - Active slot of the code invalid
     - ``INVALID_CODE``
     - No data traffic, no slot held
   * - Active slot of an encode job not encodable
     - ``NOT_ENCODABLE``
     - No data traffic, no slot held
   * - Read error on the information buffer of an encode job
     - ``DATA_BUS_ERR``
     - Every information beat still read, codeword not written
   * - Write error on a codeword
     - ``DATA_BUS_ERR``
     - Every codeword beat still written
   * - Read error on the LLR or soft input buffer
     - ``DATA_BUS_ERR``
     - Decode skipped, ``iterations`` 0, decisions and symbol output not
       written, soft input untouched, ``SOFT_OUT_FULL`` 0
   * - Write error on decisions or soft output
     - ``DATA_BUS_ERR``
     - Remaining writes of the job still issued, ``SOFT_OUT_FULL`` 0 if the
       error hit the soft output, symbol output written in full
   * - Write error on the symbol output
     - ``DATA_BUS_ERR``
     - Every symbol output beat still written, decisions written
   * - Write error on a completion record
     - none
     - ``STATUS.GLOBAL_ERR`` and ``IRQ_STATUS.ERR`` set, the completion ring
       halts until reset, ``CQ_PROD``, ring consumer indices and counters do
       not advance for that record
   * - Completion ring full
     - none
     - Records wait, then dispatch stalls once four jobs are in flight
   * - Iteration limit without zero syndrome
     - ``DECODE_FAIL``
     - Decisions written, and the symbol output with ``SYM_OUT``
   * - CRC-32 mismatch with zero syndrome
     - ``CRC_FAIL``
     - Decisions written, and the symbol output with ``SYM_OUT``
   * - Abort
     - ``ABORTED``
     - See 9.5
   * - Unmapped or refused AXI4-Lite access
     - none
     - SLVERR, reads return 0, see 2.1

8 Reset
=======

``rst_n`` is asserted asynchronously and released synchronously inside the
block. While it is asserted, and in the cycle it is released, no AXI4-Lite
channel is ready (``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
low) and no AXI4 request is valid (``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid`` low), and ``irq`` is low. An AXI4-Lite access may start in
the first cycle after that. AXI4 transactions in flight at reset are
dropped, so the interconnect and memory must be reset with the block.

Reset sets every register of section 2 to its reset value, empties every ring,
job stage and pending abort, sets the sequence number to 0, marks every code
slot invalid with active bit 0, clears every busy count and restores both
offset tables. RAM contents are kept but never relied on. Word 0 of every
code window reads 0 after reset, and words 1 to 96 keep their contents.

9 Concurrency and ordering
==========================

9.1 Register port
-----------------

When a write and a read are both ready to be performed in the same cycle the
write is performed first, and the read is performed in the next cycle, so a
read of the register just written returns the new value. A write is performed
at the clock edge that asserts ``BVALID``: the register holds the new value,
and the write's side effects (a W1C clear, a count clear, a code commit, the
index clears of a size write, the ``IRQ_STATUS.CPL`` event of a lowered
setting) take effect, in the first cycle in which ``BVALID`` is high. A write
of ``Rn_PROD`` takes effect in the cycle it is performed, and the fetch logic
sees either the old or the new value in that cycle, both of which are
consistent. Writes of ``CQ_CONS`` are handled in the same way. A W1C write and
a setting event on one ``IRQ_STATUS`` bit leave it set.

9.2 Code table
--------------

A ``CT_DATA`` write to a code whose ``CT_BUSY`` is 1 gets SLVERR and is
dropped. A descriptor whose step 2 falls in the same cycle in which a code's
validation ends uses the old slot, and one whose step 2 falls in any later
cycle uses the new slot. In the cycle of step 2 a job also takes the hold on
its slot and its offset value.

9.3 Dispatch
------------

Jobs are fetched strictly by priority. Each time a fetch can start, ring 0 is
chosen if it is enabled and has a descriptor not yet fetched, and ring 1
otherwise. A job in flight is never preempted. Every fetched job gets the
next 8-bit sequence number, counting from 0 after reset and wrapping. Up to
four jobs are in flight, as ``STATUS.IN_FLIGHT`` counts them. Decode and
encode jobs leave one dispatch queue in sequence order, decode jobs to the
decoder and encode jobs to the encoder, so
a job at the head of the queue waits for its own engine even when the other
is free. The two engines run at the same time.

A job with ``HARQ_IN`` is handed to the decoder only after every earlier job
with ``HARQ_OUT`` has reported its result, and a result is reported only after
every data write of its job has received its write response. A job chained on
the soft output of an earlier job therefore never reads stale data.

The decoder loads one job while it decodes the previous one. A job can start
its load while the symbol output of an earlier job is still being read out
for writing, and then loads symbol n only after the record of symbol n of
that job has been read, so every record is written as the earlier job
formed it. A job with ``HARQ_OUT`` starts its load only after that readout
has ended, because its soft output bursts could otherwise hold the write
channel while their data waits for the readout. Neither rule changes the
order of results.

9.4 Completion
--------------

Completion records are written strictly in sequence order, one at a time,
each after the previous record's write response. If two results become ready
in the same cycle, the record of the job dispatched first is written first.
A job's record is written only after every data write of the job has
received its write response, which includes every burst of the decisions
and of the symbol output. The interrupt logic counts a completion only
after the record's own write response. An encode job and a decode job
therefore complete in sequence order, whichever engine finishes first.

The information reads of an encode job are not ordered after the data writes
of earlier jobs. A host that encodes data written by an earlier job (for
example its decisions) must wait for that job's completion record before it
submits the encode descriptor.

9.5 Abort
---------

A write to ``ABORT`` names a ring and a slot. Because a slot is not reused
before its completion record is written, the pair names one job. The outcome
depends on where the job is when the abort reaches it, as listed below.

.. list-table:: Abort outcomes
   :header-rows: 1
   :widths: 40 60

   * - Job state
     - Outcome
   * - Slot not between ``Rn_CONS`` and ``Rn_PROD``, or ``slot`` not below
       the ring size
     - Ignored
   * - Submitted, descriptor not yet read
     - Descriptor is read, then the job completes ``ABORTED`` with no data
       traffic (``DESC_BUS_ERR`` if the read fails)
   * - Descriptor read or being validated, not yet handed to the decoder
       or the encoder
     - Completes ``ABORTED`` with no data traffic
   * - Loading (LLR and soft buffer reads)
     - Outstanding bursts finish and are discarded, completes ``ABORTED``,
       decisions and symbol output not written, soft output possibly
       partial (``SOFT_OUT_FULL`` 1 only if it was written in full)
   * - Decoding
     - Decode stops, completes ``ABORTED``, decisions and symbol output not
       written
   * - Decode stopped, symbol output of a ``SYM_OUT`` job being formed
     - Completes ``ABORTED``, decisions and symbol output not written
   * - Decode finished, and with ``SYM_OUT`` the symbol output formed
       (result pending, decisions or symbol output being written)
     - Ignored, the job completes with its own status
   * - Encode job reading its information or encoding, codeword write not
       started
     - The information read runs to its end and is discarded, completes
       ``ABORTED``, codeword not written
   * - Encode job writing its codeword or waiting for its write response
     - Ignored, the job completes with its own status
   * - Result already reported, or record written
     - Ignored

The write is performed at edge W, and the abort reaches the job at a fixed
later edge. The job table compares the ring and slot with its
jobs at edge W + 2, so a job that has not reached the decoder or the encoder
is judged by its place at W + 2. A job in the load stage, the decoder or the
encoder is judged by its place at edge W + 4, at which the engine that holds
it receives the abort. An abort is ignored for a job whose result has
arrived at edge W + 2 or earlier, and a job whose result arrives at W + 3 or
W + 4 keeps the status of that result.

A job that changes place, or reports a result, between edges W and W + 4 can
therefore complete with either outcome. It completes ``ABORTED`` when it is
still in a place that the table aborts at the edge at which it is judged,
and with its own status otherwise: ``OK``, ``DECODE_FAIL`` or ``CRC_FAIL``
for a decode that finished, the status of an encode job whose codeword write
has started, and ``DATA_BUS_ERR`` for a job whose data transfer failed. An
aborted job completes in its dispatch order.

9.6 Completion ring halt
------------------------

A write error on a completion record sets ``STATUS.GLOBAL_ERR`` and
``IRQ_STATUS.ERR``, and no further record is written until reset. Jobs
already in flight finish their data traffic and then wait, and no new
descriptor is fetched once four jobs wait.
