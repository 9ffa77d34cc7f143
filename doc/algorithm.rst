=====================================
Datca-MLD Algorithm Specification
=====================================

.. contents::
   :local:
   :depth: 2

1 Method
========

The detector follows the early-pruned K-best method of "A Parallel Early-Pruned
K-Best MIMO Signal Detector Up to 1.9Gb/s" (Liu, Ren, Ma and Ye), sections 2
and 3: a real-valued decomposition of the triangular system, K-best layers
followed by M zero-forcing layers, a father term computed once per parent, one
shared candidate generator and a sign-first zero-forcing expansion. This
document fixes every number of the detector. The transaction-level model
implements it bit for bit, and the RTL must match the model on every record.

1.1 Signal Model and Metric
---------------------------

A tone carries y = H x + n, where H is NRX x NSS_MAX, only the first NSS
columns are active, and n has variance N0 per complex receive sample. NRX is
the context's receive antenna count, from 1 to NRX_MAX. The complex
symbol of a stream with B bits per axis is x = d (a_re + j a_im), where a_re
and a_im are odd integers from -(2^B - 1) to 2^B - 1 and
d = sqrt(3 / (2 (4^B - 1))) gives unit average energy. The modulation code is
B - 1, from 0 (QPSK) to 5 (4096-QAM).

The detector minimizes the MMSE-extended metric ||y - H x||^2 + N0 ||x||^2.
With the QR decomposition of H stacked over sigma I, where sigma^2 = N0, this
equals ||y' - R x||^2 up to a constant, with y' = Q1^H y and Q1 the upper NRX
rows of the thin Q. Every reference of the project (floating-point K-best,
exhaustive search, invariant checks) uses this metric.

In level units R~ = R D, where D holds the step d of each position, so the
lattice points lie at R~ a for vectors a of odd integers.

1.2 Layers
----------

Stream position p runs from 0 to NSS_MAX - 1. Positions 0 to NSS_MAX - NSS - 1
are inactive. Stage s (1 to NSS_MAX) detects position NSS_MAX - s, so stages 1
to NSS do the work and the others pass their input through. Each position has
a Re layer and an Im layer, detected Re first. Real layers are numbered in
detection order, 0 to 2 NSS - 1. The last M of them are zero-forcing layers
and the others are K-best layers. K and M are those of the vector's tone
(section 4.5).

2 Number Formats
================

Every quantity of the datapath is an integer with an implied binary point. The
formats are listed below, where ``sN.F`` is a signed N-bit integer with F
fractional bits and ``uN.F`` is unsigned.

=======================  ========  ============================================
Quantity                 Format    Note
=======================  ========  ============================================
h, y                     s16.0     Port samples, one common scale
N0                       u32.0     y LSB squared, 16 or more
SIGMA                    u20.4     y LSB
r~_pp                    u23.6     y LSB, real diagonal in level units
r~_ij, i < j             s24.6     Re and Im, level units
Q1^H                     s18.16    Re and Im, NSS_MAX x NRX_MAX
c                        s26.6     Father terms, y LSB
level a                  s7.0      Odd, -63 to 63
PED, increment, penalty  u18.0     PED units, saturate at PED_MAX = 262,143
PED_SHIFT                u5.0      0 to 27
N0_INV                   u17.16    2^15 to 2^16
LLR_SCALE                u8.4      Per context
LLR factor F             u25.0     N0_INV x LLR_SCALE
LLR                      sLLR_W.0  Symmetric, magnitude at most 2^(LLR_W-1) - 1
=======================  ========  ============================================

A saturating operation clamps the exact result to the format's range. A right
shift of a signed value is arithmetic (it rounds toward minus infinity). Round
half up means adding half an LSB of the result before the shift.

3 Noise Terms
=============

The APB write of N0 derives three terms, all exactly:

* SIGMA = floor(sqrt(N0 x 2^8)), the integer square root, so SIGMA is sigma
  with four fractional bits.
* E = floor(log2(N0)), the position of the leading one (4 to 31), and
  PED_SHIFT = E - 4. One PED LSB is 2^PED_SHIFT y LSB squared, between N0/32
  and N0/16.
* N0_INV = floor(2^(E + 16) / N0), between 2^15 and 2^16.

The floor N0 = 16 keeps SIGMA at 64 or more, so every r_pp is at least sigma
and no reciprocal is formed anywhere in detection.

4 QR Decomposition
==================

4.1 Ordering
------------

Columns at or above NSS are set to zero first. The norm of column j is
n_j = sum over r < NRX of Re(h_rj)^2 + Im(h_rj)^2, exactly. The positions are filled
as follows:

* positions 0 to NSS_MAX - NSS - 1 take the inactive columns in ascending
  original index,
* positions NSS_MAX - NSS to NSS_MAX - 1 take the active columns in ascending
  norm, with a tie going to the lower original index first.

PERM(p) is the original index at position p, and MOD(p) is the context's
modulation code of stream PERM(p), or 0 for an inactive position.

4.2 Triangularization
---------------------

The matrix [H_perm; SIGMA I] is triangularized by CORDIC Givens rotations, and
the same rotations applied to [I; 0] give Q1^H. Only the rows r < NRX of H
enter, so the columns of Q1^H at or above NRX are exactly zero. The rotation order and the
CORDIC arithmetic are fixed in the Datca-MLD QR Arithmetic Specification. An
inactive position gives r_pp = sigma and zero coupling to the active
positions.

4.3 Level Units
---------------

Each column p of R is scaled by the step of its modulation, d_p, held as the
constant D(B) = round(2^16 d). The table is given below.

====  ==========  =================
Code  Modulation  D = round(2^16 d)
====  ==========  =================
0     QPSK        46341
1     16-QAM      20724
2     64-QAM      10112
3     256-QAM     5026
4     1024-QAM    2510
5     4096-QAM    1254
====  ==========  =================

The products and their rounding into the store formats are fixed in the QR
Arithmetic Specification. r~_pp saturates at 2^23 - 1 and r~_ij at the s24
range.

4.4 Store Entry
---------------

A store entry holds PERM, MOD, r~_pp for every position, r~_ij for i < j at
index j (j - 1) / 2 + i, Q1^H, and the tone's bin with its K and M
(section 4.5). No reciprocal or ratio is stored.

4.5 Tone Mode
-------------

Each tone is detected with a K and M of its own, chosen from its R diagonal.
The metric of a tone is the smallest stored r~_pp over its active positions:

  r_min = min over p = NSS_MAX - NSS to NSS_MAX - 1 of r~_pp.

It is taken from the values of the entry, after their rounding and
saturation, so it is a u23.6 value in the format of r~_pp. In level units
r~_pp is half the distance between neighbouring levels of position p at its
stage, so a threshold on r_min is a threshold on the signal-to-noise ratio of
the weakest layer, which the host forms from its N0. No square, ratio or
logarithm is computed.

The context's ADAPT bit, thresholds T_1 to T_3 (u23.6) and bin fields K_b and
M_b are its active adaptive registers (Interface Specification, section 7.6).
The bin of the tone is

  bin = the largest b from 1 to 3 with ADAPT set and r_min >= T_b, or 0 if
  there is none.

The thresholds need not be ordered. The tone's K and M are the context's
active K and M in bin 0 and K_b and M_b in bin b. Detection of a tone in bin
b is exactly the detection of sections 5 to 9 with K_b and M_b, and with
ADAPT clear it is the detection with the context's mode.

The QR unit's output stage decides the bin once per tone, from the active
registers of the tone's context, and writes the bin, K and M into the entry.
The commit of a write precedes its first tone into the QR unit and waits
until no tone of an earlier write of the context is left there (Interface
Specification, section 5.1), so those registers are constant while any tone
of the context is in the QR unit, and no field is carried with the tone for
the decision.

Every unit after the store takes K and M from the entry. The vector ingress
places the entry's K and M in the vector's slot fields in the cycle in which
the entry arrives, beside the entry itself, and the bin in its tag (bin 0 for
an error record). The
enumeration and selection of every stage (sections 6.1 to 6.4), the split
between K-best and zero-forcing layers, and the LLR unit's hypotheses
(section 7.1) take K and M only from those slot fields, and no unit after the
store reads the K or M of the context's mode. The ingress reads the active
mode only for fields that are the same for every tone of a context: NSS,
NRX, BASE, LENGTH, PED_SHIFT, N0_INV, the LLR and label fields and G. The slot count of a
vector is known at admission, before the entry is read, from the ingress's
own copy of each tone's count (Interface Specification, section 5.2), and
it equals the count that the entry's K gives.

5 Rotation
==========

The father terms of the root are c_p = Q1^H y for every position p, summed over
all NRX_MAX antennas:

  acc = sum over r = 0 to NRX_MAX - 1 of q_pr y_r (complex, exact)

  c = saturate_s26((acc + 2^9) >> 10) for Re and Im separately.

The lanes r at or above the tone's NRX contribute nothing, because their Q1^H
columns are exactly zero (section 4.2), so the rotation takes no NRX of its
own and y in those lanes may hold any value. The vector ingress still zeroes
those lanes, by the context's NRX at admission, so that an unknown value on an
ignored lane cannot reach a record in simulation.

The formats are listed in the table below for NRX_MAX of 8.

========================  ======  ========================================
Quantity                  Format  Note
========================  ======  ========================================
q_pr y_r, Re or Im        s34.16  Product of s18.16 and s16.0
Complex term, Re or Im    s35.16  Sum of two products
acc, Re or Im             s38.16  Sum of eight complex terms, exact
(acc + 2^9) >> 10         s28.6   Before saturation
c                         s26.6   Saturated
========================  ======  ========================================

A row of Q1^H produced by the QR decomposition is part of a row of a unitary
matrix, so its norm is at most 1 apart from rounding. By the Cauchy-Schwarz
inequality abs(Re c_p) and abs(Im c_p) are then at most ||y||, which is at most
sqrt(8 x 2 x 2^30) = 2^17 y LSB for full-scale input on eight antennas. The
range of c is 2^19 y LSB, so a decomposed entry never saturates, with a margin
of four. Any other Q1^H (any s18.16 values) can bring abs(acc) close to 2^20 y
LSB, and then c saturates to -2^25 or 2^25 - 1 after rounding, never wrapping.
The rule is the same for every NRX_MAX, and at NRX_MAX of 4 the sum is that of
the four-antenna design.

The root is a single survivor with PED 0.

6 Detection
===========

6.1 Enumeration
---------------

Let c be the father term of a parent on one axis of position p, r = r~_pp and
L = 2^B the number of levels. The first child is the exact slice

  a0 = clamp(2 k + 1, -(L - 1), L - 1), where k is the integer with
  2 k r <= c < 2 (k + 1) r.

The direction is delta = +1 if c >= r a0, else -1. The children follow in
Schnorr-Euchner order a0, a0 + 2 delta, a0 - 2 delta, a0 + 4 delta, a0 - 4
delta and so on, skipping levels outside the range, so that after one side is
exhausted the list continues on the other. At most K children are formed, and
at most L exist. This order is ascending in distance, and ties keep the order.

The slice is formed from exact comparisons of c with multiples of r, never
from an approximate quotient.

6.2 Increment
-------------

For a child at level a, with t = PED_SHIFT >> 1 and
s = 12 + (PED_SHIFT AND 1):

  e = c - r a (exact),

  m = abs(e) >> t,

  inc = min(PED_MAX, (m x m) >> s).

Any m of 2^16 or more gives PED_MAX, so m may be clamped to 16 bits. The
child's PED is min(PED_MAX, parent PED + inc). PEDs therefore never decrease
along a path, and each parent's list is sorted.

6.3 K-Best Layer
----------------

Each valid parent offers its first K children. The key of a candidate is its
validity (0 for valid) above its PED, and candidates are ranked by key, then
parent rank, then child rank, lowest first. The K lowest-ranked candidates
survive in that order, which is the parent rank for the next layer. Survivors
beyond the number of valid candidates are invalid.

The parents of the Re layer of a stage are the stage's input survivors, in
rank order (stage 1 has the root alone). The parents of the Im layer are the Re
survivors, and each offers the Im children of its own parent (the Im father
term does not depend on the Re decision) with its own PED added.

6.4 Zero-Forcing Layer
----------------------

Every valid parent, the root included, keeps exactly its first child a0, and
the order does not change. For each label bit j of the axis (j = 0 is the most
significant bit of the Gray label), the penalty is

  pen_j = inc(a_j) - inc(a0),

where inc is the increment of section 6.2 and a_j is the flipped level of bit
j. Penalties of label bits at or above B are zero. The increments of later
layers are held fixed in this approximation.

The flipped level a_j is the level nearest to a0 by level index whose label
bit j differs from that of a0. The levels with bit j equal to that of a0 form
a run of consecutive indices around a0, so a_j is one of the two levels just
outside that run. If only one of them exists it is taken. If both exist, the
one at the smaller index distance from a0 is taken, and at equal distances the
one on the side of c (above a0 if c >= r a0, below otherwise). Equal
distances do not arise with these labels, because every run inside the axis
has the even length 2^(B - j), but the side rule keeps the choice defined.

For the sign bit (j = 0) the flipped level is always the innermost level
across zero (-1 for a positive a0, +1 for a negative one), so its error is
abs(c) + r.

The rule gives the same penalty as a search for the flipped level of smallest
increment. Because c lies in the decision region of a0, or beyond the outer
level when a0 is clamped, a level at a larger index distance from a0 is never
nearer to c than one at a smaller distance, and inc is monotone in abs(e).

6.5 Update
----------

After a position p is decided with level (a_re, a_im), every later position i
(i < p) takes

  c_i,re = saturate_s26(c_i,re - r_re a_re + r_im a_im)

  c_i,im = saturate_s26(c_i,im - r_im a_re - r_re a_im)

with r = r~_ip, each computed exactly and saturated once.

6.6 Two-Slot Vectors
--------------------

A vector whose tone has K from 9 to 16 (section 4.5) occupies two slots.
Survivors 0 to 7 travel in the first slot and 8 to 15 in the second. The
results are those of sections 6.3 and 6.4 over all survivors of the vector,
exactly as if one slot carried them all.

7 LLR
=====

7.1 Max-Log
-----------

The candidates are the valid survivors after the last stage. For each active
position, axis and label bit j below B, every candidate offers its PED as a
hypothesis for the value of that bit in its own label. For a bit of a
zero-forcing layer, every candidate also offers min(PED_MAX, PED + pen_j) as a
hypothesis for the flipped value. L0 and L1 are the smallest hypotheses for the
values 0 and 1.

With both present, d = L1 - L0 and

  mag = (abs(d) x F + 2^23) >> 24,

  LLR = sign(d) min(mag, 2^(LLR_W - 1) - 1),

where F = N0_INV x LLR_SCALE. The LLR saturates if mag is above
2^(LLR_W - 1) - 1. With only L0 present the LLR is +min(CLIP, 2^(LLR_W - 1) - 1),
with only L1 present it is the negative of that, and either case counts as
clipped. A positive LLR favours bit value 0.

The hard decision of each bit is its value in the label of the candidate with
the lowest PED, the lowest rank winning a tie.

7.2 Labels and Order
--------------------

The level index of a is i = (a + L - 1) / 2 and its Gray label is
i XOR (i >> 1). The natural bits, the label map and the inversion follow the
Datca-MLD Interface Specification, section 7.5. The outputs of position p go
to stream PERM(p). Streams at or above NSS are zero.

The saturated and clipped counts of a record count natural bits of active
streams.

8 Latency
=========

The latency is one constant per build, the same for every mode and every bin,
and is read from the LATENCY register. S is the depth of one selection: the
merge levels ceil(log2(min(K_MAX, 8))), plus two (the wait for the second slot
and the fold) when K_MAX is above 8. The budget is given in the table below.

=========================================================================================  ==========
Part                                                                                       Cycles
=========================================================================================  ==========
Vector ingress (store address at admission, store read 3)                                  4
Rotation (NRX_MAX of 4 or less, or above 4)                                                4 or 5
Stage 1 (enumerate 8, gather 2, select S, update 2)                                        12 + S
Each later stage (enumerate 7 after 1 overlapped, select S, gather 2, select S, update 2)  11 + 2 S
LLR                                                                                        10
Output                                                                                     1
=========================================================================================  ==========

The rotation takes one cycle to register its inputs and one for the products
of Q1^H with the low and the high half of y, each with the Re or Im sum of its
two products. The antenna sums follow at two add levels a cycle, so they take
one cycle up to four antennas and two above. The last cycle joins the halves,
rounds and saturates.

The pairs of section 9.2 are formed beside the rotation and leave with its
root survivor, so they add no cycle. One cycle registers the inputs, one
selects each position's stream, takes the magnitude, sign and inversion of
every output bit and gathers the natural bits, one forms the products of the
magnitude with the low and the high half of G, and the last adds them with
the rounding. A rotation of five cycles has one more register behind the
selection. The second slot of a vector carries the pairs of its first.

Enumeration is one cycle of diagonal multiples, two slice cycles, the first
distance, two lane-distance cycles (the low and the high half of the sum, the
second also shifting towards PED units) and two square cycles, the second of
which also adds the parent PED and forms the key. The gather takes two cycles, one to
select each Re survivor's parent and one to add its PED to the parent's Im
list. The second gather cycle also selects the coupling terms of the Re level
and of the first child of the Im list, and both are subtracted, one per cycle,
during the Im selection. The Im level is a0 + 2 s, where a0 is that first
child and s an integer of magnitude at most K_MAX - 1. The first update cycle
selects 2 s r from multiples regenerated for it, and the second subtracts it
and saturates. Between stages the slot fields and the lattice run two cycles
ahead of the survivors. A stage registers its diagonal during the first update
cycle of the stage before and forms the diagonal multiples during the second,
so its slice starts in the cycle its survivors arrive.

The ingress registers the store address at admission, and the store returns the
entry three cycles later: one cycle in the port copies of the RAM wrapper, one
in the macros and one in the registered row select. Each slot of a two-slot
vector reads the entry. The tone's K, M and bin join the slot fields with the
entry and take no cycle. While the RAM of the output buffer holds no record, a
record goes straight into its prefetch queue and is valid on the record stream
in the next cycle.

The prior sums of the last stage's survivors trail them by one cycle (section
9.3). The LLR unit takes one cycle each for the labels with the sums of each
PED and its penalty bands, the totals and hypotheses, which add the prior sums
in the cycle they arrive, the keys with the minimum of each group of up to four
candidates, the last minimum of the slot, the merge of the two slots, the
difference, the quarter products of the scale, their sums into two half
products, rounding with saturation, and the label map.

The results per build are listed in the table below.

==========================================  ===  ===============
Build                                       S    Latency
==========================================  ===  ===============
Default (4 streams, 8 antennas, K_MAX 16)   5    100
Reduced (2 streams, 8 antennas, K_MAX 4)    2    49
4 streams, 4 antennas, K_MAX 16             5    99
==========================================  ===  ===============

9 A Priori Input
================

A vector with PRIOR set carries one a priori LLR L_A for each output bit
(Datca-MLD Interface Specification, section 5.4). The candidate list is formed
without priors, exactly as in section 6, so every selection and every
invariant of the list is unchanged. Priors enter only the LLRs and hard
decisions of section 7 through the prior cost of each candidate's labels, in
the max-log sense: a bit whose label value differs from the prior's hard
decision h costs abs(L_A), brought to PED units, and a bit that agrees costs
nothing. A vector with PRIOR clear has every P and h zero, and its record is
the record of section 7.

9.1 Prior Gain
--------------

The gain G converts LLR units into PED units. It is the inverse of the LLR
factor F = N0_INV x LLR_SCALE of section 7.1:

  G = min(2^18 - 1, floor(2^32 / F)), and G = 2^18 - 1 when F is 0.

G is u18.8, from 0 to 2^18 - 1. It is derived per context by the register
block at every write of N0 or LLR (Interface Specification, section 7.3) and
committed with the mode. The reset mode (N0 256, LLR_SCALE 16) gives F = 2^20
and G = 4096.

9.2 Costs of the Natural Bits
-----------------------------

For an active position p with stream s = PERM(p) and B = MOD(p) + 1, natural
bit n (0 to 2B - 1, section 7.2) takes its prior from the lowest output bit k
with MAP(k) = n:

  L = max(L_A(s, k), -(2^(LLR_W - 1) - 1)), negated when INV(k) is set,

and L = 0 when no output bit maps to n. Then

  h = 1 if L < 0, else 0,

  P = (abs(L) x G + 2^7) >> 8.

P is u17.0 in PED units, at most 130,048. Natural bit n is label bit j = n of
the Re axis for n < B and label bit j = n - B of the Im axis otherwise. Label
bits at or above B, every bit of an inactive position and every bit of a
vector with PRIOR clear have P = 0 and h = 0.

9.3 Prior Sum
-------------

The prior cost of level a on one axis of position p is

  cost(a) = sum over j < B of P_j for every j with Gray label bit j of a
  different from h_j.

Every survivor carries a prior sum S beside its PED: 0 at the root, and at
each stage the parent's S plus the costs of the Re and Im levels the stage
decides, saturated at PED_MAX. The terms are never negative, so S is the
exact sum over the decided layers clamped once at PED_MAX. S never enters a
selection key.

9.4 Totals and Hypotheses
-------------------------

The total of a final candidate is T = min(PED_MAX, PED + S). For a bit of a
K-best layer the candidate offers T as the hypothesis for its own label
value.

For label bit j of a zero-forcing layer, with best child a0 and flipped level
a_j (section 6.4),

  delta_j = cost(a_j) - cost(a0),

which is signed and counts every label bit in which a_j and a0 differ. The
penalty band carries

  b_j = PED_MAX if inc(a_j) = PED_MAX, else min(PED_MAX, pen_j + delta_j),

a signed value of 21 bits. The candidate offers, for the flipped value of
bit j,

  PED_MAX if T = PED_MAX or b_j = PED_MAX, else max(0, T + b_j) limited to
  PED_MAX.

A term built from a saturated PED, prior sum or increment therefore takes the
ceiling, so no difference of section 9.5 takes the sign opposite to that of
the exact totals. With every P zero, T is the PED, b_j is pen_j or, where
the flipped increment saturates, PED_MAX, and every hypothesis is that of
section 7.1.

9.5 Differences and LLRs
------------------------

L0 and L1 are the smallest hypotheses for the values 0 and 1 of a natural
bit, and d = L1 - L0 is its a posteriori difference. The side whose value
differs from h pays the bit's own P in every hypothesis, so the extrinsic
difference removes it:

  L0e = L0 - P if h = 1 and L0 < PED_MAX, else L0,

  L1e = L1 - P if h = 0 and L1 < PED_MAX, else L1,

  d_ext = L1e - L0e.

With EXT clear the LLR is formed from d, with EXT set from d_ext, by the
scale, rounding and saturation of section 7.1. A bit with only L0 or only L1
present gives plus or minus CLIP as in section 7.1 in both output modes, and
counts as clipped. The saturated and clipped counts follow section 7.2 for the
LLR that is sent.

9.6 Hard Decisions
------------------

The hard decision of a natural bit follows the sign of its a posteriori
difference d, in both output modes: 0 for d > 0 and 1 for d < 0. Where d is
zero or only one of L0 and L1 is present, it is the bit's value in the label
of the candidate with the lowest total T, the lowest rank winning a tie. A
zero-forcing hypothesis can fall below every candidate's total once delta_j
is negative, so the best candidate's own bit would then contradict the LLR.
With every P zero the rule gives the hard decisions of section 7.1.
