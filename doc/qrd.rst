==============================================
Datca-MLD QR Arithmetic Specification
==============================================

.. contents::
   :local:
   :depth: 2

1 Design
========

The QR unit turns one tone of the channel estimate into one channel store
entry. It zeroes the inactive columns and the rows of the unused receive
antennas, orders the columns by norm, and triangularizes [H_perm; sigma I]
with the identity [I; 0] appended, so that the rotations that form R also
form Q1^H. The stacked matrix has NRX_MAX + NSS_MAX rows, and Q1^H is
NSS_MAX by NRX_MAX. The rotations are complex Givens
rotations, each built from two real CORDIC operations in fixed point. An output
stage scales R into level units and rounds R and Q1^H into the store formats.

Every output bit is defined by this document. The reference procedure of
section 8 restates the arithmetic as a program and is normative where the prose
is less precise. The noise terms, the ordering rule and the store formats are
those of the Datca-MLD Algorithm Specification, sections 2 to 4.

N stands for NSS_MAX and M for NRX_MAX throughout, and NRX is the receive
antenna count of the tone. The unit accepts one tone every four cycles at
most, sustains that rate at every NRX without a stall, and writes the entries
in input order.

1.1 Ports
---------

The ports are listed below. Every output is registered.

=====================  ===  ===========  =======================================
Port                   Dir  Type         Meaning
=====================  ===  ===========  =======================================
chin_qrd_valid         in   logic        A tone is presented this cycle
chin_qrd_tone          in   qrd_tone_t   ctx, addr, last, NSS, NRX, MOD0 to MOD3, SIGMA, h
qrd_chst_wr_valid      out  logic        The entry is written this cycle
qrd_chst_wr_ctx        out  CTX_W        ctx of the tone
qrd_chst_wr_addr       out  ADDR_W       addr of the tone
qrd_chst_wr_last       out  logic        last of the tone
qrd_chst_wr_entry      out  entry_t      PERM, MOD, r~ and Q1^H
=====================  ===  ===========  =======================================

The field h[j][r] of the tone is h(r, j), the sample of receive antenna r in
column j, as it arrived on the channel stream, for r = 0 to M - 1. NRX is the
value committed with the write that carries the tone. The channel ingest passes
every lane unchanged, so lanes at or above NRX can hold any value and only this
unit masks them. ctx, addr and last are copied to the entry write unchanged.
Two valid tones must be at least four cycles apart.

2 Input and Ordering
====================

2.1 Column and Row Zeroing
--------------------------

Columns j >= NSS and rows r >= NRX are set to zero before anything else. The
unit relies on the mode check at commit for 1 <= NSS <= N and
NSS <= NRX <= M.

2.2 Norms and Permutation
-------------------------

The norm of column j is the exact integer

  n_j = sum over r < NRX of Re(h_rj)^2 + Im(h_rj)^2,

which needs 32 + ceil(log2 M) bits (35 bits for M = 8). A full-scale sample
of -2^15 in both parts gives 2^31 per antenna, so eight antennas reach 2^34,
one bit more than the 34 bits of four antennas.

The rank of an active column j is the number of active columns k with
n_k < n_j, or with n_k = n_j and k < j. Active column j goes to
position N - NSS + rank_j and inactive column j to position j - NSS, so the
active columns follow the inactive ones in ascending norm and ties keep the
original order.

PERM(p) is the original column at position p. MOD(p) is MOD[PERM(p)] of the
tone for an active position (p >= N - NSS) and 0 for an inactive one. The
permuted matrix is H_perm(r, p) = h(r, PERM(p)), which is zero in the inactive
positions.

3 Working Formats
=================

The array works on two kinds of word: R words hold the elements of H and R, and
Z words hold the elements of the appended identity, which become Q1^H. The
formats are given in the table below.

==========  ======  =============================================================
Word        Format  Content
==========  ======  =============================================================
R word      s29.10  h and R in y LSB, complex as two R words
Z word      s21.18  [I; 0] and Q1^H, complex as two Z words
KINV        u24.24  10188014 = round(2^24 / K16)
D           u17.16  D(B) of the Algorithm Specification, 65536 when inactive
==========  ======  =============================================================

An input sample enters as h x 2^10 and SIGMA (u20.4) as SIGMA x 2^6, both
exactly. The identity enters as 2^18 for one and 0 for zero.

No working word can overflow, so nothing saturates inside the array, and the
formats of four antennas hold eight. A complex sample has a magnitude of at
most 2^15.5, and SIGMA is below 2^16, so a column of [H; sigma I] has a norm
of at most sqrt(M x 2^31 + 2^32). For M = 8 this is 2^16 x sqrt(5) < 146,543
(113,512 for M = 4). The rotations are unitary, so every pair that a CORDIC
operation takes, a word of the state row beside a word of the incoming row
or the two parts of one word, has a norm bounded by its column norm, up to
the rounding of section 5. The largest intermediate value of a CORDIC
operation is K16 times that norm, below 241,330 x 2^10, which is inside the
s29.10 range of 2^28 = 262,144 x 2^10. Q1^H is part of a unitary matrix, so
a Z pair has a norm of at most 1 for any M and an intermediate value stays
below 1.65 x 2^18 < 2^20. Only the norm sum of section 2.2 is widened for
eight antennas.

4 Rotation Sequence
===================

4.1 Order
---------

The triangular factor is built row by row in the manner of a Gentleman-Kung
array. A state row p (p = 0 to N - 1) is row M + p of the extended matrix. It
holds R(p, k) for k >= p as R words and Z(p, c) for c = 0 to M - 1 as Z
words. It starts as the row of sigma I and the zero row of [I; 0]:

  R(p, p) = SIGMA x 2^6, R(p, k) = 0 for k > p, Z(p, c) = 0.

The rows of H_perm below NRX then enter one after another, row r = 0 first.
An incoming row holds u(k) = H_perm(r, k) x 2^10 for k = 0 to N - 1 and
v(c) = 2^18 if c = r, else 0, for c = 0 to M - 1. It meets the state rows in
the order p = 0 to N - 1, and at state row p the element u(p) is annihilated
against the real pivot R(p, p) by one complex Givens rotation of the two rows.
That is step (r, p). Step (r, p) uses the incoming row as step (r, p - 1) left
it and state row p as step (r - 1, p) left it. The row is discarded after the
last state row, when all of u is zero.

After row NRX - 1, R(p, k) is R of the extended matrix with a real positive
diagonal and Z(p, c) is Q1^H(p, c).

4.2 Rows at or above NRX
------------------------

A row r >= NRX does not enter. No step (r, p) is taken, and every state row
stays as row NRX - 1 left it. When row r enters, Z(p, c) and v(c) are zero
for every c > r, and a rotation leaves a pair of zero words zero, so every
Q1^H column c >= NRX is exactly zero.

The array still gives such a row its time slot, so the schedule is the same
at every NRX. The element that the row passes takes neither of its steps: the
state row is passed through as a skipped step (section 4.3) whatever the row
holds, and the row itself is discarded. The zeroing of section 2.1 is not
relied on for this.

4.3 Complex Givens Step
-----------------------

Step (r, p) is a phase step followed by a real step.

The phase step turns u(p) onto the positive real axis. The CORDIC runs in
vectoring mode on the pair (Re u(p), Im u(p)) and records its directions. The
same micro-rotations are then applied to the pairs (Re w, Im w) of every other
element w of the incoming row, u(k) for k > p and v(c) for c = 0 to M - 1. Re u(p)
becomes the compensated magnitude and Im u(p) becomes 0.

The real step annihilates u(p) against R(p, p). The CORDIC runs in vectoring
mode on the pair (R(p, p), Re u(p)), with the state row as x and the incoming
row as y, and records its directions. The same micro-rotations are applied to
the pairs (Re R(p, k), Re u(k)) and (Im R(p, k), Im u(k)) for every k > p, and
to (Re Z(p, c), Re v(c)) and (Im Z(p, c), Im v(c)) for c = 0 to M - 1. In each
pair the x result goes to the state row and the y result to the incoming row.
R(p, p) becomes the compensated magnitude and u(p) becomes 0.

A step is the identity when its rotation angle is exactly zero. The phase step
is skipped when Im u(p) = 0 and Re u(p) >= 0, and the real step is skipped when
Re u(p) = 0 after the phase step. A skipped step changes no word and applies no
compensation. A zero column therefore passes exactly, so an inactive position
keeps R(p, p) = SIGMA x 2^6 and zero coupling.

5 CORDIC Operation
==================

5.1 Pre-Rotation
----------------

The real step always has x = R(p, p) > 0. The phase step can start with
x = Re u(p) < 0, outside the CORDIC range. In that case the whole incoming row
is negated first (every Re and Im word of u and v), which is a rotation by 180
degrees and exact in the working formats. The recorded sign s is -1 for a
negated row and +1 otherwise.

5.2 Micro-Rotations
-------------------

A CORDIC operation has 16 micro-rotations, i = 0 to 15. In vectoring mode the
direction of micro-rotation i is

  d_i = +1 if y_i < 0, else -1,

and both modes update the pair at once from the old values:

  x_(i+1) = x_i - d_i (y_i >> i)

  y_(i+1) = y_i + d_i (x_i >> i)

where >> is an arithmetic right shift (floor). Rotation mode uses the d_i of
its vectoring operation. The shifted values are not rounded, and the 16
micro-rotations reach any angle from -99.88 to 99.88 degrees with a residual of
at most atan(2^-15).

5.3 Gain Compensation
---------------------

Sixteen micro-rotations scale a pair by K16 = 1.646760258. Every result word of
a CORDIC operation that is kept is multiplied by KINV = 10188014 and rounded
half up:

  comp(t) = (t x 10188014 + 2^23) >> 24.

The vectoring operations keep only x. The compensated word has the format of
the input word. Each step compensates once, so every word that leaves a step
has unit gain apart from rounding.

6 Output Stage
==============

6.1 Level Units
---------------

The final state rows are scaled and rounded as follows, with R(i, j) in R
words and D_j = D(MOD(j)) for an active position j and 65536 for an inactive
one:

  r~_pp = min(2^23 - 1, max(0, (R(p, p) x D_p + 2^19) >> 20))

  r~_ij = clamp_s24((R(i, j) x D_j + 2^19) >> 20), Re and Im separately, i < j

An inactive position therefore gets r~_pp = 4 x SIGMA exactly, which is sigma
in u23.6. r~_ij is stored at index j (j - 1) / 2 + i of the entry.

6.2 Q1^H
--------

Q1^H(p, c) is Z(p, c) rounded half up to 16 fractional bits and saturated:

  q = clamp_s18((Z(p, c) + 2) >> 2), Re and Im separately.

Row p of Q1^H belongs to position p, and column c to receive antenna c, so the
father term c_p is the sum over c of q(p, c) y_c. Every column c >= NRX is
zero (section 4.2), so the lanes of y at or above NRX drop out of c_p.

6.3 Entry Fields
----------------

The entry fields are listed below.

==========  ===========================================
Field       Value
==========  ===========================================
perm[p]     PERM(p)
mods[p]     MOD(p)
rdiag[p]    r~_pp
roff[n]     r~_ij with n = j (j - 1) / 2 + i
qh[p][c]    Q1^H(p, c)
bin         Bin of the tone (section 6.4)
k           K of the tone's bin
m           M of the tone's bin
==========  ===========================================

6.4 Tone Bin
------------

The output stage decides the bin of each tone from the active adaptive fields
of the tone's context, which it reads from the register block when the tone
reaches the stage (Datca-MLD Algorithm Specification, section 4.5). A
threshold T_b is reached when rdiag[p] is at or above T_b at every active
position p. Because the rounding and the saturation of rdiag are monotone,
the stage compares the rounded level before saturation with T_b, in the same
cycle as the saturation. For 1 <= T_b <= 2^23 - 1 that compare gives exactly
the result on the saturated value, and a T_b of 0 is reached by every tone.
The bin, K and M enter the entry in the cycle of the store write, with no
cycle added to the QR unit. In the same cycle the stage issues the tone's slot
table write to the vector ingress (context, tone as the store address less the
context's BASE, and K above 8) from registers of its own.

7 Pipeline and Latency
======================

7.1 Elements
------------

The array has E = ceil(M / 4) processing elements per state row. Element
(p, e) holds the CORDIC channels of the phase step and the real step of state
row p for the incoming rows 4e to 4e + 3 (those below M), and processes one
whole incoming row per cycle. It holds the Z columns 0 to min(4e + 3, M - 1),
because while row r passes, every Z column above r is still zero in the row
and in the state row. Element (p, 0) starts the state row from the sigma row
of section 4.1, and element (p, e) for e >= 1 starts it from the state row
that element (p, e - 1) hands over after row 4e - 1, with its Z columns 4e and
above zero. The incoming rows of element column e pass from element (p, e) to
element (p + 1, e) and never change columns. The final state rows leave the
elements (p, E - 1). For M of 4 or less, E is 1 and the array has one element
per state row, as in the four-antenna design.

Every element registers all its inputs (the row, its tag, SIGMA or the handed
over state row) and drives all its outputs from registers. The front (input
register, zeroing, norms, rank and permutation) and the output stage do the
same, so each of them can be synthesized and laid out as a part of its own.

The element counts are given in the table below.

=====  ====  ==============  ==================  ==========================
M      E     Rows of e = 0   Rows of e = 1       Z columns of e = 0, e = 1
=====  ====  ==============  ==================  ==========================
1-4    1     0 to M - 1      (none)              0 to M - 1
5-8    2     0 to 3          4 to M - 1          0 to 3, 0 to M - 1
=====  ====  ==============  ==================  ==========================

7.2 Schedule
------------

Within an element the rows of a tone arrive 19 cycles apart, so each CORDIC
channel is used four times per tone and the four rows fill the four cycles of
a tone. State row p circulates in a loop of exactly 19 cycles through the real
step, so the next row of the same tone finds it on arrival. An element takes
40 cycles from its input port to its output port.

Row r = 4e + i of a tone (i = 0 to 3) enters element (p, e) in cycle

  A(r) + 40 p, with A(r) = 78 e + 19 i,

counted from the cycle in which row 0 enters element (0, 0). Element
(p, e - 1) presents the state row after row 4e - 1 at its output port 40
cycles after that row entered, which is 19 cycles after row 4e enters element
(p, e). The pivot word is taken from the input register a cycle later, and
the other words of the state row a cycle after that, through one more
register, in step with the trailing words of section 7.3.

Within an element column the rows of a tone occupy cycle phases
(2e - i) modulo 4 of a four-cycle frame, relative to row 0, which stays free
of collisions only when every tone starts on a frame boundary. A tone
therefore waits up to three cycles at the input for the next frame. Rows at or
above NRX keep their slots (section 4.2), so the schedule is the same at every
NRX.

The input register takes the tone port in every cycle in which no tone waits
in it, and holds a waiting tone until its frame starts. Its enable is a
register set a cycle ahead from the frame phase and the input valid, so the
valid from the channel ingest drives two flops rather than an enable per bit
of the tone.

7.3 Datapath
------------

Each micro-rotation adds the shifted other word to each word, inverted with a
carry in where the direction asks for a subtraction and forced to zero where
the operation is skipped. Every channel holds its own registered copies of the
directions and skips, one per half word, so one control bit drives about
fifteen operand gates. In each step the pivot word runs in the vectoring
channel, and every other word of the row (the R words after the pivot and the
Z words) runs one cycle behind it in a rotation channel. The rotation channels
therefore load their copies from registers of the vectoring channel rather
than from the sign bits of its adders. The trailing words leave a step one
cycle after its pivot, and the pivot of the next element is one of them, so an
element takes 1 + 2 x 19 + 1 cycles. A skipped operation passes its
compensation stages as the top partial product with the others zero, which
returns the word unchanged. A row at or above NRX forces the skip of both
vectoring channels, and their rotation channels follow them. None of this
changes a result.

The norm of a column is summed over the antennas in three stages: the two
squares of each sample, then two halves of up to four antennas each (two
chained adds), then the halves.

Rows 1 to M - 1 of a tone, its tag, its SIGMA and every finished state row but
the last wait in shift registers that move once per frame, so their storage
holds one word per tone in flight rather than one per cycle. SIGMA is read
from the stage that holds the tone one cycle before row 0 reaches the real
step of each element (p, 0). Rows 1 to M - 1 enter their lines straight after
zeroing, unpermuted, and a register at the end of each line applies the
permutation of the tone one cycle before the row is due at the array. Only
row 0 passes through the norm and rank stages. The Z rows are rounded into
Q1^H (section 6.2) in the cycle after they leave their element, so they wait
in the 18-bit store format.

The output stage registers its inputs, multiplies each R word by three-bit
parts of D, adds the parts in two halves and then adds the halves, so the
scale takes three stages. The tag of the tone is read one cycle ahead of the
R words, so every word's D comes from a register of its own.

7.4 Latency
-----------

The pipeline stages are given in the table below. Every CORDIC stage holds one
micro-rotation, and every multiply spans at least two register stages.

=============================================  ===========  ======================
Part                                           Stages       Cycles
=============================================  ===========  ======================
Input register                                 1            1
Frame wait                                     0 to 3       w
Zeroing, squares, sums, rank, permutation      1+2+3+1+1    8
Rows up to M - 1 behind row 0                               A(M - 1)
Element input register                         1            N
Phase step (pre-rotation, CORDIC, compensate)  1+16+2       19 x N
Real step (state select, CORDIC, compensate)   1+16+2       19 x N
Trailing words behind the pivot                1            N
Output stage (input, parts, halves, sum)       1+1+1+1      4
Entry register (round, saturate)               1            1
=============================================  ===========  ======================

A(M - 1) is 19 (M - 1) for M of 4 or less and 78 + 19 (M - 5) above, so
A(M - 1) = 19 M + 2 E - 21. A tone presented in cycle t is written in cycle

  t + 19 M + 2 E + 40 N - 7 + w,

that is 309 + w cycles in the default build (N = 4, M = 8), 229 + w cycles in
the reduced build (N = 2, M = 8) and 231 + w cycles with N = 4 and M = 4. w is
0 to 3 and is the same for all tones of a stream that arrive exactly four
cycles apart. The latency does not depend on NRX.

7.5 Resources
-------------

The resources of the unit are listed below for the default build, with Z_e =
min(4e + 4, M) the Z columns of element column e.

===============================  ===========  =====================================
Resource                         Count        General
===============================  ===========  =====================================
Elements                         8            N E
CORDIC channels, R word          52           E (2 N + 3 N (N - 1) / 2)
CORDIC channels, Z word          144          3 N (sum over e of Z_e)
Compensation multipliers         376          2 (channels) - 2 N E
D multipliers (29 x 17)          16           N + N (N - 1)
Squarers (16 x 16)               64           2 N M
===============================  ===========  =====================================

8 Reference Procedure
=====================

The procedure below gives the output of one tone in Python integer arithmetic
(>> is floor), for any N, M and NRX from 1 to M. It is normative. The
folding of section 7 into elements changes no result, because each element
takes the steps of its rows in this order on the state row that the element
before it leaves.

.. code-block:: python

   KINV, N_IT = 10188014, 16

   def comp(t):
       return (t * KINV + (1 << 23)) >> 24

   def vector(x, y):
       d = []
       for i in range(N_IT):
           di = 1 if y < 0 else -1
           x, y = x - di * (y >> i), y + di * (x >> i)
           d.append(di)
       return x, d

   def rotate(x, y, d):
       for i, di in enumerate(d):
           x, y = x - di * (y >> i), y + di * (x >> i)
       return x, y

   def qrd(h, sigma, nss, nrx, mods, n, m):    # h[j][r] = (re, im), r < m
       act = [j < nss for j in range(n)]
       h = [[h[j][r] if act[j] and r < nrx else (0, 0) for r in range(m)]
            for j in range(n)]
       norm = [sum(a * a + b * b for a, b in h[j]) for j in range(n)]
       perm = [0] * n
       for j in range(n):
           if act[j]:
               rank = sum(1 for k in range(nss)
                          if norm[k] < norm[j] or (norm[k] == norm[j] and k < j))
               perm[n - nss + rank] = j
           else:
               perm[j - nss] = j
       mod = [mods[perm[p]] if p >= n - nss else 0 for p in range(n)]

       rre = [[sigma << 6 if k == p else 0 for k in range(n)] for p in range(n)]
       rim = [[0] * n for p in range(n)]
       zre = [[0] * m for p in range(n)]
       zim = [[0] * m for p in range(n)]
       for r in range(nrx):                 # rows at or above NRX do not enter
           ure = [h[perm[k]][r][0] << 10 for k in range(n)]
           uim = [h[perm[k]][r][1] << 10 for k in range(n)]
           vre = [1 << 18 if c == r else 0 for c in range(m)]
           vim = [0] * m
           for p in range(n):
               # phase step
               if not (uim[p] == 0 and ure[p] >= 0):
                   s = -1 if ure[p] < 0 else 1
                   ure = [s * a for a in ure]; uim = [s * a for a in uim]
                   vre = [s * a for a in vre]; vim = [s * a for a in vim]
                   x, d = vector(ure[p], uim[p])
                   for k in range(p + 1, n):
                       a, b = rotate(ure[k], uim[k], d)
                       ure[k], uim[k] = comp(a), comp(b)
                   for c in range(m):
                       a, b = rotate(vre[c], vim[c], d)
                       vre[c], vim[c] = comp(a), comp(b)
                   ure[p], uim[p] = comp(x), 0
               # real step
               if ure[p] != 0:
                   x, d = vector(rre[p][p], ure[p])
                   for k in range(p + 1, n):
                       for sr, su in ((rre, ure), (rim, uim)):
                           a, b = rotate(sr[p][k], su[k], d)
                           sr[p][k], su[k] = comp(a), comp(b)
                   for c in range(m):
                       for sz, sv in ((zre, vre), (zim, vim)):
                           a, b = rotate(sz[p][c], sv[c], d)
                           sz[p][c], sv[c] = comp(a), comp(b)
                   rre[p][p] = comp(x)
               ure[p], uim[p] = 0, 0
       # output stage: rdiag, roff and qh follow section 6 from rre, rim, zre, zim

The tables D(B) and the entry layout are those of the Algorithm Specification,
sections 4.3 and 4.4.
