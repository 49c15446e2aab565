==========================================
Bixbyite-NBLDPC Fixed-Point Algorithm
==========================================

The decoder runs the extended min-sum (EMS) algorithm of "Status of Knowledge
on Non-Binary LDPC Decoders, Part II" (section 1, Extended Min-Sum Decoding) in
a layered schedule. This document defines every arithmetic step of the decoder
exactly, so that the fixed-point model and the RTL produce the same message
entries, decisions, iteration counts and extrinsic lists. Each rounding,
saturation and tie rule is stated once, in the section that introduces the
value.

1 Fields, symbols and codes
===========================

1.1 Fields
----------

Three fields are supported. A symbol is held in the polynomial basis in the
low m bits of an 8-bit value, with bit i the coefficient of alpha^i, so field
addition is bitwise XOR. Multiplication uses the log and antilog tables of the
primitive polynomials below.

.. table:: Fields

   ========  ===  ====================================  ==========
   Field     m    Primitive polynomial                  Hex
   ========  ===  ====================================  ==========
   GF(16)    4    x^4 + x + 1                           0x13
   GF(64)    6    x^6 + x + 1                           0x43
   GF(256)   8    x^8 + x^4 + x^3 + x^2 + 1             0x11D
   ========  ===  ====================================  ==========

1.2 Codes
---------

A code is a base matrix of mb by nb blocks with circulant size Z (16, 32, 48
or 64). A nonzero block in row r and column j has a shift s (0 to Z - 1) and a
coefficient h (nonzero). Check c = r·Z + t (t = 0 to Z - 1) of block row r
contains, for every nonzero block of the row, the variable node
n = j·Z + ((t + s) mod Z) with coefficient h. A word x is a codeword when
every check satisfies the sum over its blocks of h·x[n] = 0. Symbols 0 to
K - 1, with K = (nb - mb)·Z, carry the information.

The nonzero blocks of a row are numbered in increasing column order, and block
p of a row is carried by port p of the check-node processor. The dc of a row
is its number of nonzero blocks (4 to 8). The blocks of a column are numbered
in increasing row order, and block s of a column is edge slot s of each of its
variable nodes. The dv of a column is its number of nonzero blocks (2 or 3).

2 Channel values
================

2.1 LLRs and units
------------------

A channel LLR is a 6-bit two's-complement value L = log(P(b = 0) / P(b = 1))
in units of 0.5 (natural logarithm). The input value -32 is read as -31. An
LDR uses the same unit. Lq(k) = floor(2·ln(k) + 0.5) is the constant table of
log(k) in LDR units for k = 1 to 255 (Lq(1) = 0, Lq(63) = 8, Lq(255) = 11).

2.2 Rate recovery
-----------------

Bit i of symbol n is codeword bit n·m + i. The descriptor gives one punctured
symbol range and one shortened symbol range. The shortened range lies inside
the information symbols. The LLR stream holds, in increasing codeword bit
order, one LLR for every bit of every symbol that is neither punctured nor
shortened. A punctured bit gets the LLR 0. A shortened symbol is forced (see
2.4) and has no LLR.

2.3 HARQ combining
------------------

When the job combines, each codeword bit b gets the soft value
S[b] = sat127(soft_in[b] + L[b]), where soft_in is the 8-bit signed input
buffer, L[b] is the bit's LLR (0 for punctured and shortened bits) and sat127
clamps to -127 to 127. Without the input buffer soft_in is taken as 0. The
combined buffer written to the soft output address is S for every codeword
bit. The bit value used by the decoder is B[b] = S[b] when the job combines
and B[b] = L[b] otherwise.

2.4 Channel record
------------------

For every symbol the load path forms a channel record of its hard decision d
(bit i of d is 1 exactly when B of bit i is negative), its bit magnitudes
g[i] = min(31, abs(B of bit i)) and a forced flag. A shortened symbol has the
forced flag set, d = 0 and g[i] = 31 for every bit. The channel metric of a
symbol x is the exact sum Lch[x] = sum of g[i] over the bits i where x and d
differ (0 to 248, never saturated).

3 Intrinsic list
================

The intrinsic list of a symbol holds the nm symbols with the smallest channel
metric, found by a bubble search over bit-flip sets. The bits are first
ordered by (g[i], i) ascending, which gives sorted positions 0 to m - 1. A
flip set F is a set of sorted positions. Its sum is the sum of the magnitudes
of its bits, its symbol is d with those bits inverted, and its key is

   (sum, number of positions in F, W(F)), compared lexicographically,

where W(F) is the sum of 2^t over the sorted positions t in F. The list holds
the nm flip sets with the smallest keys, in ascending key order. Entry k is
(symbol, min(31, sum)). Entry 0 is the empty set, so it is (d, 0).

A search that starts from the empty set and, on extracting F with largest
sorted position t (t = -1 for the empty set), inserts F plus position t + 1
and F with t replaced by t + 1 (each only when t + 1 < m) produces this order
exactly, because both successors have a strictly larger key than F.

4 Messages and gamma
====================

A message is a list of c entries (1 ≤ c ≤ nm) with distinct symbols, sorted by
non-decreasing LDR, whose first entry has LDR 0, and its count c. Every
variable-to-check message has c = nm. A check-to-variable message can be
shorter.

The value of a symbol x in message M is M[x], the LDR of its entry, when x is
in M, and gamma(M) otherwise, with

   gamma(M) = min(31, LDR of entry c - 1 + max(0, Lq(q - c) - offset(q, nm)))

where offset(q, nm) is the 4-bit unsigned value (0 to 15) of the offset table
for the job's field and nm. This is the tutorial's compensation
A[nm - 1] - log(q - nm) - offset in the LDR sign convention, with the offset
taken with the opposite sign and gamma never below the last kept entry. The
sweep of the fixed-point model showed that the truncated symbols lie closer to
the last kept entry than log(q - c) suggests, so the offset reduces the
distance. A message that holds all q symbols never needs
gamma. Where a formula below still adds it, gamma of such a message is 31.

An absent message has no entries and gamma 0, so it gives every symbol the
value 0.

In min-max mode (section 7.1) the gamma of a message with c < q entries is

   gamma_mm(M) = min(31, LDR of entry c - 1 + offset_mm(q, nm))

where offset_mm(q, nm) is the 4-bit unsigned value (0 to 15) of the min-max
offset table. The Lq(q - c) term is dropped, because a min-max check node
keeps the best single configuration instead of summing the missing ones. It
applies to messages of both directions, in the variable-node update and in
the decision alike. As in EMS mode, a message that holds all q symbols has
gamma 31 where a formula adds it, and an absent message has gamma 0.

4.1 Offset table
----------------

The reset values of the offset table are chosen by sweeping this algorithm in
the fixed-point model (``dv/model/offset_sweep.py``), which writes the
generated package ``bxb_offset_table_pkg`` with its rule and every sweep
point in the header. One code per field is swept (``gf16_z32_n384``, the
reference code ``ref_gf64_n384`` and ``gf256_z16_n128``) at every nm from 4
to min(32, q), with 10 iterations and early stop.

nm is swept upwards in two chains per field. Each (q, nm) starts from the
Eb/N0 and offset chosen for the nm below it, and the first nm of a chain from
fixed values given in the header. The Eb/N0 is moved in steps of 0.25 dB,
halved after a reversal, until 250 search frames at the starting offset give a
FER between 5e-3 and 2e-2. At that Eb/N0 the same 500 frames are decoded at
every offset tried, so that offsets are compared on paired frames. The
starting offset and its two neighbours are decoded first, then the neighbours
of the best offset until both are decoded. The best offset has the fewest
frame errors, then the fewest symbol errors, then the smaller value. Where its
FER lies outside 2.5e-3 to 4e-2 and it differs from the starting offset, the
search is repeated once from the best offset.

With b the frames that only the best offset fails and c the frames that only
a neighbour fails, the best is resolved from that neighbour when
c - b ≥ 2 sqrt(b + c). At FER 1e-2 and 500 frames this resolves a FER
difference of about 1.3e-2, so neighbouring offsets closer than that are not
told apart. The package header marks the neighbours that are resolved.

4.2 Min-max offset table
------------------------

The reset values of the min-max offset table are chosen by the same sweep,
codes, seeds, chains and rules as in section 4.1, run in min-max mode
(``dv/model/offset_sweep.py --min-max``). The chains start from their own
Eb/N0 and offset, because offset_mm replaces the Lq term as well as the
offset and so lies higher at small nm. The header of the generated package
gives these starting values, the rule and every sweep point of each bank, and
states where a bank comes from a sweep with fewer frames than section 4.1
gives or where a chosen value is 15, the top of the range.

The sweep points of both banks are kept in ``dv/model/offset_points.json``,
from which the generator writes the package. A sweep in one mode replaces
the points of its own bank only, so the other bank and its header lines are
written again unchanged.

5 Variable-node update
======================

5.1 Selection
-------------

The update of the edge between variable node n and check c forms the
variable-to-check message U from the intrinsic list I of n, its channel record
and the check-to-variable messages of the other edges of n. All other slots of
n are read, one for dv = 2 and two for dv = 3, and are called V1 (the slot of
the lower block row) and V2.

A union step over a message M with gamma gM and a second list with values
forms candidates for every symbol in either list and keeps the nm candidates
with the smallest (value, symbol) pairs in ascending order.

5.2 dv = 2
----------

M = V1 and gM = gamma(V1). The candidates are the symbols of M and of I, with
value u[x] = M'[x] + Lch[x], where M'[x] = M[x] for a symbol of M and gM
otherwise. There are always at least nm candidates, because I holds nm
distinct symbols.

5.3 dv = 3
----------

A merge step first forms W from V1 and V2. Its candidates are the symbols of
V1 and of V2, with value w[x] = V1'[x] + V2'[x] (0 to 62, never saturated),
where each V' takes gamma of its own message for a missing symbol. W holds
the min(nm, candidates) smallest (w[x], x) pairs with their unsaturated
values. Then M = W, gM = gamma(V1) + gamma(V2), and the step of 5.2 follows
with u[x] = M'[x] + Lch[x].

5.4 Output
----------

The nm kept candidates are sorted by (u[x], x). With u0 the smallest value,
the output entry of candidate x is (x, min(31, u[x] - u0)). U always holds nm
entries.

5.5 Absent messages and forced symbols
--------------------------------------

In the first iteration of a frame, a slot whose block row has not yet been
processed in this frame is absent (section 4). Because edge slots are numbered
in block-row order, at block row r the slots with a higher index than the
slot of r are absent in the first iteration and every other slot is present.

For a forced symbol the output U is the intrinsic list I, entry for entry, so
symbol 0 has LDR 0 and every other symbol LDR 31.

6 Permutation
=============

Every entry of U is multiplied by the block coefficient h on its way to the
check node, and every entry of a check-to-variable message, and its decision
symbol, is divided by h on the way back. The LDRs and counts are unchanged.

7 Elementary step
=================

An elementary step ECN(A, B) combines two messages A (a entries, row index
i) and B (b entries, column index j). The pair (i, j) has the sum
A.ldr[i] + B.ldr[j] (0 to 62) and the symbol A.sym[i] XOR B.sym[j].

The step takes the pairs in ascending order of (sum, i, j), at most nm + 4 of
them and at most a·b. It emits a pair as the output entry
(symbol, min(31, sum)) unless an earlier emitted entry has the same symbol,
and it ends after nm emitted entries. The output therefore has between 1 and
nm entries, is sorted, and starts at LDR 0 because both inputs do.

A bubble frontier holding the minimal unextracted pairs produces this order
exactly with at most 9 bubbles for up to 36 extractions.

7.1 Min-max mode
----------------

A decode job selects EMS or min-max check nodes with ``flags.MIN_MAX`` of its
descriptor. In min-max mode every elementary step of the job gives the pair
(i, j) the value

   max(A.ldr[i], B.ldr[j])          (0 to 31)

in place of the sum, and everything else in this section stands as written
with "value" for "sum": the pairs are taken in ascending order of
(value, i, j), at most nm + 4 of them, duplicates are dropped, and an output
entry is (symbol, value). The value is non-decreasing along every row and
column of the pair matrix, as the sum is, so the same frontier produces this
order, and a pair outside (i + 1)(j + 1) ≤ nm + 4 is never taken. Ties are
far more frequent than in EMS. The pairs at or below a value form a rectangle
of the matrix, so the pairs tied at one value are that rectangle less the
rectangle below the value, and the (i, j) order takes them row by row, top to
bottom. The first output entry is (A.sym[0] XOR B.sym[0], 0), so a min-max
message keeps every invariant of section 4.

The check-node update (section 8), the variable-node update (section 5), the
decision (section 9) and the schedule are the same in both modes, with
gamma_mm in place of gamma in min-max mode. A floating-point min-max decoder
in the model (``dv/model/bxbmodel``) applies the same rules without rounding
or saturation, with the float offset_mm added to the last LDR.

8 Check-node update
===================

The check node of a row with dc ports receives the permuted messages U_1 to
U_dc in port order (port p carries U_{p+1}). It forms

   F_1 = U_1,          F_k = ECN(F_{k-1}, U_k)   for k = 2 to dc - 1
   B_dc = U_dc,        B_k = ECN(B_{k+1}, U_k)   for k = dc - 1 down to 2
   V_1 = B_2,          V_dc = F_{dc-1}
   V_k = ECN(F_{k-1}, B_{k+1})                   for k = 2 to dc - 1

which is 3·(dc - 2) elementary steps. The first argument of ECN is always A.
V_k, divided by h of port k - 1, is the new check-to-variable message of that
edge, with its count.

9 Decision rule
===============

Beside each port, the decision compares U_k and V_k in the permuted domain.
For every symbol y in either message the total is T[y] = U_k'[y] + V_k'[y],
where each primed value takes gamma of its own message for a missing symbol.
The decision is the symbol y with the smallest (T[y], y), divided by h. For a
forced symbol this gives 0, because U_k holds symbol 0 at LDR 0 and every
other symbol at 31, and 0 is the smallest symbol in a tie.

10 Schedule
===========

10.1 Order
----------

An iteration processes block rows 0 to mb - 1 in order. Within block row r,
group g (0 to Z/16 - 1) covers checks t = 16·g to 16·g + 15, and lane k takes
t = 16·g + k. A build with fewer lanes uses groups of its lane count, with the
same results. A group reads the messages of all its nodes, updates all its
checks and writes all its results before the next group reads. Because groups
of one row touch distinct nodes, and the RTL holds a later group that touches
a node with a write in flight, the results are those of this sequential order.

10.2 Decisions and syndrome
---------------------------

Each check writes the decision of its port's node, so every node is decided
once per block row that contains it. The stored decision of a node is the last
one written in this frame, and 0 before the first. The syndrome of check c is
the sum over its blocks of h·(stored decision of n).

10.3 Stopping
-------------

After each iteration the syndromes of the stored decisions are evaluated. The
decoder stops after iteration t (counting from 1) when every syndrome is zero
and early stop is enabled, and reports success with t iterations. Otherwise it
stops after the iteration limit, reports the limit as its iteration count, and
reports success exactly when every syndrome is zero. The decisions reported
are the stored decisions at the stop, so they pass every check exactly when
success is reported.

10.4 Extrinsic symbol lists
---------------------------

A decode job with ``flags.SYM_OUT`` also returns the extrinsic list E(n) of
every symbol n. It is formed once the decoder has stopped (section 10.3),
from the check-to-variable messages stored at that point, and uses neither
the intrinsic list nor the channel metric. S_0 to S_{dv-1} are the stored
messages of the edge slots of n (section 1.2), each with its count. Every
slot has been written by the stop, so no message is absent here.

A merge of two messages A and B has a candidate for every symbol in A or in
B, with the value w[x] = A'[x] + B'[x], where each primed value takes the
gamma of its own message for a missing symbol. The merge keeps the
c = min(nm, candidates) smallest (w[x], x) pairs in ascending order. With w0
the smallest value, entry k of the result is (x, min(31, w[x] - w0)). The
result is a message of count c, and its gamma is given by its count and its
last LDR under the rule of the job's mode (section 4), so it is 31 when
c = q. The values are added in both modes, and only the gamma depends on the
mode.

For dv = 2, E(n) = merge(S_0, S_1). For dv = 3, the inner result
E_1 = merge(S_0, S_1) is renormalized, saturated and truncated as above and
then taken as a message with its own count and gamma, and
E(n) = merge(E_1, S_2). This differs from the merge of section 5.3, which
keeps unsaturated values and adds the two gammas.

Forced and punctured symbols follow the same rule. The count of E(n) is
below nm only when its messages hold fewer than nm distinct symbols between
them. The Bixbyite-NBLDPC Interface gives the record in which each list is
written.

11 Information bytes and CRC
============================

Information bit i·m + k is bit k of decided symbol i, for i = 0 to K - 1. The
bits are packed into K·m/8 bytes with bit b in bit (b mod 8) of byte b/8.
When the job checks the CRC, the CRC-32 with the Ethernet polynomial (reflected,
initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) of every information byte but
the last four must equal the last four bytes read as a little-endian 32-bit
value. A mismatch sets the CRC-failure flag and changes nothing else.

12 Channel model for tests
==========================

Test frames use BPSK (bit 0 sent as +1, bit 1 as -1) over AWGN with noise
variance sigma^2 = 1/(2·R·Eb/N0), where R is the number of information bits
K·m divided by the number of transmitted bits. The natural LLR 2y/sigma^2
is divided by the unit 0.5, rounded half away from zero and clamped to -31 to
31. Every frame set is named by its seed.
