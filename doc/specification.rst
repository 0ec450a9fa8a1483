Decoding and recovery specification
===================================

This page fixes the arithmetic and the rules that the block follows between
its ports: the code, the payload layout, the CRCs, the pages of TLC and QLC
cells, the quantization of soft reads, the decoder's messages at every
iteration, the recovery ladder and the estimator. The ports and registers
are specified in *Interface specification*.

The code
--------

The block decodes one quasi-cyclic LDPC code with lifting size Z = 256 and a
base matrix of 13 rows (layers) by 145 columns. Columns 0 to 131 carry
information and have weight 4. Column 132 has weight 3, at layers 0, 6 and 12
with shifts *a*, 0 and *a*. Columns 133 to 144 form the dual diagonal, column
132 + *j* sitting at layers *j* − 1 and *j* with shift 0. The four layers of
an information column are *r*, *r* + 3, *r* + 6 and *r* + 9 modulo 13 for
some *r*, so they are at least three layers apart cyclically. There are 555
circulants, nine layers hold 43 and four hold 42, and the Tanner graph has no
4-cycle. The shifts are listed in *Code table*, which a seeded script
generates and checks.

A circulant of shift *s* connects check lane *r* of its layer to bit
(*r* + *s*) mod 256 of its column. Codeword bit *n* sits in column *n* / 256,
lane *n* mod 256. A column is in the alignment of shift *s* when lane *r*
holds bit (*r* + *s*) mod 256. Rotating a vector by *d* moves lane
(*r* + *d*) mod 256 to lane *r*, so a column moves from the alignment of
*s1* to that of *s2* by a rotation of (*s2* − *s1*) mod 256.

The code is systematic. Bits 0 to 33,791 (columns 0 to 131) are the payload
and bits 33,792 to 37,119 the parity. The parity follows from the sum of all
13 layers, which leaves column 132 alone, and then from the dual diagonal,
one column after another.

A second code is defined for 2 KiB codewords. It keeps the base matrix above,
with the same support, layer weights and schedule order, and lifts it by
Z = 128 with shifts of its own from 0 to 127. Column 132 has shifts *a*, 0
and *a* with an *a* of its own, the dual diagonal has shift 0, and the
Tanner graph has no 4-cycle. The rate is again 132/145. A codeword is 18,560
bits, half the length of the first code's, so a page holds eight of them.
Bits 0 to 16,895 (columns 0 to 131) are the payload and bits 16,896 to 18,559
the parity. Every rule of this section holds for it with 128 in place of 256.
Its shifts are listed under *2 KiB code* in *Code table*, which the same
script generates with a seed of its own.

Payload layout
--------------

The payload is 4,224 bytes. Byte *k* is made of bits 8 *k* to 8 *k* + 7, bit
8 *k* being the least significant. A 256-bit hard-decision word *w* holds
bytes 32 *w* to 32 *w* + 31, byte *k* in bits 8 (*k* mod 32) + 7 to
8 (*k* mod 32).

============  =======================================================
Bytes         Content
============  =======================================================
0 to 4095     user data
4096, 4097    guard, most significant byte first
4098, 4099    application tag, most significant byte first
4100 to 4103  reference tag, most significant byte first
4104 to 4219  controller metadata
4220 to 4223  CRC-32C of bytes 0 to 4219, least significant byte first
============  =======================================================

The payload of a 2 KiB codeword is 2,112 bytes (16,896 bits), with the same
bit and byte order. Each 256-bit hard-decision word holds one column in lanes
0 to 127, 16 bytes a word: word *w* holds bytes 16 *w* to 16 *w* + 15, byte
*k* in bits 8 (*k* mod 16) + 7 to 8 (*k* mod 16). Bits 255 to 128 of the word
are not part of the payload.

============  =======================================================
Bytes         Content
============  =======================================================
0 to 2047     user data
2048, 2049    guard, most significant byte first
2050, 2051    application tag, most significant byte first
2052 to 2055  reference tag, most significant byte first
2056 to 2107  controller metadata
2108 to 2111  CRC-32C of bytes 0 to 2107, least significant byte first
============  =======================================================

CRC definitions
---------------

CRC-32C is the Castagnoli CRC with polynomial 0x1EDC6F41, processed least
significant bit first (reflected polynomial 0x82F63B78), initial value
0xFFFFFFFF and final XOR 0xFFFFFFFF. Its check value over the ASCII string
``123456789`` is 0xE3069283. It is used for the payload CRC, the channel's
transfer CRC and every stored word inside the block. A stored word of *W*
bits is treated as *W* / 8 bytes, byte *k* being bits 8 *k* + 7 to 8 *k*.

The guard is CRC-16/T10-DIF of bytes 0 to 4095: polynomial 0x8BB7, most
significant bit first, initial value 0 and no final XOR. Its check value over
``123456789`` is 0xD0DB. In a 2 KiB payload the guard covers the 2,048 user
bytes, bytes 0 to 2047.

The checker compares the reference tag with bits 31:0 of the job's LBA, and
the application tag with the job's expected tag under its mask (bits that are
0 in the mask are not compared).

Cells and pages
---------------

A TLC die stores three bits a cell and a QLC die four, each bit in a page of
its own. A cell is programmed to one of 8 (TLC) or 16 (QLC)
threshold-voltage states, numbered upward from the erased state 0, and state
boundary *b* lies between states *b* − 1 and *b*. A page is read by sensing
at each of its read thresholds, which sit at some of the state boundaries.
Read threshold *k* of a page is its *k*-th threshold counted upward from 0.
The word level is kept for sense levels (see *Soft bins*).

Each die has a cell type, and a job's cell type and page type make its page
kind, which selects its retry entries and LLR tables.

====  =====  =========  =========================================
Kind  Cell   Page type  State boundaries of read thresholds 0 to 3
====  =====  =========  =========================================
0     TLC    0 lower    4
1     TLC    1 middle   2, 6
2     TLC    2 upper    1, 3, 5, 7
3     QLC    0 lower    1, 4, 6, 11
4     QLC    1 middle   3, 7, 9, 13
5     QLC    2 upper    5, 10, 12, 15
6     QLC    3 top      2, 8, 14
====  =====  =========  =========================================

The bits of the pages follow from the thresholds, because a page's bit is 1
in the erased state and changes at each of its thresholds going up. Both
codes are Gray codes, in which adjacent states differ in one page, the
erased state reads 1 on every page and every page bit is 1 in exactly half
the states.

=====  =======  =======  =======  =======  =======  =======  =======
State  TLC L    TLC M    TLC U    QLC L    QLC M    QLC U    QLC T
=====  =======  =======  =======  =======  =======  =======  =======
0      1        1        1        1        1        1        1
1      1        1        0        0        1        1        1
2      1        0        0        0        1        1        0
3      1        0        1        0        0        1        0
4      0        0        1        1        0        1        0
5      0        0        0        1        0        0        0
6      0        1        0        0        0        0        0
7      0        1        1        0        1        0        0
8                                 0        1        0        1
9                                 0        0        0        1
10                                0        0        1        1
11                                1        0        1        1
12                                1        0        0        1
13                                1        1        0        1
14                                1        1        0        0
15                                1        1        1        0
=====  =======  =======  =======  =======  =======  =======  =======

A page's bit therefore changes from 1 to 0 going up across read thresholds 0
and 2, and from 0 to 1 across thresholds 1 and 3. Raising threshold 0 or 2
turns cells into ones, and raising threshold 1 or 3 turns cells into zeros.
Every read carries one offset for each read threshold of the page, and the
channel controller moves each threshold by its own offset.

Soft bins
---------

A read of sense count *c* returns *c* planes, at sense levels 0 to *c* − 1.
Plane 0 is the hard bit of each cell, 1 meaning that the cell was read as a
1. Planes 1, 2 and 3 are the soft bits s1, s2 and s3. A soft bit is 1 when
the cell lies outside the read window of its level around every read
threshold of the page, each at its own offset, so a soft bit of 1 marks a
reliable cell. Each sense count has
windows of its own, widening with the level: reads of sense counts 2 and 3
use δ1 for level 1 and δ2 > δ1 for level 2, and a read of sense count 4 has
three windows δ′1 < δ′2 < δ′3 of its own, chosen together from the channel
(see *Accuracy reference*). A three-level read senses each threshold at five
levels and a four-level read at seven. The NAND model of the testbench
implements this rule, with windows of its own in read-offset steps.

The bin of a cell is the 4-bit value {s3, s2, s1, h}, bin *b* = h + 2 s1 +
4 s2 + 8 s3, with 0 for the planes that the round does not have, so the bins
of reads of sense counts 1 to 3 lie below 8. The mapper turns bin *b* into
the LLR of entry *b* of the table of the job's die, page kind and sense
count. Tables of sense counts 1 to 3 have 8 entries and the table of sense
count 4 has 16, because noisy sensing can give any of the 16 codes.

LLR convention and quantization
-------------------------------

An LLR is a signed value whose sign is the hard decision: zero and above
means bit 0, below zero means bit 1. One unit of an LLR, message or posterior
is *u* = 0.625 in natural-log units, the unit chosen by the accuracy study (see
*Accuracy reference*). Channel LLRs and check-to-variable messages are 5-bit
(−15 to +15), so they reach ±9.375 nat, and posteriors are 8-bit (−127 to
+127). Every addition saturates to its range, and −16 and −128 are never
produced.

Layered decoding
----------------

The decoder processes layers 0 to 12 in order, and each layer reads all of
its columns before it writes them. The edges of a layer are taken in schedule
order, as *Code table* defines it under *Conventions*: the parity column that
the layer shares with the next layer first, the one it shares with the
previous layer last, and the other columns between them in ascending order.
In offset min-sum mode this order changes no value, but the corrected mode
combines the edges in exactly this order. For each lane *r* of layer *l* and
each edge *e* of the layer, in schedule order:

1. The old check-to-variable message c(e) comes from the layer's stored
   state. In the first iteration of a decode every old message is 0.
2. The variable-to-check message is v(e) = P(e) − c(e), where P(e) is the
   posterior of the edge's column in the layer's alignment. In the first
   iteration, a column's first layer reads the channel LLR as its posterior.
   \|v(e)\| never exceeds 60.
3. The magnitude is m(e) = min(\|v(e)\|, 15) and the sign bit s(e) is 1 when
   v(e) < 0. The parity is the XOR of s(e) over the layer.
4. min1 is the smallest magnitude and *idx* the first edge, in schedule
   order, that holds it. min2 is the smallest magnitude of the other edges
   and can equal min1.
5. In offset min-sum mode the new magnitude is max(min2 − β, 0) for *idx*
   and max(min1 − β, 0) for every other edge.
6. In the corrected mode the lane keeps two running magnitudes, *T* and
   *U*, in fine units of 2\ :sup:`−F` message units, with F = 2 fine bits.
   Let a(e) = 2\ :sup:`F` min(\|v(e)\|, 31). At the layer's first edge
   *T* = a(e) and *U* is empty. At every later edge, with min1 the smallest
   magnitude of the edges before it:

   - *T* becomes *T* ⊞ a(e);
   - *U* becomes the old *T* when m(e) < min1, a(e) when *U* is empty, and
     *U* ⊞ a(e) otherwise.

   *T* therefore combines every edge of the layer, and *U* every edge except
   *idx*. The sums take \|v(e)\| up to 31 rather than m(e), so that a check
   whose other edges are all confident can return 15 (see *Accuracy study*).
   The operation is x ⊞ y = max(min(x, y) + J(x + y) − J(\|x − y\|), 0).
   With R(z) = ⌊(z + 2\ :sup:`F−1`) / 2\ :sup:`F`\ ⌋, the new magnitude is
   min(max(R(U) − βc, 0), 15) for *idx* and min(max(R(T) − βc, 0), 15) for
   every other edge.
7. The new message c'(e) has that magnitude and is negative when the parity
   XOR s(e) is 1.
8. The new posterior is P'(e) = v(e) + c'(e), and its hard decision is 1
   when P'(e) < 0.

J(*x*) is the Jacobian correction ln(1 + exp(−*x*)) in fine units, rounded
to the nearest integer with halves rounded up:

    J(*x*) = round(2\ :sup:`F` / *u* · ln(1 + exp(−*x* *u* / 2\ :sup:`F`)))

for *x* from 0 to 62 · 2\ :sup:`F`. With *u* = 0.625 and F = 2 that gives 4,
4, 4, 3, 3, 2, 2, 2 and 2 for *x* = 0 to 8, 1 for *x* = 9 to 16 and 0 from
17 on. Because J never increases, x ⊞ y never exceeds
min(x, y), so *T* and *U* stay between 0 and 31 · 2\ :sup:`F` (7 bits).
Empty is a state of its own, held in a flag, and not a value of *U*. Note
that the rounding of J makes ⊞ depend on the order of its operands over a
layer, and that R(T) is not always below R(U).

β and βc come from the ``OFFSETS`` register and the mode from ``CTRL``,
sampled when the decode starts. *T*, *U*, min1, min2, *idx* and the parity
are held per lane, and each edge updates them in one cycle, so the corrected
mode keeps one circulant a cycle. The stored compressed state is unchanged:
two magnitudes, *idx* and the message signs.

The layer syndrome is the XOR, lane by lane, of the new hard decisions of the
layer's columns, and its weight is the number of lanes that are 1. A layer
flips a bit when a new hard decision differs from the sign of the posterior
that the layer read.

Stop rule and the check pass
----------------------------

Decoding stops right after a layer whose syndrome weight is zero and which
flipped no bit, when the 12 layers processed before it in the same decode
did the same. The 13 layers can span two iterations. The result is then
converged, with the iteration count of the stopping layer's iteration
(counting from 1) and a syndrome weight of 0.

When the iteration cap *N* (1 to 32) ends without a stop, one check pass
follows. It reads every circulant's stored posterior without writing
anything, rotates each column from the alignment of its last layer, and
computes the 13 layer syndromes from the stored hard decisions. The decode is
converged when all 13 are zero. The iteration count is *N* and the syndrome
weight is the sum of the check pass's 13 layer syndrome weights.

The hard decisions of columns 0 to 131 are written, in natural bit order,
into the core's hard-decision bank at every layer's write phase. Nothing is
written after the stopping layer or in the check pass, so the bank holds
exactly the codeword that satisfied every check.

Iteration time
--------------

One iteration processes one circulant a cycle and must take at most 640
cycles on this code, including the boundary cycles between layers and the
stalls of columns shared by adjacent layers. The schedule puts a parity
column shared with the next layer first in its layer and one shared with the
previous layer last, so a layer's last read and the first write of that
column are far apart.

Accuracy reference
------------------

The accuracy figures are measured on a binary-input channel with Gaussian
noise. A bit of 0 is sent as *x* = +1 and a bit of 1 as *x* = −1, the cell
reads *y* = *x* + *n* with *n* Gaussian of deviation σ, and the hard bit is 1
when *y* < 0. The raw bit error rate is the error rate of that hard bit,
Q(1/σ). A soft bit is 1 when the magnitude of *y* exceeds the window of its
level, in units of the signal amplitude, and the bin is formed as in *Soft
bins*. A 3-level read uses the windows δ1 = 0.22 and δ2 = 0.53. A 4-level read
has three windows of its own, δ'1 = 0.16, δ'2 = 0.35 and δ'3 = 0.64, and its
bin is h + 2 s1 + 4 s2 + 8 s3.

The windows come from the channel alone. At the noise level where the mutual
information of the best 3-level read equals the code rate 132/145 (raw bit
error rate 0.0218), δ1 and δ2 maximize that mutual information on a grid of
0.005, and δ'1 to δ'3 are chosen together on the same grid to maximize the
mutual information of the 4-level read. All five are rounded to 0.01. The
4-level read then carries 0.9130 bit per cell against 0.9103 for the 3-level
read (``make ber-reference``).

The reference raw bit error rate is 0.0156 (``make ber-reference``). At that
rate a floating-point layered sum-product decoder, at 32 iterations with
syndrome stop, corrects all 500 codewords of random payload drawn from seed 1
when every 3-level bin is given its exact LLR, ln(P(bin | 0) / P(bin | 1))
for the Gaussian at that σ. At 0.0157 it no longer does. The rate was found
by bisection on a grid of 0.0001 from 0.0001 to 0.0300. It replaces the
earlier reference of 0.0055, found with hard input on a binary symmetric
channel, which is no longer a target. The 4-level read leaves it unchanged.

The 2 KiB code has a reference raw bit error rate of its own, 0.0141
(``make ber-reference``). It was found by the same rule, on the same grid and
with the same decoder, on 500 codewords of random payload drawn from seed 6,
and at 0.0142 they are no longer all corrected. The read windows are those
above, because they follow from the channel and the code rate, which the two
codes share. Seed 6 serves no other measurement.

The decoder core is measured with fixed tables that follow from the channel
at the reference rate. The exact bin LLRs at that rate are converted to units
of *u* = 0.625 nat, rounded to the nearest integer with halves away from zero
and clamped to ±15. Only the unit was chosen from decoder results, on training
codewords (see *Accuracy study*). A bin that a read cannot produce takes the
entry of the outermost cell on its side, that is of the same h with every
soft bit of the read set. In a 3-level read these are the bins with s2 = 1
and s1 = 0, in a 2-level read the bins with s2 = 1, and in a 4-level read
every bin whose soft bits are not 000, 001, 011 or 111 as {s3 s2 s1}. The
hard table holds the hard LLR for every bin, and hard input uses it. The four
tables are also the reset defaults of the LLR tables.

=============  ====  ====  ====  ====  ====  ====  ====  ====
Bin {s2 s1 h}  000   001   010   011   100   101   110   111
=============  ====  ====  ====  ====  ====  ====  ====  ====
3-level        2     −2    5     −5    12    −12   12    −12
2-level        2     −2    9     −9    9     −9    9     −9
Hard           7     −7    7     −7    7     −7    7     −7
=============  ====  ====  ====  ====  ====  ====  ====  ====

The 4-level table has 16 entries. Entry *b* + 1 is the negative of entry *b*
for every even *b*, so only the entries with h = 0 are listed.

=================  ====  ====  ====  ====  ====  ====  ====  ====
Bin {s3 s2 s1 h}   0000  0010  0100  0110  1000  1010  1100  1110
=================  ====  ====  ====  ====  ====  ====  ====  ====
4-level            1     4     13    7     13    13    13    13
=================  ====  ====  ====  ====  ====  ====  ====  ====

The exact LLRs of the four cells of a 4-level read at the reference rate are
0.73, 2.34, 4.45 and 8.25 nat. At 0.625 nat no entry is clamped, where at
0.5 nat the outermost cell would be.

The targets apply to the first 500 codewords of seed 1, at an iteration cap of
32 and with β = 1 and βc = 0, the ``OFFSETS`` reset value. A codeword is
corrected when its decode converges and its hard decisions equal the codeword
sent. The accuracy figures are shares of codewords corrected at the reference
rate, each with 3-level and with 4-level input. The soft gain of an input is
the largest rate of the grid at which at least 95% of the codewords are
corrected with that input in offset min-sum mode, divided by the same rate
with hard input. Every input uses its table above at every rate.

==============================  ===================================================
Figure                          Target
==============================  ===================================================
Corrected, offset min-sum       at least 98% with each soft input
Corrected, corrected mode       at least 98% with each soft input, and no fewer
                                than offset min-sum with the same input
4-level against 3-level input   corrected mode corrects no fewer with 4-level input
Soft gain, 3-level input        at least 1.4
Soft gain, 4-level input        no lower than with 3-level input
==============================  ===================================================

The corrected mode must also be free of an error floor below the reference
rate. ``make accuracy-floor`` decodes the first 1,000 codewords of seed 5 at
0.0120 and at 0.0100 with 3-level and 4-level input in both modes, and fails
unless the corrected mode corrects every one of them. Offset min-sum is
reported there without a target. Seed 5 serves no other measurement.

The floating-point yardstick is ``dv/models/ldpc_numpy.py``. ``make
accuracy`` and ``make soft-gain`` measure the decoder core against these
targets, and ``make accuracy-quick`` checks the 98% target on the first 50
codewords only.

The fixed-point model ``dv/models/ldpc_fixed.py`` decodes exactly as *Layered
decoding* and *Stop rule and the check pass* specify, on many codewords at
once. ``make accuracy-crosscheck`` runs the decoder core and the model on the
first 50 codewords of seed 4, with 3-level input at 0.0156 and 0.0140, with
4-level input at 0.0156 and with hard input at 0.0040, in both modes. It
requires every codeword's converged flag, iteration count, syndrome weight
and correction to agree. Seed 4 serves neither the targets nor the study.

Accuracy study
~~~~~~~~~~~~~~

The unit *u*, the fine bits F of the corrected mode, the rounding of J, β and
βc were chosen by decoding candidates with the fixed-point model on training
codewords of seeds 2 and 3 only, with 3-level and 4-level input judged
together. The codewords of seed 1, which the targets are measured on, were
not decoded by the study. Every candidate used the 3-level and 4-level tables
of its own unit at the reference rate and an iteration cap of 32. An earlier
study, with 3-level input only, had chosen *u* = 0.5 nat and F = 2.

Before the study, the error floor of the earlier choice was traced. At 0.0120
it failed 5 of 1,000 training codewords, each with two wrong bits in adjacent
parity columns of the dual diagonal, where a column has two checks. With the
running sums fed magnitudes clamped at 15, a check whose 42 other edges were
all confident returned only 10 and the check shared with the wrong neighbour
returned 2, so a wrong channel LLR of +15 stayed ahead (15 − 10 − 2 = 3). The
running sums now take \|v(e)\| up to 31, so such a check returns 15, and βc
is taken off before the clamp at 15 (see *Layered decoding*). The same
decodes then correct all 1,000 codewords.

The candidates were every *u* of 0.5, 0.625 and 0.75 nat, with β of 1 or 2
in offset min-sum mode, and with F from 0 to 2, βc of 0 or 1 and J rounded
to the nearest integer or, for F of 1 or 2, down in the corrected mode, 36 in
all. The earlier study had left the units 0.25, 0.375 and 1.0, β of 0 and 3
and βc above 1 well behind, so they were not tried again. The rule below was
fixed before the first candidate was decoded.

1. Every candidate is decoded at the reference rate in rounds of 10, 20 and
   20 codewords of each training seed. After every round a candidate is
   dropped when its failures, over both inputs, exceed twice the fewest plus
   four.
2. Of the candidates that last every round, on 50 codewords of each seed, the
   one of each unit and mode that corrects the most codewords over both
   inputs is taken. A tie goes to fewer fine bits, then to nearest rounding,
   then to the smaller offset.
3. A corrected-mode candidate is rejected, and the next one of its unit is
   taken, unless it corrects every one of the first 500 codewords of each
   training seed at 0.0120 and at 0.0100 with each input.
4. The unit is the one whose weaker mode corrects more, then the one with the
   larger sum of both modes.

Ten candidates lasted every round. Each row gives the codewords corrected of
100 with 3-level and with 4-level input (``make accuracy-study``).

=====  ========================================  =========  =========
*u*    Candidate                                 3-level    4-level
=====  ========================================  =========  =========
0.5    corrected, F = 0, βc = 0                  96         100
0.5    corrected, F = 1, βc = 0                  97         100
0.5    corrected, F = 1, βc = 1, J rounded down  98         100
0.5    corrected, F = 2, βc = 0                  98         100
0.5    corrected, F = 2, βc = 0, J rounded down  96         100
0.625  offset min-sum, β = 1                     93         99
0.625  corrected, F = 0, βc = 0                  93         99
0.625  corrected, F = 1, βc = 0                  94         99
0.625  corrected, F = 2, βc = 0                  97         100
0.75   corrected, F = 2, βc = 0                  96         100
=====  ========================================  =========  =========

Only *u* = 0.625 kept an offset min-sum candidate, so it is the unit. Its
corrected candidate with F = 2 and βc = 0 corrected all 1,000 training
codewords at 0.0120 and at 0.0100 with both inputs, and the floor check was
needed for no other. The choice is *u* = 0.625 nat, F = 2, J rounded to the
nearest, β = 1 and βc = 0, and β and βc are the ``OFFSETS`` reset value.
Note that these counts rest on 100 codewords, so a difference of one or two
between corrected candidates carries little weight.

With F = 2 a fine unit is 0.15625 nat, and J(*x*) is 4, 4, 4, 3, 3, 2, 2, 2
and 2 for *x* = 0 to 8, 1 for *x* = 9 to 16 and 0 from 17 to 248. The refit's
scale constant round(256 ln 2 / *u*) is 284.

``make accuracy-study`` reruns the comparison of the ten candidates above
and the floor check. ``make accuracy-study STUDY_SWEEP=yes`` reruns the
pruning of every candidate first, which took 14 minutes with two processes
(``JOBS=2``) on a shared machine. The study is not run again after a measurement on
seed 1, and its candidates, counts and rule stay as written here.

Neighbor gain
~~~~~~~~~~~~~

Wordline *n* + 1 is programmed after wordline *n*, and its cells couple into
the cells of wordline *n* on the same bit lines. The coupling coefficient is
0.05. A cell's read voltage rises by 0.05 times its neighbor's programmed rise
above the erased mean, which on the TLC state spacing of 80 read-offset steps
is 4 steps for each state of the neighbor. One hard sense of the neighbor at
state boundary 4 sorts the cells into two classes, neighbor low (1) for
neighbor states 0 to 3 and neighbor high (0) for states 4 to 7. A neighbor
table gives each class its own LLR for each bin.

The coupled channel adds this rise to the channel of *Accuracy reference*.
Each cell holds bit 0 at *x* = +1 or bit 1 at *x* = −1 with equal chance,
which are states 4 and 3 beside the threshold of a TLC lower page. The state
*j* of its neighbor is uniform over 0 to 7, independent of the cell, and the
cell reads *y* = *x* + 0.1 *j* + *n*, because two states are 2 units apart in
this channel. The class is taken from *j* itself, so the neighbor sense makes
no errors.

The read point *t* is the offset that gives the lowest hard error rate of the
mixture over both bits and all eight neighbor states. It is chosen from the
offsets 0 to 0.7 in steps of 0.005, with the error rate of each evaluated in
closed form and the lowest offset taken on a tie. By symmetry it is the mean
rise, 0.35, at every noise level. The hard bit is 1 when *y* < *t*, and the
soft bits s1 and s2 are 1 when \|*y* − *t*\| exceeds δ1 = 0.22 and δ2 = 0.53,
as in every 3-level read. The raw bit error rate of a point is the mixture's
hard error rate at *t*, and the noise deviation σ of a point is found from
its rate by bisection.

Two tables are compared at every point, each computed exactly at that point's
σ and *t*:

- The plain table holds the exact LLR of each bin over the whole mixture,
  ln(P(bin | 0) / P(bin | 1)) with all eight neighbor states of equal weight.
- The neighbor table holds 16 entries. A cell of class *c* and parity *q*
  takes entry 8 (*c* XOR *q*) + bin, the class bit on top of the bin, as the
  mapper will index it. A page with one read threshold has a parity plane of
  ones, so on a TLC lower page neighbor-low cells take entries 0 to 7 and
  neighbor-high cells entries 8 to 15. Each entry is the exact LLR of its
  class and bin over the four neighbor states of the class.

Both are converted to units of 0.625 nat, rounded with halves away from zero
and clamped to ±15, as in *Accuracy reference*. A bin that a 3-level read
cannot produce takes the entry of the same class and h with both soft bits
set. The testbench maps the neighbor table by the entry above and gives the
plain table for both values of the class bit.

``make neighbor-gain`` decodes the first 500 codewords of seed 1 on the
decoder core in offset min-sum mode, with β = 1 and an iteration cap of 32.
Each codeword keeps the payload and Gaussian noise of the accuracy reference
and draws its neighbor states from a stream of its own, so no other figure
changes. For each table, the largest rate with at least 95% of the codewords
corrected is found by bisection on the grid of *Accuracy reference*, as for
the soft gain. A table that misses 95% at 0.0001 or reaches it at 0.0300
leaves its rate unknown and fails the run. The neighbor gain is the neighbor
table's rate divided by the plain table's.

==============================  ===================================================
Figure                          Target
==============================  ===================================================
Neighbor gain, 3-level input    at least 1.2
==============================  ===================================================

The reset values of the neighbor tables of a TLC lower page are the exact
tables at the noise of the reference rate 0.0156 on the channel without
coupling (σ = 0.4641), with coupling 0.05. The coupled channel there has its
best offset at 0.35 and a raw bit error rate of 0.0264. The rows below were
generated by the coupled channel model (``dv/models/coupled_channel.py
--reference-tables``), which ``make neighbor-gain`` prints before it decodes.
The plain row is given for comparison and is no reset value.
These values are the reset values of every neighbor table of sense count 3,
whatever its page kind.

=========================  ====  ====  ====  ====  ====  ====  ====  ====
Bin {s2 s1 h}              000   001   010   011   100   101   110   111
=========================  ====  ====  ====  ====  ====  ====  ====  ====
Neighbor low, 0 to 7       4     1     8     −2    14    −9    14    −9
Neighbor high, 8 to 15     −1    −4    2     −8    9     −14   9     −14
Plain                      1     −1    4     −4    10    −10   10    −10
=========================  ====  ====  ====  ====  ====  ====  ====  ====

A 4-level read at the same point, with the windows of *Accuracy reference*,
gives the 32 entries below (``coupled_channel.py --reference-tables``).
They are the reset values of every neighbor table of sense count 4. A bin
that a 4-level read cannot produce takes the entry of the same class and h
with every soft bit set.

=======================  ====  ====  ====  ====  ====  ====  ====  ====
Bin {s3 s2 s1 h}         0000  0001  0010  0011  0100  0101  0110  0111
=======================  ====  ====  ====  ====  ====  ====  ====  ====
Neighbor low, 0 to 7     4     2     6     −1    15    −10   9     −4
Neighbor high, 16 to 23  −2    −4    1     −6    10    −15   4     −9
=======================  ====  ====  ====  ====  ====  ====  ====  ====

Entries 8 to 15, the bins with s3 = 1, hold 15 and −10 alternately, and
entries 24 to 31 hold 10 and −15 alternately.

Recovery ladder
---------------

Every job on its own die follows the same ladder:

1. A hard read at entry 0 of the job's page kind with hard decode, then hard
   retries at entries chosen by the estimator, up to ``RETRY_CTRL`` retries.
2. When ``CTRL`` bit 1 is set, a two-level soft read, then a three-level
   soft read and, when the job's deepest soft read is four-level, a
   four-level soft read, all with the best entry so far, each with soft
   decode. The step ends at the first soft read that succeeds.
3. When the job may run it, one neighbor read (see *Neighbor read*) after
   a step 2 that ran and did not succeed.
4. Stripe rebuild, when the job and ``CTRL`` bit 2 enable it.
5. Escalation with reason 1 (ladder used up) or 4 (rebuild failed).

``CTRL`` bit 1 is sampled when a job leaves step 1, and bit 2 when it goes
on to step 4 from the last of steps 1 to 3 that it ran. A step that is
disabled is passed over. The retry count of ``RETRY_CTRL`` is
read each time a hard round ends without data, where the job either makes
another hard retry or leaves step 1, so a write changes the hard step of a
job already in it from its next such round on (see *Interface
specification, Contention and ordering*). ``CTRL`` bit 3 sets the deepest
soft read, three-level (0, the reset value) or four-level (1). It is sampled when
the job is accepted and holds for the whole job, its rebuild member reads
included, so a write of the bit changes only the jobs accepted after it.
With the bit at 0 the ladder is exactly that of a block without four-level
reads.

A job may run step 3 when ``CTRL`` bit 4 was set when it was accepted and
its row is not the last of its block by the ``BLOCK_ROWS`` value sampled at
the same time, because the neighbor of the last row lies in another block
that may be erased or written later. Whether it may is fixed at acceptance.
It runs step 3 only when step 2 ran, that is when ``CTRL`` bit 1 was set as
it left step 1, and ended with no soft read succeeding. With ``CTRL`` bit 4
at 0 the ladder is exactly that of a block without the neighbor read.

The job's cell type is sampled in the same way, from ``CELL_TYPE`` when the
job is accepted, and holds for the whole job, its rebuild member reads
included. A job with page type 3 on a die that it sampled as TLC runs no
step: it escalates at once with reason 6 and no round.

A round that failed on the channel or the data path (a transfer error, a
NAND error status, a time-out, or a data-path error in mapping or decoding)
is retried at the same step with the same copy of its entry. A decode that does not converge and
a converged codeword that fails a check (a miscorrection) move the job on to
its next read: the next hard retry, the next deeper soft read, or the next
step. Every request on the job's own die counts as a round, and a job never
issues a 13th. One round is kept for every soft read of step 2, two for a
job whose deepest soft read is three-level and three for four-level, until
step 2 has run, even when step 2 is disabled, and one more for step 3
when the job may run it. With *k* rounds kept, a new hard retry entry is
therefore started only while at most 11 − *k* rounds have been used: 9
(three-level) or 8 (four-level) without step 3, and 8 or 7 with it. Hard retries are cut short as needed, but a retry of a failed
transfer may use the kept rounds. When step 2 or step 3 has too few rounds
left for its next read, or a failed transfer finds every round used, the job
goes on to the next step that is enabled. Member reads of
a stripe rebuild are not rounds of the job's own die.

A round of the job's own die that completes with an erased hard plane ends
the job at once with an erased completion record. An erased hard plane that
arrived intact in a round that then failed is counted in ``ERASED_PAGES``,
and the round is retried like any failed round.

A soft decode that converged and passed its checks is refitted (see
*Estimator*) before the job's data is written to the host. The completion
record's flags carry bit 0 for a job that ended on a soft decode, the
neighbor read included. An erased page never sets it.

Neighbor read
-------------

Wordline *n* + 1 is programmed after wordline *n*, and each of its cells
raises the cell of row *n* on the same bit line in proportion to how far it
was programmed (see *Neighbor gain*). The neighbor read senses row *n* + 1
once, sorts the cells of the codeword into two classes, and maps each cell
through a table of its class.

Step 3 is one round on the job's own die, with ``rd_req_neighbor`` set. It
sends the best entry's offsets, the copy that step 2 sent, at the job's
deepest sense count, 3 or 4. Its round record names the best entry as a
soft read's does, and its ones count and syndrome weight go to the
estimator as a soft read's do. The round returns the planes of that sense count, the
neighbor plane and the parity plane. Its mapping pass indexes the job's
neighbor table of that sense count by class XOR parity and bin, and its
decode is a soft decode. A decode that converges and passes its checks ends
the job like a soft success and refits the neighbor table. A decode that does
not converge, or a miscorrection, moves the job on to step 4. A round that
fails on the channel or the data path is retried at step 3 with the same
copy of the entry while a round is left, as in every step. A round that
completes with an erased hard plane ends the job with an erased completion,
as in any round.

When the neighbor plane of a round arrives intact with no more zeros than
``ERASED_THRESHOLD``, row *n* + 1 is taken as not programmed, so no
coupling has happened. The round's pass then maps with the job's own table
of the same cell type, page kind and sense count, indexed by the bin
alone, and a success refits nothing and counts in neither ``REFITS`` nor
``REFIT_SKIPS``. The round's neighbor word records the erased neighbor. The
job's own page is judged erased by its hard plane only.

Neighbor planes
~~~~~~~~~~~~~~~

Both planes are sensed with no offset. Bit *n* of each belongs to codeword
bit *n*, as in every plane.

The neighbor plane holds a 1 where the cell at the same bit position of the
same codeword index on row *n* + 1 lies below the middle state boundary of
its cell type, boundary 4 on a TLC die and 8 on a QLC die. A 1 is class
neighbor low, a 0 class neighbor high. An erased row reads all ones.

The parity plane holds a 1 where the cell on the job's own row lies nearer
an even read threshold of its page (0 or 2) than an odd one. It is sensed
at the parity boundaries of the page kind, which lie between its read
thresholds. A cell below the first parity boundary is nearest threshold 0,
a cell between the first and second is nearest threshold 1, and so on, so
the parity bit is 1 when an even number of parity boundaries lie at or
below the cell's state. A page with one read threshold has no parity
boundary and a parity plane of ones, which is still sent.

====  =====  =========  ==================  ===================
Kind  Cell   Page type  Read thresholds     Parity boundaries
====  =====  =========  ==================  ===================
0     TLC    0 lower    4                   none
1     TLC    1 middle   2, 6                4
2     TLC    2 upper    1, 3, 5, 7          2, 4, 6
3     QLC    0 lower    1, 4, 6, 11         3, 5, 9
4     QLC    1 middle   3, 7, 9, 13         5, 8, 11
5     QLC    2 upper    5, 10, 12, 15       8, 11, 14
6     QLC    3 top      2, 8, 14            5, 11
====  =====  =========  ==================  ===================

Parity boundary *k* lies at ⌊(*t*\ :sub:`k` + *t*\ :sub:`k+1` + 1) / 2⌋,
*t* being the state boundaries of the read thresholds, so a state whose
centre lies exactly midway goes to the lower threshold.

A raised cell reads too high at every threshold. Near an even threshold
that makes a 1 look like a 0, near an odd one a 0 like a 1. The table is
therefore indexed by the class XOR the parity: entry 8 (*c* XOR *q*) +
bin of a 3-level read and 16 (*c* XOR *q*) + bin of a 4-level read, for a
cell of class *c* and parity *q*. A cell of class neighbor low near an even
threshold, and a cell of class neighbor high near an odd one, take the
lower half of the table.

Estimator
---------

The estimator keeps, per job, the retry-table entries already tried, the
ones count and key of the last hard plane that arrived intact (even when its
round failed later), and the entry and syndrome weight of the best decode so
far. Entry 0 counts as tried from the start.

Every retry entry has a key: its offsets *o*\ :sub:`0` to *o*\ :sub:`3`
summed as *o*\ :sub:`0` − *o*\ :sub:`1` + *o*\ :sub:`2` − *o*\ :sub:`3`, the
offsets of thresholds that the page does not have counting as 0. Thresholds
0 and 2 are added and thresholds 1 and 3 subtracted because raising them
moves the ones count in opposite directions (see *Cells and pages*), so a
higher key means more ones. The key is a signed number from −510 to 510. It
is computed when the entry is written, and the key of a round is that of
the offsets that it sent.

The next hard retry is chosen from the untried entries 1 to 15 of the job's
page kind. Let *o* be the last ones count, *h* = 18,560 half the cells of a
plane, *m* the ones-count margin of ``RETRY_CTRL`` and *k* the last key. If
*o* > *h* + *m* there are too many ones, and the first untried entry in
table order whose key is below *k* is taken. If *o* < *h* − *m* the first
untried entry whose key is above *k* is taken. An entry whose key equals
*k* lies on neither side. Otherwise, or when no untried entry lies on that
side, the first untried entry in table order is taken. Until a hard plane of
the job has arrived intact, the first untried entry in table order is taken.
When every entry has been tried, the hard step ends. The rule is the same
for every page kind, whatever its data. A write to ``RETRY_TABLE`` applies
to the choices that follow it, and a round already started keeps the entry
that it copied.

On a TLC lower page, the one page kind with one read threshold, the key of
an entry is its one offset, and offsets and keys order the entries alike,
so the choice is exactly that of a block with one offset per read: too many
ones asks for a lower threshold and too few for a higher one. On TLC middle
and upper pages the reset entries move every threshold together and have
key 0, so those pages take their retries in table order until firmware
writes entries with per-threshold offsets. QLC reset entries move each
threshold in proportion to its state boundary, so their keys are not 0:
under retention a four-threshold QLC page reads too few ones and walks
entries 1, 3, 5 and so on, toward larger downward moves, and a QLC top page
reads too many ones and walks the same entries by the other side.

The best entry is the entry of the round whose decode had the lowest
syndrome weight, the earlier round on a tie, with the offsets that the round
sent. A decode that converged has weight 0 for this purpose, whatever its
check found. When no round has been decoded, the best entry is the copy of
entry 0 that the first round sent. Soft reads send the best entry's offsets
when step 2 starts, and the three-level and four-level reads reuse the copy
of the two-level read. A soft read's round record names the best entry's
index.

Refit
~~~~~

After a soft decode that converged and passed its checks, the estimator
refits the LLR table of the job's die, page kind and sense count, with 8
bins for a two-level or three-level read and 16 for a four-level read. Over the
information columns (bits 0 to 33,791) it counts, for every bin *b*, the
cells that decoded to 0 (n0(*b*)) and to 1 (n1(*b*)), and the totals N0 and
N1 of decoded zeros and ones. The refit is skipped, and the table left as it
is, when N0 or N1 is below 1,024, because the ratio is then too noisy.

The logarithms are fixed point. For an integer *x* from 1 to 65,535, let *e*
be the position of its leading one and *f* the six bits below it (shifted
up with zeros when *e* < 6). Then

    L(*x*) = 256 *e* + T(*f*),   T(*f*) = round(256 log2(1 + *f* / 64))

so L(*x*) is log2 *x* in units of 1/256, with T(0) = 0 and T(63) = 253.
For every bin,

    D(*b*) = L(n0(*b*) + 1) − L(n1(*b*) + 1) − L(N0 + 1) + L(N1 + 1)

    LLR(*b*) = clamp(⌊(284 D(*b*) + 32,768) / 65,536⌋, −15, 15)

where 284 = round(256 ln 2 / *u*) is ln 2 / *u* in units of 1/256, which
turns a base-2 logarithm into LLR units of *u* = 0.625 nat. Subtracting the totals removes the share of zeros and
ones in the data, so a block of zeros does not turn weak ones into zeros.
Every entry of the table, 8 or 16, is written, including bins that the sense
count cannot produce.

The refitted table is written into the active copy, at a point between two
mapping passes, so the next codeword of that die, page kind and sense count
is mapped with it. The shadow copy keeps what firmware wrote, so a later
firmware commit replaces the refit. If a firmware commit of the same
table lands in the same cycle, the refit is applied first and the commit
last. Refits applied and skipped are counted in ``REFITS`` and
``REFIT_SKIPS``.

After a neighbor read that converged and passed its checks, with a neighbor
row that is not erased, the estimator refits the job's neighbor table of
the round's sense count, with 16 or 32 entries. It counts n0(*i*) and
n1(*i*) for every table index *i* as the pass formed it, class XOR parity
on top of the bin, over the same information columns, and skips the refit
on the same totals. Every index with n0(*i*) + n1(*i*) below 64 keeps the
entry of the active table, because a skewed neighbor page (for example one
whose cells are nearly all of one class) leaves some indexes with too few
cells to judge. Every other entry is written by the formula above. A refit
that must keep an entry of an active neighbor table that fails its CRC-32C
writes nothing, counts a data-path error and is not counted in ``REFITS``.

Buffer and bank ownership
-------------------------

Every plane buffer, LLR bank, hard-decision bank and the rebuild buffer is
owned by one round or job at a time.

- A round of sense count *c* reserves *c* plane buffers before its read is
  sent, and a neighbor round *c* + 2, granted in request age order like
  every round's. A hard round releases
  them when its mapping pass ends, and so does every member read of a stripe
  rebuild, which is never refitted. A soft round keeps them until its refit
  ends, or until its decode or check fails, because the refit counts bins
  against the decoded bits. A neighbor round keeps its neighbor and parity
  planes as long, and one whose neighbor row is erased, which is not
  refitted, releases them all when its check passes. A failed round releases them when the round ends.
- An LLR bank is filled by one mapping pass and released when its decode has
  read every column.
- A hard-decision bank belongs to a job from the end of its decode until the
  last reader (checker, estimator, rebuild engine or output writer) is done.

Stripe rebuild
--------------

A stripe is the set of dies in the job's stripe mask. The job's own die is
the missing member. Every other die of the mask is a member, and the one
named as parity die is the parity member. Stripe mask bits of dies that
the build does not have are ignored. Member reads use the job's row,
codeword index, page type and cell type, and entry 0 of the job's page
kind as it is when the member's read request is sent. A member read is
mapped with the LLR tables of the member's die.

A rebuild first takes ownership of the rebuild buffer. Jobs that want the
buffer are granted it in the order in which they asked, and a waiting job
holds no plane buffer, LLR bank or hard-decision bank. Only then are the
members read, each with a hard read and, if that fails, one soft read at the
job's deepest sense count (three-level, or four-level when the job's
``CTRL`` bit 3 was set). A member's channel, data-path or decode failure, or a failed check,
uses up that attempt, so a member gets two reads at most. A data member
passes when its CRC-32C and guard match and a parity member when its
syndrome is zero. Member reads share the read contexts, plane buffers and
credits with every other round, granted by age, and may finish in any order.
They count in the decode, iteration, error and miscorrection counters like
any round, and are never refitted. A member read is in flight from its
request until its decode and check end. A member read that is still in
flight when a rebuild ends runs to its end, decode and check included, and
its result is discarded. A member's hard plane that looks erased has no
meaning of its own: the read is decoded like any other, and the plane is
counted in ``ERASED_PAGES``.

Each member that passes is combined into the buffer once, tracked in a
member mask, and the first is written rather than XORed, so stale contents
never enter the result. If a member's XOR stops on a data-path error in its
hard-decision bank, the index of the failing word is kept and the member's
second read resumes the XOR from that word, so words already combined are
not combined twice. If the first member's plain write fails, its retry
writes from word 0.

The unbounded proof of the buffer owner takes it as given that each member is
combined at most once, that member reads are sent only during an active
rebuild and that the end waits for every member read to settle. The unbounded
proof of the rebuild engine, at three dies, shows these three for the engine
(*Test plan*, section *Proofs*).

When every member has been combined, the buffer holds the missing member's
payload. It is checked in full (CRC-32C, guard, reference tag and
application tag) and, if it passes, written to the host with the rebuilt
flag in its completion record. A stripe with no other member, a member that
fails both reads, a data-path error in the rebuild buffer or a rebuilt
codeword that fails its checks ends the rebuild, and the job escalates with
reason 4. A stripe with no other member (end 5) counts in
``REBUILD_FAILURES`` and sets ``IRQ_STATUS.REBUILD_FAIL``. A data-path error
found while the rebuilt codeword is checked ends the rebuild with end 3 and
is not counted as a miscorrection. A rebuilt
codeword that fails its checks (end 4) is counted in ``MISCORRECTIONS``,
because the XOR of codewords is itself a codeword with a zero syndrome. A rebuild that ends early keeps the buffer until every member read
that it issued has returned or timed out, and results that arrive after the
end are discarded. The escalation report carries the members that passed,
failed and were read twice, and how the rebuild ended.

Data-path protection
--------------------

Every word of a plane buffer, LLR bank, hard-decision bank, the rebuild
buffer, the job table, the job history, the LLR tables and the escalation
ring is stored beside a CRC-32C made by its writer and checked by every
reader before the word is used. The core's working memories are covered end
to end by the payload CRC-32C, which the checker recomputes. A mismatch
fails the round with a data-path error, is counted in ``DP_ERRORS`` and sets
``IRQ_STATUS.DP_ERROR``. A mismatch in a word that the refit reads ends the
refit without a table write, and the job's checked data is still written to
the host. A corrupted job descriptor ends its job in an
escalation with reason 5 and starts no host write.
