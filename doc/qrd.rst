==============================================
Datca-MLD QR Arithmetic Specification
==============================================

.. contents::
   :local:
   :depth: 2

1 Design
========

The QR unit turns one tone of the channel estimate into one channel store
entry. It zeroes the inactive columns, orders the columns by norm, and
triangularizes [H_perm; sigma I] with the identity [I; 0] appended, so that
the rotations that form R also form Q1^H. The rotations are complex Givens
rotations, each built from two real CORDIC operations in fixed point. An output
stage scales R into level units and rounds R and Q1^H into the store formats.

Every output bit is defined by this document. The reference procedure of
section 8 restates the arithmetic as a program and is normative where the prose
is less precise. The noise terms, the ordering rule and the store formats are
those of the Datca-MLD Algorithm Specification, sections 2 to 4.

N stands for NSS_MAX throughout. The unit accepts one tone every four cycles at
most, sustains that rate without a stall, and writes the entries in input order.

1.1 Ports
---------

The ports are listed below. Every output is registered.

=====================  ===  ===========  =======================================
Port                   Dir  Type         Meaning
=====================  ===  ===========  =======================================
chin_qrd_valid         in   logic        A tone is presented this cycle
chin_qrd_tone          in   qrd_tone_t   ctx, addr, last, NSS, MOD0 to MOD3, SIGMA, h
qrd_chst_wr_valid      out  logic        The entry is written this cycle
qrd_chst_wr_ctx        out  CTX_W        ctx of the tone
qrd_chst_wr_addr       out  ADDR_W       addr of the tone
qrd_chst_wr_last       out  logic        last of the tone
qrd_chst_wr_entry      out  entry_t      PERM, MOD, r~ and Q1^H
=====================  ===  ===========  =======================================

The field h[j][r] of the tone is h(r, j), the sample of receive antenna r in
column j, as it arrived on the channel stream. ctx, addr and last are copied to
the entry write unchanged. Two valid tones must be at least four cycles apart.

2 Input and Ordering
====================

2.1 Column Zeroing
------------------

Columns j >= NSS are set to zero before anything else. The unit relies on the
mode check at commit for 1 <= NSS <= N.

2.2 Norms and Permutation
-------------------------

The norm of column j is the exact integer

  n_j = sum over r of Re(h_rj)^2 + Im(h_rj)^2,

which needs 34 bits. The rank of an active column j is the number of active
columns k with n_k < n_j, or with n_k = n_j and k < j. Active column j goes to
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

No working word can overflow, so nothing saturates inside the array. A column
of [H; sigma I] has a norm of at most sqrt(8 x 2^30 + 2^32) < 113,512, and
every element of R is bounded by its column norm. The largest intermediate
value of a CORDIC operation is K16 times the norm of its input pair, below
186,943 x 2^10 < 2^28. Q1^H is part of a unitary matrix, so a Z pair has a norm
of at most 1 and an intermediate value stays below 1.65 x 2^18 < 2^20.

4 Rotation Sequence
===================

4.1 Order
---------

The triangular factor is built row by row in the manner of a Gentleman-Kung
array. A state row p (p = 0 to N - 1) is row 4 + p of the extended matrix. It
holds R(p, k) for k >= p as R words and Z(p, c) for c = 0 to 3 as Z words. It
starts as the row of sigma I and the zero row of [I; 0]:

  R(p, p) = SIGMA x 2^6, R(p, k) = 0 for k > p, Z(p, c) = 0.

The four rows of H_perm then enter one after another, row r = 0 first. An
incoming row holds u(k) = H_perm(r, k) x 2^10 for k = 0 to N - 1 and
v(c) = 2^18 if c = r, else 0, for c = 0 to 3. It meets the state rows in the
order p = 0 to N - 1, and at state row p the element u(p) is annihilated
against the real pivot R(p, p) by one complex Givens rotation of the two rows.
That is step (r, p). Step (r, p) uses the incoming row as step (r, p - 1) left
it and state row p as step (r - 1, p) left it. The row is discarded after the
last state row, when all of u is zero.

After the four rows, R(p, k) is R of the extended matrix with a real positive
diagonal and Z(p, c) is Q1^H(p, c).

4.2 Complex Givens Step
-----------------------

Step (r, p) is a phase step followed by a real step.

The phase step turns u(p) onto the positive real axis. The CORDIC runs in
vectoring mode on the pair (Re u(p), Im u(p)) and records its directions. The
same micro-rotations are then applied to the pairs (Re w, Im w) of every other
element w of the incoming row, u(k) for k > p and v(c) for c = 0 to 3. Re u(p)
becomes the compensated magnitude and Im u(p) becomes 0.

The real step annihilates u(p) against R(p, p). The CORDIC runs in vectoring
mode on the pair (R(p, p), Re u(p)), with the state row as x and the incoming
row as y, and records its directions. The same micro-rotations are applied to
the pairs (Re R(p, k), Re u(k)) and (Im R(p, k), Im u(k)) for every k > p, and
to (Re Z(p, c), Re v(c)) and (Im Z(p, c), Im v(c)) for c = 0 to 3. In each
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
father term c_p is the sum over c of q(p, c) y_c.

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
==========  ===========================================

7 Pipeline and Latency
======================

7.1 Folding
-----------

The array has one processing element per state row. Element p holds the
CORDIC channels of the phase step and the real step of state row p and
processes one whole incoming row per cycle. The four rows of a tone visit it
19 cycles apart, so each CORDIC channel is used four times per tone and the
four rows fill the four cycles of a tone. State row p circulates in a loop of
exactly 19 cycles through the real step, so the next row of the same tone
finds it on arrival. The rows of a tone occupy cycle phases 0, 3, 2 and 1 of a
four-cycle frame, which stays free of collisions only when every tone starts
on a frame boundary. A tone therefore waits up to three cycles at the input
for the next frame.

The input register takes the tone port in every cycle in which no tone waits
in it, and holds a waiting tone until its frame starts. Its enable is a
register set a cycle ahead from the frame phase and the input valid, so the
valid from the channel ingest drives two flops rather than an enable per bit
of the tone.

Each micro-rotation adds the shifted other word to each word, inverted with a
carry in where the direction asks for a subtraction and forced to zero where
the operation is skipped. Every channel holds its own registered copies of the
directions and skips, one per half word, so one control bit drives about
fifteen operand gates. In each step the pivot word runs in the vectoring
channel, and every other word of the row (the R words after the pivot and the
Z words) runs one cycle behind it in a rotation channel. The rotation channels
therefore load their copies from registers of the vectoring channel rather
than from the sign bits of its adders. The trailing words leave an element one
cycle after its pivot, and the pivot of the next element is one of them, so an
element takes 2 x 19 + 1 cycles. A skipped operation passes its compensation
stages as the top partial product with the others zero, which returns the word
unchanged. None of this changes a result.

Rows 1 to 3 of a tone, its tag, its SIGMA and every finished state row but the
last wait in shift registers that move once per frame, so their storage holds
one word per tone in flight rather than one per cycle. SIGMA is read from the
stage that holds the tone when row 0 reaches the real step of each element.
Rows 1 to 3 enter their lines straight after column zeroing, unpermuted, and
a register at the end of each line applies the permutation of the tone one
cycle before the row is due at the array. Only row 0 passes through the norm
and rank stages.
The Z rows are rounded into Q1^H (section 6.2) in the cycle after they leave
their element, so they wait in the 18-bit store format.

The output stage multiplies each R word by three-bit parts of D, adds the
parts in two halves and then adds the halves, so the scale takes three stages.
The tag of the tone is read one cycle ahead of the R words, so every word's D
comes from a register of its own.

The pipeline stages are given in the table below. Every CORDIC stage holds one
micro-rotation, and every multiply spans at least two register stages.

=============================================  ===========  ===========
Part                                           Stages       Cycles
=============================================  ===========  ===========
Input register                                 1            1
Frame wait                                     0 to 3       w
Zeroing, squares, sums, rank, permutation      1+2+3+1+1    8
Phase step (pre-rotation, CORDIC, compensate)  1+16+2       19 x N
Real step (state select, CORDIC, compensate)   1+16+2       19 x N
Trailing words behind the pivot                1            N
Rows 1 to 3 behind row 0                       3 x 19       57
Output stage (three-bit parts, halves, sum)    1+1+1        3
Entry register (round, saturate)               1            1
=============================================  ===========  ===========

A tone presented in cycle t is written in cycle t + 70 + 39 N + w, that is
226 + w cycles in the default build (N = 4) and 148 + w cycles with N = 2.
w is 0 to 3 and is the same for all tones of a stream that arrive exactly four
cycles apart.

7.2 Resources
-------------

The resources of the unit are listed below for the default build.

===============================  ===========  ================================
Resource                         Count (N=4)  General
===============================  ===========  ================================
CORDIC channels, R word          26           N (N + 1) / 2 + N^2
CORDIC channels, Z word          48           12 N
Compensation multipliers         140          2 (channels) - 2 N
D multipliers (29 x 17)          16           N + N (N - 1)
Squarers (16 x 16)               32           8 N
===============================  ===========  ================================

8 Reference Procedure
=====================

The procedure below gives the output of one tone in Python integer arithmetic
(>> is floor). It is normative.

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

   def qrd(h, sigma, nss, mods, n):        # h[j][r] = (re, im)
       act = [j < nss for j in range(n)]
       h = [[h[j][r] if act[j] else (0, 0) for r in range(4)] for j in range(n)]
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
       zre = [[0] * 4 for p in range(n)]
       zim = [[0] * 4 for p in range(n)]
       for r in range(4):
           ure = [h[perm[k]][r][0] << 10 for k in range(n)]
           uim = [h[perm[k]][r][1] << 10 for k in range(n)]
           vre = [1 << 18 if c == r else 0 for c in range(4)]
           vim = [0] * 4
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
                   for c in range(4):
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
                   for c in range(4):
                       for sz, sv in ((zre, vre), (zim, vim)):
                           a, b = rotate(sz[p][c], sv[c], d)
                           sz[p][c], sv[c] = comp(a), comp(b)
                   rre[p][p] = comp(x)
               ure[p], uim[p] = 0, 0
       # output stage: rdiag, roff and qh follow section 6 from rre, rim, zre, zim

The tables D(B) and the entry layout are those of the Algorithm Specification,
sections 4.3 and 4.4.
