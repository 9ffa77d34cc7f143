=========================
Datca-MLD Test Plan
=========================

.. contents::
   :local:
   :depth: 2

1 Approach
==========

One transaction-level fixed-point model, written in Python from the Interface
and Algorithm Specifications, predicts every record bit for bit. The
SystemVerilog testbench replays the same stimulus through models of the
channel estimator, the demodulator source, an LDPC sink with random ready and
an APB host, and compares every record in order. NumPy and SciPy supply the
floating-point K-best, the exhaustive search and the QR checks, against which
the fixed-point model itself is tested. The QR unit and the selection network
also have testbenches of their own.

A test case is generated from a named scenario by the case writer. The
scenario names the build it needs, and its seed is derived from its name. The
default build is compiled once and every default-build case runs from that
binary by plusarg. Parameter corners run on small builds.

2 Accuracy Settings
===================

The accuracy runs use four streams on i.i.d. Rayleigh channels with CN(0,1)
entries and unit-energy symbols, with SNR = 10 log10(1 / N0), on four receive
antennas (4x4) and on eight (8x4). The settings and the SNR at which the
floating-point K-best gives a hard-decision BER nearest 1e-2 are fixed below.
They were measured with ``make snr`` (40,000 vectors per point on a 0.5 dB
grid) before any RTL was compared against them.

========  ==========  ==  =  ========  ==============================
Antennas  Modulation  K   M  SNR (dB)  Floating-point BER at that SNR
========  ==========  ==  =  ========  ==============================
4         64-QAM      8   2  20.0      9.62e-3
4         256-QAM     16  2  26.0      1.08e-2
8         64-QAM      8   2  12.5      1.14e-2
8         256-QAM     16  2  18.5      9.91e-3
========  ==========  ==  =  ========  ==============================

Each run uses 20,000 vectors. The fixed-point model passes when its BER is at
most 1.10 times the floating-point BER and the LLR signs agree on at least 99%
of the bits whose floating-point magnitude exceeds two LLR LSBs. The RTL is
then held to bit-exactness against the fixed-point model.

2.1 A Priori Input
------------------

The two four-antenna settings of the table above are also run with
consistent Gaussian priors on 20,000 vectors each, at LLR_SCALE 16, CLIP 127
and LLR_W 8. The a priori LLR of a bit is L_A = mu x + n, where x is +1 for
bit value 0 and -1 for bit value 1, and n is Gaussian with variance 2 mu. The
mean mu is set from the mutual information I_A through the J function,
J(sigma) = 1 - E[log2(1 + exp(-L))] for L of mean sigma^2 / 2 and variance
sigma^2, so mu = J^-1(I_A)^2 / 2. J is evaluated by Gauss-Hermite quadrature
of order 96 and inverted by bracketing. The priors of each I_A are drawn from
the seed of the name ``<scenario>/priors_ia<I_A>`` (``p`` for the decimal
point).

The priors are quantized to the record's LLR units before either model takes
them. One LSB is 16 / LLR_SCALE nats, and the value is rounded to the nearest
integer, a half away from zero, and saturated to plus or minus
2^(LLR_W-1) - 1. The floating-point K-best takes the same quantized values in
nats, so the figures measure the detector and not the quantization at the
port.

Mutual information is measured by histogram over every bit of every active
stream. The bins are one LSB wide and centred on the integers from -127 to
127. A floating-point LLR is taken in LSBs, rounded to the nearest bin, and
put in an end bin beyond the range. With p(l | x) the histogram of the LLRs
of the bits of value x, the measure is the sum over x and l of
p(l | x) log2(2 p(l | x) / (p(l | 0) + p(l | 1))) / 2.

The conditions are given in the table below. ``make prior-accuracy`` prints
every figure, and ``make model-test`` checks them.

=================================  ======================  ======================================
Figure                             I_A                     Condition
=================================  ======================  ======================================
BER of the a posteriori hard bits  0.5                     At most 1.10 times the floating-point
                                                           K-best's
LLR signs, a posteriori            0.5                     The same sign as floating point on at
                                                           least 99% of the bits whose
                                                           floating-point magnitude exceeds two
                                                           LSBs
LLR signs, extrinsic               0.5                     As for the a posteriori LLRs
Extrinsic mutual information       0, 0.25, 0.5, 0.75      Within 0.02 of the floating-point
                                   and 0.95                K-best's
Extrinsic mutual information       0.25 to 0.95            At least its value at the next lower
                                                           I_A
=================================  ======================  ======================================

2.2 Closed Loop
---------------

The closed loop runs over the project's own rate-1/2 quasi-cyclic LDPC code,
whose parameters are given below (dv/model/dmd_model/ldpc.py).

====================  ==========================================================
Parameter             Value
====================  ==========================================================
Base matrix           12 x 24, each entry a cyclic shift of the identity or zero
Lifting size          27
Block length          648 bits, the 324 information bits first
Information columns   Weight 3, column c in rows c, c + 3 and c + 7 modulo 12
Parity columns        One column of weight 3 (rows 0, 5 and 11, shifts 1, 0
                      and 1), then a dual diagonal of shift 0
Shifts                Drawn from the seed of ``ldpc_r12_z27_shifts`` and drawn
                      again until the lifted graph has no 4-cycle
Decoder               Flooding normalized min-sum, factor 0.75, at most 50
                      iterations, each codeword stopping once every check holds
====================  ==========================================================

Each codeword is interleaved by one permutation drawn from the seed of
``loop_interleaver_n648`` and carried by 27 vectors of four 64-QAM streams on
i.i.d. Rayleigh 4x4 channels, 24 bits a vector in natural order under the
identity label map. The first pass detects without priors at K 8, M 2,
LLR_SCALE 16 and CLIP 127, and the decoder takes the LLRs in nats. The
decoder's extrinsic output (its posterior less its input), quantized as in
section 2.1, is the prior of the second pass, which runs with EXT set, and
the second pass's LLRs are decoded again. The decoded BER of the information
bits after the second pass must be lower than after the first.

The SNR was fixed with ``make loop-snr`` before any RTL with priors was
compared against the model. The sweep runs the loop with 400 codewords a
point on a 0.5 dB grid from 12 to 20 dB and takes the point whose decoded BER
after the first pass is nearest 1e-2, in the code's waterfall. The setting
is given below.

==========  ==  =  ========  =========
Modulation  K   M  SNR (dB)  Codewords
==========  ==  =  ========  =========
64-QAM      8   2  15.5      400
==========  ==  =  ========  =========

The case prior_closed_loop_pass2 sends six codewords of this loop through
the detector, one tone of a context for each vector's channel. Its
information bits are drawn from the seed of ``prior_closed_loop_pass2/info``
and its channels and noise from that of ``prior_closed_loop_pass2``. The
vectors of the first pass have PRIOR clear. The decoder runs on the model's records of
that pass when the case is written, and the second pass sends the same vectors
with PRIOR set and the quantized extrinsic output as their priors. The second
pass is offered once every record of the first has left. Six codewords give
no BER, so the model tests ask only that, for the case's codewords, the
second pass decodes no worse than the first, after a first pass that leaves
some codewords in error, and that its hard decisions are better.

2.3 Adaptive K and M
--------------------

The adaptive setting runs on the vectors of the four-antenna 256-QAM row of
the accuracy table, whose K 16 and M 2 are the mode of bin 0. A tone whose
metric reaches the threshold of a bin is detected with the K and M of the
highest bin it reaches. A threshold is in the u23.6 format of r~_pp and
stands for a signal-to-noise ratio S = r~_pp^2 / N0 of the weakest layer, so
the host forms it from the N0 register value as
T = round(2^6 sqrt(N0) 10^(S / 20)). At 26 dB the N0 register holds 42142.
The setting is given below.

===  ======  =========  ==  =
Bin  S (dB)  Threshold  K   M
===  ======  =========  ==  =
1    -8      5230       8   2
2    0       13138      4   2
3    4       20823      2   3
===  ======  =========  ==  =

The setting was fixed with ``make adapt-sweep`` before any RTL was compared
against it. The sweep runs the floating-point K-best on 40,000 vectors of the
same channel, modulation and SNR, drawn in chunks of 5,000 from the seeds of
the names ``iid_256qam_4ss_26db/adapt_sweep/<chunk>`` (chunks 0 to 7), so
the accuracy run does not use the vectors that chose its setting. Each
tone's bin follows from the metric of its fixed-point QR entry, as in the
detector, and a vector takes two slots where its K is above 8 and one
otherwise.

The choice is made in two steps, each against the BER of fixed K 16 and M 2
on the same vectors. Bin 1 (K 8, M 2) is first used alone, with S on a 1 dB
grid from -12 to 3 dB, and the lowest threshold whose BER ratio is at most
1.04 is taken. Bins 2 and 3 are then placed above it: bin 2 with K 4, M 2 or
3 and S of 0 to 6 dB in 2 dB steps, and bin 3 with K 2, M 3 or 4 and S 2 or
4 dB above bin 2. Of these, the setting with the smallest mean K whose ratio
is at most 1.05 is taken, which keeps half of the allowed excess of 10% as
margin. The sweep's figures for the chosen setting and for fixed K and M are
given below.

=====================  ==========  ======  ==================  =====
Setting                Mean slots  Mean K  Floating-point BER  Ratio
=====================  ==========  ======  ==================  =====
Fixed K 16, M 2        2.000       16.00   1.097e-2            1.000
Fixed K 8, M 2         1.000       8.00    1.217e-2            1.110
Bin 1 alone at -8 dB   1.027       8.21    1.133e-2            1.033
Adaptive setting       1.027       4.35    1.147e-2            1.046
=====================  ==========  ======  ==================  =====

The accuracy run uses the 20,000 vectors of the 256-QAM row, and its
conditions are given below. ``make adapt-accuracy`` prints every figure
together with those of fixed K 8 and M 2, which have no condition, and
``make model-test`` checks them.

========================================  ===============================================
Figure                                    Condition
========================================  ===============================================
Mean slots per vector                     At most 1.5
Floating-point BER of the setting         At most 1.10 times that of fixed K 16 and M 2
Fixed-point BER of the setting            At most 1.10 times the floating-point BER of the
                                          setting
LLR signs of the setting                  The same sign as floating point on at least 99%
                                          of the bits whose floating-point magnitude
                                          exceeds two LSBs
========================================  ===============================================

3 Invariants
============

The invariants below are checked in the model tests and, where they are
visible at the ports, in the testbench.

===========================================================  ============================================
Invariant                                                    Where
===========================================================  ============================================
Each K-best layer keeps exactly the K smallest PEDs          Model tests
PEDs never decrease along a path                             Model tests
Full-coverage cases equal the fixed-point exhaustive search  Model tests, full_coverage_1ss, qpsk_2ss_k16
One record per accepted vector, in order, with its tag       Testbench scoreboard, bound checker
Record first valid at max(A + LATENCY, prior leave + 1)      Testbench (every run), four_ctx_throughput,
                                                             latency_every_mode, latency_mixed_slots
Vector waits set by the slot, hold and credit rules alone    Testbench, latency_mixed_slots,
                                                             credit_stall_recovery,
                                                             gen_edges_ready_drain_write
Every parent's child list is sorted by key                   Model, in every K-best layer
Zero-forcing flip rule equals the smallest-increment search  Model tests (sweep and every case)
Full coverage with priors equals the exhaustive search       Model tests, fixed-point max-log with priors,
                                                             both output modes
All-zero priors give the records of PRIOR clear              Model tests, testbench, at both EXT values
Priors leave the list (validity, PEDs, levels) unchanged     Model tests
Hard decisions follow the sign of the a posteriori LLR       Model tests
Differences keep the sign of the unclamped sums              Model tests, near-singular and full-scale
                                                             4096-QAM with the strongest priors
prior_tready high exactly when fewer than four beats held    Testbench (every run), prior_beat_timing
A beat is taken two cycles after its acceptance or later     Testbench (every run), prior_beat_timing
Every beat taken or dropped once, in order                   Testbench scoreboard and pairing, prior cases
A vector takes its tone's slots, or one when it reads no     Testbench, adapt_rate_mixed_bins,
entry                                                        adapt_error_records, adapt_prior_mismatch
No RAM read of the address written in the same cycle         Bound checker of the RAM wrapper, every
                                                             top-level and unit run
Every weak late-list entry older than every firm entry       Model tests, both pairing references
One prior fault gives the outcome stated for it              Model tests, 2,500 random single faults,
                                                             worked examples, prior cases
Faults four vectors apart each give that outcome, unless     Model tests, 5,000 random runs of two to
the traffic is named                                         four faults, two lost beats in rotating
                                                             packets
The named later fault is consumed by w, and w - 1 and w      Model tests, the runs of several faults,
join as firm entries                                         worked traffic
Two beats for no vector in a row give four PRIOR records,    Model tests, 1,600 random runs, two
and every later vector takes its own beat                    full-flow runs
===========================================================  ============================================

The prior pairing is checked in the model tests against two references
written from the list rules of the Interface Specification, section 5.4, one
at transaction level and one cycle by cycle. A fault is a lost, repeated or
wrong-tagged beat or a beat for a vector with PRIOR clear. A random run
carries one fault, or two to four faults, each placed where the statements of
that section have every vector take its own beat again after the fault
before it and at least four vectors with PRIOR set after the first vector of
that fault. The vectors with PRIOR set take two, three or four tags in turn
or distinct tags, in the runs of several faults also three tags in packets of
rotating order, and their LLRs are drawn per vector or per tag. A third of
the runs of several faults end in a stall after the last recovery, and the
beats of its vectors must all be dropped as late. Traffic that section 5.4
names is told from the traffic and the pairing kinds and drops, and it is
held to what the section states of it in place of the outcome of one fault.
The named traffic that recovers as one fault all the same is counted.

Section 5.4 states no outcome for two faults less than four vectors apart.
Two beats in a row that belong to no vector, sent for two vectors with PRIOR
clear or for none, are held to the outcome that the Design Review gives in
row S5 of section 13. The vectors v to v + 3 get PRIOR records and every
other vector takes its own beat. The two beats carry tags of no vector with
PRIOR set and differ in LLRs, and the vectors take two, three or four tags in
turn or distinct tags.
Both references must give the model's pairing and records on every run. The
seeds are named ``pairing_fault_<tree>``.

4 Test List
===========

The top-level cases are listed below with what each one shows.

=================================  ================================================================
Case                               Purpose
=================================  ================================================================
qpsk_1ss_smoke                     One stream QPSK end to end through every unit
paper_4ss_16qam_k6_m3              Reference setting: four streams, 16-QAM, K 6, M 3
full_coverage_1ss                  One stream with K at least the level count, exhaustive equality
qpsk_2ss_k16                       Two-stream QPSK at K 16, two-slot vectors, exhaustive equality
mixed_mod_2ss_swap                 Two modulations whose sort order swaps from tone to tone
m_full_depth                       Every layer zero-forcing, the root keeps one child
m_zero                             Every layer K-best
m_odd_1ss                          One stream half K-best, half zero-forcing
equal_peds                         Equal PEDs resolved by the tie rule
fullscale_4096qam                  Full-scale input at 4096-QAM, saturation without wrap
near_singular_floor_n0             Near-singular channel at the N0 floor
rank_deficient                     Rank-deficient channels
nss_below_max_unused_cols          NSS below NSS_MAX with nonzero unused columns
four_ctx_throughput                10,000 back-to-back vectors over four contexts, rate and latency
two_slot_throughput                K 9 to 16 at one vector every two cycles
ctx_rewrite_drain                  Context rewritten while its last vectors drain
stale_and_hold                     Stale records, hold expiry and the failed generation
empty_ctx_hold                     Vectors sent before the first commit are held
missing_tlast_next_gen             A write without tlast followed by the next generation's write
malformed_writes                   Each malformed channel write with traffic after it
arm_gen_mismatch                   An armed mode is not taken by a commit of another generation
arm_late_and_pending               ARM for a write pending behind a drain, late ARMs refused, clears
arm_commit_race                    ARM for the committing generation in the commit cycle (refused)
                                   and one cycle earlier, in the decision cycle (commit deferred,
                                   ARM taken), ARM for the next one in the commit cycle
vec_in_commit_cycle                Old-generation vector in the first beat's handshake cycle (taken),
                                   in the cycle after it and in the commit cycle of a drained context
                                   (held, then stale)
apb_errors                         Reset values, PSLVERR cases, N0 below the floor
reset_mid_traffic                  Reset between two phases of traffic, reset values read back
hiqam_4ss_positions                256-, 1024- and 4096-QAM at every stream position
zf_4096qam_outer_levels            4096-QAM zero-forcing layers with c at, inside and past the outer
                                   levels and at zero
latency_every_mode                 Latency of every record against LATENCY over every modulation,
                                   NSS 1 to 4, one- and two-slot K, M of 0 and full depth
drain_commit_cross_ctx             Arrival in DRAIN and a commit beside another context's admission
source_rule_cross_ctx              Writes of two contexts pass a write that waits for its tlast vector
source_rule_tlast_before_write     The next generation's tlast vector expires (HOLD) before its write,
                                   so the write after that one may start once it is READY
source_rule_prior_before_write     The same with PRIOR set on that vector and no prior beat, answered
                                   by a PRIOR record at the hold limit
commit_offset_sweep                A rewrite's first beat swept across a burst of old vectors and
                                   another context's vectors, then a reset and a write from the first
                                   cycle after it
latency_mixed_slots                One- and two-slot contexts back to back with a context held until
                                   its write is stored and an expiring hold, latency and wait of
                                   every vector
credit_stall_recovery              Every credit taken with the sink stalled, by one- and two-slot
                                   vectors, full rate after it, and a commit while the sink is stalled
reset_credits_holds                Reset with every credit taken, a held head vector and a failed
                                   generation, then expiries at a new limit and every credit again
gen_edges_ready_drain_write        Current, next and stale generations back to back to a context in
                                   READY, DRAIN and WRITE, with each outcome and wait
chan_full_store_rate               A write of every store entry with no source gap: commit, one
                                   beat per cycle, READY within four cycles per tone plus the QR
                                   latency, and one vector per entry
chan_four_ctx_back_to_back         Writes of four contexts with no gap between them, then one
                                   vector per tone of each
chan_rewrite_qr_wait               A context written again right behind its own write, whose commit
                                   waits for the QR unit while another context streams
chan_store_edges                   A range one entry past the store (refused), then ranges ending
                                   at the last entry and starting at entry 0, written back to back
chan_reset_mid_write               Reset while a write streams and another write's last tone is in
                                   the QR unit, then two writes from the first cycle after it
chan_error_cycles                  Each malformed write, a write refused at a tlast first beat and
                                   a write cut by another context's beat, with the NOCHAN answer
                                   and the cut-in commit timed
chan_first_beat_not_tone0          A write whose first beat is not tone 0, with nothing pending,
                                   behind a drain and behind tones in the QR unit
chan_cut_by_first_beat_not_tone0   An open write cut by another context's first beat at tone 1, at
                                   NRX 8 and 3: both errors timed by status, counter, state reads
                                   and NOCHAN answers in chosen cycles after the cutting beat
drain_end_commit_sweep             A rewrite's first beat swept cycle by cycle across the end of a
                                   drain, with the commit cycle and another context's admission
                                   checked in every cycle
reduced_qpsk_2ss                   Reduced build, two-stream QPSK
reduced_16qam_k4_m1                Reduced build, three contexts, K 4 and M 1
reduced_throughput                 Reduced build, rate and latency over four contexts
nrx_four_ctx_throughput            10,000 back-to-back vectors over four contexts of NRX 8, 4, 2
                                   and 1 at one slot, rate and latency of every vector
nrx_two_slot_throughput            The same four NRX at K 9 to 16, one vector every two cycles
nrx_ignored_lanes                  Random data in the ignored lanes of both ports, four contexts of
                                   NRX 1, 3, 5 and 7
nrx_unknown_lanes                  The same with unknown values (X) in the ignored lanes
nrx_drain_change                   NRX 4 to 8 at a rewrite behind a drain, with channel rows in lanes
                                   4 to 7 of its first beat, then back to 4 with random data there
nrx_invalid_commit                 Every NRX committed in turn, and NRX 0, above NRX_MAX, 15 and
                                   below NSS refused between them, with NOCHAN answers
nrx_legacy_mode                    Modes written as four-antenna software writes them, NRX never
                                   written, every antenna in use
nrx_fullscale_4096qam              Full-scale channels and vectors on all eight antennas,
                                   saturation without wrap
nrx_rank_deficient                 Rank-one and rank-two 8 by 4 channels
nrx_full_coverage                  K covering every leaf on eight antennas, exhaustive equality
nrx_chan_full_store_rate           A write of every store entry on eight antennas at one tone per
                                   four cycles, with the cycles of chan_full_store_rate
nrx_reset_mid_traffic              Reset with vectors of three contexts of NRX 8, 5 and 3 in flight,
                                   then a write and vectors from the first cycle after it
apb_strobes_and_holes              Writes with some strobes low and PPROT set, unmapped reads
                                   (PSLVERR, data 0), ARM and W1C with PSTRB[0] low
irq_raise_mask_clear               irq for each STATUS source, masked, unmasked and cleared, one
                                   cycle after each write
status_w1c_same_cycle              A STALE event in the cycle of its W1C write (kept) and one cycle
                                   earlier (cleared)
cnt_clear_same_cycle               CNT_CLEAR in the cycle of an admission event, counted records
                                   of vectors admitted before the clear
store_overlap_states               Range overlap with a READY context refused, with an EMPTY one
                                   and with its own range accepted, and the overlap edge
arm_gen_reuse                      A write that reuses G_w keeps the active mode, ARM cleared by a
                                   commit three generations on and by a failed armed write, and a
                                   clear ARM kept and never taken
commit_defer_by_apb                A first beat placed so that a read, a refused write, an LLR
                                   write of another context, an N0 write's cycle 77 and a refused
                                   N0 fall in its decision window, with the commit cycle of each
arm_write_error_same_cycle         ARM writes in the cycle of a first-beat error (checked against
                                   the failed generation) and one cycle before it (cleared)
inflight_edges                     The in-flight count of STATE read at chosen cycles of a burst,
                                   on both sides of A + LATENCY, also with the sink stalled
hold_limit_write_edges             HOLD_LIMIT raised under a held vector, and dropped to 0 one and
                                   two cycles before the count reaches it, then ARMs of every
                                   generation on a context that only expired
n0_write_commit_copy               An armed commit in cycle 77 of an N0 write (old N0 copied) and
                                   decisions on cycles 77 and 78 (commit in cycle 80, new N0)
llr_write_commit_copy              An armed commit in cycle 41 of an LLR write (old LLR_SCALE,
                                   CLIP and EXT copied) and decisions on cycles 41 and 42 (commit
                                   in cycle 44, new values), with PRIOR vectors of every
                                   generation and PRIOR_GAIN read after each write
hold_expiry_write_error_race       A first-beat error in the cycle of a hold expiry and in the
                                   cycle after it, which leaves the write's generation failed
hold_expiry_commit_race            Commits of the expiring context two and three cycles after its
                                   hold expiry, with a vector of the expired generation answered
                                   NOCHAN in the commit cycle, and another context's commit in the
                                   expiry cycle and the one after it
cnt_records_cycle                  CNT_RECORDS read with cycle 2 two, three and four cycles after a
                                   record leaves (count before, after, after)
cnt_wrap_deposit                   CNT_VECTORS and CNT_RECORDS deposited just below 2^32 by the
                                   testbench and wrapped by five vectors
prior_four_ctx_every               10,000 vectors over four contexts at one slot, every one with
                                   PRIOR set and its beat, EXT set on two contexts, one vector a
                                   cycle and the latency of every record
prior_four_ctx_mixed               As prior_four_ctx_every with PRIOR set on about half the vectors
prior_two_slot_every               As prior_four_ctx_every with K from 9 to 16, one vector every
                                   two cycles
prior_two_slot_mixed               As prior_two_slot_every with PRIOR set on about half the vectors
prior_random_gaps                  1,500 vectors of two contexts, 70% with PRIOR set, and an idle
                                   cycle before 40% of the beats
prior_beat_timing                  Beats ahead of their vectors until the FIFO is full and a fifth
                                   waits, a beat offered with its vector, and beats offered 1, 2,
                                   3, 8 and 40 cycles after their vectors
prior_tuser_mismatch               A beat of another context, tone or generation in place of a
                                   vector's own, in mid-packet and in place of the tlast beat:
                                   the vector that meets it refuses it, the next vector with
                                   PRIOR set consumes it and that vector's own beat is dropped
                                   as late, with a vector of another context and PRIOR clear
                                   between the two
prior_repeated_beat                A beat sent twice in mid-packet: the next vector consumes the
                                   copy, which repeats the beat ahead of it, and its own beat is
                                   dropped as late
prior_lost_beat_mid                A beat lost in mid-packet: its vector refuses the next beat,
                                   which the next vector then takes
prior_lost_beat_end                The tlast beat of a pass lost with HOLD_LIMIT 64: the vector
                                   expires without a beat, joins the late list and leaves the
                                   generation current, and the next pass is detected
prior_lost_tlast_beat              160 PRIOR vectors of context 0 (NSS 1, QPSK, K 1, M 0, 32
                                   tones), in packets of four on tones 4(p mod 8) to
                                   4(p mod 8) + 3, one a cycle with the beats ahead and
                                   HOLD_LIMIT 500, the beat of tone 3 with prior_tlast never sent:
                                   the vector of tone 3 alone is answered PRIOR
prior_repeated_tlast_beat          As prior_lost_tlast_beat with that beat sent twice: the
                                   vector of tone 4 alone is answered PRIOR, and the vector of
                                   tone 5 waits a cycle for the late beat to drop
prior_lost_beat_no_hold            As prior_lost_tlast_beat over 12 packets with HOLD_LIMIT 0:
                                   every vector is answered, tone 3 alone PRIOR
prior_interleaved_lost_beat        240 PRIOR vectors each of contexts 0 (packets of four) and 1
                                   (packets of three) on 4 tones, interleaved one a cycle in a
                                   seeded order, the ninth beat lost in mid-packet with a beat of
                                   the other context before the next beat with prior_tlast: the
                                   ninth vector alone is answered PRIOR
prior_stall_owed_beats             Six PRIOR vectors on tones 0 to 5 that expire under HOLD_LIMIT
                                   24 while the prior source waits, then HOLD_LIMIT 0, their six
                                   beats late and the beats of 12 more vectors: the six expiries
                                   alone are answered PRIOR, the context stays READY, and the six
                                   late beats are dropped, two by the owed count and four by the
                                   late list
prior_two_extra_beats              As prior_lost_tlast_beat with PRIOR clear on the vectors of
                                   tones 4 and 5 and a beat sent for each: the vectors of tones 6
                                   to 9 are answered PRIOR, and the vector of tone 10 waits four
                                   cycles for their late beats to drop
prior_wrong_tag_next               24 PRIOR vectors (NSS 2, 16-QAM, K 4, M 1) one a cycle with the
                                   beats ahead and HOLD_LIMIT 500, the third beat sent with the
                                   fourth vector's tag: the third vector alone is answered PRIOR,
                                   the fourth is detected with the third's a priori LLRs, and its
                                   own beat is dropped as late
prior_repeat_two_tones             80 PRIOR vectors of one context (NSS 1, QPSK, K 1, M 0, 2 tones)
                                   on tones 0 and 1 in turn, one a cycle with the beats ahead and
                                   HOLD_LIMIT 500, the eighth beat sent twice: the ninth vector
                                   alone is answered PRIOR, its own beat is dropped as late, and
                                   every other vector is detected with its own beat
prior_repeat_two_contexts          As prior_repeat_two_tones with contexts 0 and 1 (8 tones each,
                                   at bases 0 and 16) in turn on tone 5, each vector a packet
prior_repeat_half_prior            As prior_repeat_two_tones on 4 tones in packets on tones 0 to 3
                                   with PRIOR set on tones 0 and 2 alone: the ninth PRIOR vector
                                   alone is answered PRIOR, and its late beat drops while a vector
                                   with PRIOR clear is accepted
prior_repeat_two_orders            As prior_repeat_two_tones on 4 tones in packets on tones 0, 1,
                                   2, 3 and 1, 3, 0, 2 in turn, the seventh beat sent twice: the
                                   eighth vector alone is answered PRIOR
prior_extra_beat_clear_vector      As prior_repeat_two_tones on 3 tones in packets on tones 0, 1
                                   and 2, with a vector of tone 1 and PRIOR clear after the first
                                   packet and a beat sent for it: PRIOR vectors 3 and 5 (from 0)
                                   are answered PRIOR, vector 4 is detected with the extra beat's
                                   LLRs, the beats of 4 and 5 are dropped as late, and every later
                                   vector is detected with its own beat
prior_lost_beat_then_expiry        As prior_repeat_two_tones with the beat of PRIOR vector 5 lost
                                   and vector 20 expiring without a beat while the prior source
                                   idles: vectors 5 and 20 alone are answered PRIOR, the late
                                   beat of 20 is dropped, and every other vector is detected with
                                   its own beat
prior_lost_beat_then_expiries      As prior_lost_beat_then_expiry with vectors 20 to 22 expiring,
                                   the third pushing the oldest weak entry out of the full list:
                                   vectors 5 and 20 to 22 alone are answered PRIOR and the beats
                                   of 20 to 22 are dropped
prior_lost_beats_four_apart        81 PRIOR vectors of one context (NSS 1, QPSK, K 1, M 0, 3 tones)
                                   in packets on tones 0 1 2, 1 2 0 and 2 0 1 in turn, random
                                   priors, the beats of PRIOR vectors 4 and 8 lost: vectors 4 and
                                   8 alone are answered PRIOR, no beat is dropped, and every other
                                   vector is detected with its own beat
prior_lost_beats_four_apart_k4     As prior_lost_beats_four_apart at K 4
prior_lost_beats_eight_apart       As prior_lost_beats_four_apart_k4 with the beats of 4 and 12
                                   lost: vectors 4 and 12 alone are answered PRIOR
prior_lost_beat_then_wrong_tag     As prior_lost_beats_four_apart_k4 with the beat of 8 sent
                                   with the tag of 9 instead of lost: vectors 4 and 8 alone are
                                   answered PRIOR, 9 is detected with the LLRs of 8, its own beat
                                   is dropped as late, and every other vector is detected with
                                   its own beat
prior_wrong_tag_ends_alternation   As prior_lost_beats_four_apart_k4 with the beat of 8 sent
                                   with the tag of 6 instead of lost: of vectors 0 to 8, vectors
                                   4 and 8 alone are answered PRIOR, and vectors 0 to 7 other
                                   than 4 are detected with their own beats
prior_error_records                PRIOR vectors answered RANGE, STALE, HOLD and NOCHAN, each
                                   taking its beat, between detected vectors, an expiry that
                                   refuses a beat of another tone (PRIOR record, generation
                                   failed) and a NOCHAN vector behind it that consumes that beat
                                   (PRIOR record)
prior_zero_equals_clear            The same vectors with PRIOR clear and with all-zero priors,
                                   with EXT clear and set
prior_ext_and_app                  The same vectors and priors (true, random and contrary) as
                                   a posteriori and as extrinsic LLRs
prior_zf_contrary                  The strongest priors against the sent bits, and random extreme
                                   priors, with every layer but one zero-forcing, in both modes
prior_saturation                   Full-scale 4096-QAM channels and vectors, near-singular
                                   channels at the N0 floor and LLR_SCALE 255, with priors of
                                   +127, -127 and -128
prior_exhaustive                   K covering every leaf with M 0 (2 streams of QPSK and 1 of
                                   16-QAM at K 16, 1 of QPSK at K 4 on the reduced build), priors
                                   set and clear, in both modes
prior_ext_drain_rewrite            EXT, LLR_SCALE and CLIP changed for a rewrite armed in a drain,
                                   with the next generation's PRIOR vectors held behind it and
                                   their beats queued
prior_reset_mid_traffic            Reset six cycles after the 30th vector with four beats queued,
                                   then a prior beat offered from the first cycle after reset
prior_closed_loop_pass2            Both passes of six codewords of the closed loop (section 2.2)
                                   at its setting, the second with EXT set and the decoder's
                                   priors from the model's first-pass records
=================================  ================================================================

Each case writes its beats with the NRX of their write, and the testbench
fills the lanes at or above it with zero or, in nrx_ignored_lanes and
nrx_drain_change, with random nonzero data. In nrx_unknown_lanes those lanes
carry X, and every record must still be known and equal to the model's. The
expected records come from the beats without that data, so the records of
these cases are the ones that zero lanes give. The first beat of the wide write in nrx_drain_change
is accepted while the vectors of the narrow packet are still in flight, so the
context is in DRAIN and the beat is registered before the commit that sets
NRX to 8. The case checks that lanes 4 to 7 of that beat are nonzero.
The cases nrx_two_slot_throughput, nrx_fullscale_4096qam, nrx_rank_deficient
and nrx_full_coverage run on the default build only. They have no stress run,
and neither have nrx_four_ctx_throughput, nrx_chan_full_store_rate and
nrx_reset_mid_traffic, which measure rate or cycles or reset at a barrier.

The prior rate cases and prior_beat_timing have no stress run, because they
measure rate or place beats in chosen cycles. The other prior cases also run
with random sink stalls and source gaps, and the gaps of the prior source
then follow ``+src_gap_pct``. Their records do not depend on when a beat
arrives, because a vector with PRIOR set waits for its beat, and the hold
limit of these cases is 0 or far above any wait for a beat that the source
gaps cause. In prior_lost_beat_end the missing beat never comes, and in
prior_stall_owed_beats the prior source sends nothing until six vectors have
expired, and the host writes HOLD_LIMIT 0 before the beats follow.
The model gives the pairing of every vector to the testbench, which checks
``prior_tready`` and the age of each beat taken.

The pairing cases (prior_tuser_mismatch, prior_repeated_beat,
prior_lost_beat_mid, prior_lost_beat_end, prior_lost_tlast_beat,
prior_repeated_tlast_beat, prior_lost_beat_no_hold,
prior_interleaved_lost_beat, prior_stall_owed_beats, prior_two_extra_beats,
prior_wrong_tag_next, the five recovery cases and the five three-tone cases
below, prior_error_records and adapt_prior_mismatch) state which vectors
the rules of the Interface Specification, section 5.4, answer PRIOR and how
many late beats are dropped behind each vector with PRIOR set. The case
writer fails when the model's PRIOR records or drops are others, and each
case reads CNT_PRIOR against the number of PRIOR records once every record
is in, except where prior_wrong_tag_ends_alternation states less (below).
prior_lost_tlast_beat, prior_repeated_tlast_beat, prior_lost_beat_no_hold,
prior_interleaved_lost_beat, prior_two_extra_beats and prior_wrong_tag_next
offer their vectors back to back, each taking one slot, and check the span
from the first acceptance to the last: one cycle per vector, plus one for each
late beat dropped while a vector waits. The interleave of
prior_interleaved_lost_beat is drawn from the seed ``prior_interleave_peony``,
which places a beat of the other context between the lost beat and the next
beat with prior_tlast. The case writer of prior_wrong_tag_next also fails
unless the fourth vector's LLRs differ from those that its own beat would
give.

The recovery cases prior_repeat_two_tones, prior_repeat_two_contexts,
prior_repeat_half_prior, prior_repeat_two_orders and
prior_extra_beat_clear_vector send 80 vectors at NSS 1, QPSK, K 1 and M 0
back to back under HOLD_LIMIT 500, with the beats ahead, and check the span
in the same way, where a drop costs no cycle when a vector with PRIOR clear
is accepted in its cycle. Their neighbouring vectors with PRIOR set take
only two to four tags in turn, so a copy or an extra beat matches a later
vector. Each case writer also fails unless every vector with PRIOR set that
is not answered PRIOR is detected with the a priori LLRs of its own beat,
or, for vector 4 of prior_extra_beat_clear_vector, with those of the extra
beat. A pairing without the repeat mark and the weak entries of the late
list fails them, because from a few vectors after the fault to the end of
the traffic its vectors take other vectors' beats or PRIOR records.
prior_lost_beat_then_expiry runs the same traffic as prior_repeat_two_tones
with one lost beat and, later, one expiry without a beat, and checks the same
records and LLRs without the span. A pairing whose late drop stops at an older
weak entry fails it. prior_lost_beat_then_expiries has three expiries in
a row, the third of which pushes a weak entry out of the full list. The bound
checker compares the owed count of a pairing that owes a beat for that entry
with the reference and fails it.

The three-tone cases prior_lost_beats_four_apart,
prior_lost_beats_four_apart_k4, prior_lost_beats_eight_apart,
prior_lost_beat_then_wrong_tag and prior_wrong_tag_ends_alternation send
81 vectors in the same way as the recovery cases. In each, the beat of
vector 4 is lost and vectors 4 to 7 carry two tones in turn, so the late
list holds weak entries when vector 8 meets its beat. Four cases place
their second fault at vector 8, and prior_lost_beats_eight_apart places it
at vector 12, after vector 8 has emptied the list. At K 1 a record does not
depend on the priors, so the records show the beat that a vector takes
only at K 4, which keeps every leaf, and every three-tone case but
prior_lost_beats_four_apart runs at K 4. The recovery cases run at K 1, so
for them the beat that each vector takes is checked in the model alone,
and the testbench sees it only through the statuses and the cycles in which
beats leave the FIFO. The first four cases place their second fault where
the Interface Specification, section 5.4, states the outcome of a single
fault, and are checked like the recovery cases. The wrong tag of
prior_lost_beat_then_wrong_tag is that of vector 9, not that of vector 6,
two before vector 8, which ends the alternation, and its case writer also
fails unless the record of vector 9 differs from the one that its own beat
would give.
prior_wrong_tag_ends_alternation sends the beat of 8 with the tag of 6, the
traffic that section 5.4 names for a second fault. Its PRIOR records and
LLRs are checked against that section up to vector 8 alone, and its drops
and later records against the model alone, with no span. The case writer of
each fails when a beat of its stream repeats the one before it. A pairing
that lists the vectors that consume beats equal to weak entries as firm
entries, or that takes a beat equal to any weak entry as suspect, fails
prior_lost_beats_four_apart, prior_lost_beats_four_apart_k4 and
prior_lost_beat_then_wrong_tag.

Three of the drop rules each have a case that fails under a pairing
without the rule. In prior_stall_owed_beats the first two late beats equal no
entry of the late list and are dropped by the owed count alone. In
prior_two_extra_beats four vectors join the list before the first late beat
arrives, which a shorter list would lose. In prior_wrong_tag_next the vector
that consumes a refused beat matching it joins the list, which drops its own
beat.

Every case also runs with the sink's ready at random (``+sink_ready_pct``) and
with random source gaps (``+src_gap_pct``), except where it measures rate or
latency and except arm_commit_race and vec_in_commit_cycle. These place an APB
access or a vector and a first channel beat in chosen cycles. In
arm_commit_race the beat's handshake cycle is two cycles before the first
access cycle of the ARM write, so the commit, three cycles after the
handshake, falls in the write's second access cycle. Its second write moves
the ARM one cycle earlier, into the decision cycle, which defers the commit.
In vec_in_commit_cycle the vector is offered in the handshake cycle, in the
cycle after it or in the commit cycle. The expected records and responses
follow from that alignment, which the model is given as an order of the two
operations. The reset cases assert reset in mid-traffic and check an access in
the first cycle after reset ends. The case reset_mid_traffic also runs from
six random initial states (``top-random-1`` to ``top-random-6``), in which
every register and memory of the design starts at a random two-state value
drawn from the run's seed.

The case commit_offset_sweep also places a first channel beat in chosen
cycles, so it has no stress run either. Context 0 is READY with no vector in
flight, and the host has armed a new mode for its next generation. A burst
then offers an old vector of context 0 and a vector of context 1 in turn, one
per cycle, and the first beat of context 0's next write is accepted at an
offset from the burst's first vector. The offset takes every cycle from -4 to
8 and from LATENCY - 4 to LATENCY + 4, and every eighth cycle between. From
offset 0 on, the first beat falls in the burst, so each old vector finds the
one before it still in flight and is admitted, and the commit waits for the
drain. At a negative offset the first old vector is offered in the commit
cycle or later, so it is held and every old vector of the burst becomes a
STALE record. The new generation's vectors follow the burst and are held
through the drain and the write under a hold limit of 16, which must not
expire. The case ends with a reset and a second phase that writes context 0
and offers its vectors from the first cycle after the reset.

The cases latency_mixed_slots, credit_stall_recovery, reset_credits_holds and
gen_edges_ready_drain_write offer their vectors back to back and give the
wait of every vector that the slot, hold and credit rules fix (section 6 of
dv/tb/README.rst). A vector behind a one-slot vector waits no cycle, and one
behind a two-slot vector waits one. A head vector of a context with no write
expires after exactly HOLD_LIMIT cycles, and a vector of the same generation
right behind it waits one cycle, because the failed generation holds only from
the second cycle after the expiry. An error record takes one slot whatever
the K of its context, so the vector after one waits no cycle. With the sink
stalled, exactly D_OUT = LATENCY + 4 vectors are accepted, whatever their
slots. The vector after the last credit must be accepted in the first cycle
in which a credit is back, the second cycle after the first record leaves, so
a credit that comes back late fails the run as one taken early does. A vector
stops being in flight once its record is in the output buffer, so in
credit_stall_recovery a context also commits and admits its next generation
while the sink is stalled. The case gen_edges_ready_drain_write places the
next write's first beat in a burst of context 0's vectors, so it has no stress
run either.

The cases named chan also time the events of the channel port, so they have
no stress run. Each one sends every write with no gap between its beats and
checks the cycles between handshakes and admissions, as the testbench's
barriers record them. The rules are given in the table below, for a write of L tones
whose first beat is accepted in cycle h and whose last beat is accepted in
cycle t. N is NSS_MAX, R is NRX_MAX, and Q is the QR latency
19 R + 2 ceil(R / 4) + 40 N - 7.

==========================  ==================================================
Event                       Cycle
==========================  ==================================================
Commit, nothing waits       h + 3, when the second beat is accepted
Last beat, default build    h + 4L + 1, one beat per cycle after the commit
Last beat, reduced build    At most h + 3 + N - 2 + 4 (L - 1)
Next write's first beat     t + 1 in the default build, at most t + 4 in the
                            reduced build
READY                       At least t + Q + 2, and at most h + 3 + N - 2 +
                            4 (L - 1) + Q + 6
Write error at beat b       A waiting vector of the write answered NOCHAN in
                            b + 2
tlast on the first beat     NOCHAN answer in h + 5, after the commit in h + 3
Commit after a cut          h + 4, where h is the beat that cuts the other
                            context's write
==========================  ==================================================

READY is seen as the admission of a vector of the context that waits at the
head of the vector stream. The interface gives the store write from the
cycle in which a tone enters the QR unit, but not that cycle itself, so the
READY bounds take it one or two cycles after the handshake of the tone's last
beat, with a frame wait of up to three cycles. In chan_rewrite_qr_wait the
second write of a context commits in the cycle in which the first write
becomes READY or one cycle later. The two error cases leave a source gap
before each write that must not wait, so that no earlier tone or vector
delays its commit. Every record of every case is compared with the model, and
each case reads every entry of each complete write at least once.

The commit, ARM, admission and hold rules do not depend on the build, so the
cases in the table below also run on the reduced build, under the same name
with the prefix ``reduced_`` (``top-small-reduced_arm_commit_race``, for
example). Their modes are fitted to that build, with NSS at most 2, K at most
4 and M at most 2 NSS, and their store ranges fit in 128 tones. The channel
cases run on both builds too, and on the reduced build chan_full_store_rate
writes all 128 entries. The three cases named reduced in the test list run
on the reduced build only, and every other case on the default build only.

=================================  =============  =============
Case                               Default build  Reduced build
=================================  =============  =============
arm_gen_mismatch                   yes            yes
arm_late_and_pending               yes            yes
arm_commit_race                    yes            yes
vec_in_commit_cycle                yes            yes
source_rule_cross_ctx              yes            yes
drain_commit_cross_ctx             yes            yes
stale_and_hold                     yes            yes
empty_ctx_hold                     yes            yes
commit_offset_sweep                yes            yes
latency_mixed_slots                yes            yes
credit_stall_recovery              yes            yes
reset_credits_holds                yes            yes
gen_edges_ready_drain_write        yes            yes
chan_full_store_rate               yes            yes
chan_four_ctx_back_to_back         yes            yes
chan_rewrite_qr_wait               yes            yes
chan_store_edges                   yes            yes
chan_reset_mid_write               yes            yes
chan_error_cycles                  yes            yes
chan_first_beat_not_tone0          yes            yes
chan_cut_by_first_beat_not_tone0   yes            yes
drain_end_commit_sweep             yes            yes
nrx_four_ctx_throughput            yes            yes
nrx_ignored_lanes                  yes            yes
nrx_unknown_lanes                  yes            yes
nrx_drain_change                   yes            yes
nrx_invalid_commit                 yes            yes
nrx_legacy_mode                    yes            yes
nrx_chan_full_store_rate           yes            yes
nrx_reset_mid_traffic              yes            yes
apb_strobes_and_holes              yes            yes
irq_raise_mask_clear               yes            yes
status_w1c_same_cycle              yes            yes
cnt_clear_same_cycle               yes            yes
store_overlap_states               yes            yes
arm_gen_reuse                      yes            yes
commit_defer_by_apb                yes            yes
arm_write_error_same_cycle         yes            yes
inflight_edges                     yes            yes
hold_limit_write_edges             yes            yes
n0_write_commit_copy               yes            yes
hold_expiry_write_error_race       yes            yes
hold_expiry_commit_race            yes            yes
cnt_records_cycle                  yes            yes
cnt_wrap_deposit                   yes            yes
llr_write_commit_copy              yes            yes
prior_four_ctx_every               yes            yes
prior_four_ctx_mixed               yes            yes
prior_two_slot_every               yes            no
prior_two_slot_mixed               yes            no
prior_random_gaps                  yes            yes
prior_beat_timing                  yes            yes
prior_tuser_mismatch               yes            yes
prior_repeated_beat                yes            yes
prior_lost_beat_mid                yes            yes
prior_lost_beat_end                yes            yes
prior_lost_tlast_beat              yes            yes
prior_repeated_tlast_beat          yes            yes
prior_lost_beat_no_hold            yes            yes
prior_interleaved_lost_beat        yes            yes
prior_stall_owed_beats             yes            yes
prior_two_extra_beats              yes            yes
prior_wrong_tag_next               yes            yes
prior_repeat_two_tones             yes            yes
prior_repeat_two_contexts          yes            yes
prior_repeat_half_prior            yes            yes
prior_repeat_two_orders            yes            yes
prior_extra_beat_clear_vector      yes            yes
prior_lost_beat_then_expiry        yes            yes
prior_lost_beat_then_expiries      yes            yes
prior_lost_beats_four_apart        yes            yes
prior_lost_beats_four_apart_k4     yes            yes
prior_lost_beats_eight_apart       yes            yes
prior_lost_beat_then_wrong_tag     yes            yes
prior_wrong_tag_ends_alternation   yes            yes
prior_error_records                yes            yes
prior_zero_equals_clear            yes            yes
prior_ext_and_app                  yes            yes
prior_zf_contrary                  yes            yes
prior_saturation                   yes            yes
prior_exhaustive                   yes            yes
prior_ext_drain_rewrite            yes            yes
prior_reset_mid_traffic            yes            yes
prior_closed_loop_pass2            yes            no
nrx_soak_seed_amber                yes            yes
nrx_soak_seed_birch                yes            yes
mix_soak_seed_heath                yes            yes
mix_soak_seed_iris                 yes            yes
=================================  =============  =============

The reduced build has no run of prior_closed_loop_pass2. Its two streams and
K_MAX of 4 cannot carry the loop's four 64-QAM streams at K 8, and a loop cut
down to them would no longer be the closed loop of section 2.2.

On the reduced build nrx_four_ctx_throughput sends 2,000 vectors, and the
antenna counts of the NRX cases are fitted to the build's NRX_MAX: the four
contexts of a rate case take NRX_MAX, half of it rounded up, 2 and 1, and
nrx_drain_change goes from min(4, NRX_MAX - 1) to NRX_MAX. NSS is cut to the
context's NRX.

The builds with other stream and antenna counts (streams/antennas, on the
reduced build's K_MAX, TONES and LLR_W) run the cases below, named with the
build first (``top-antenna-ss4_rx5_nrx_drain_change``, for example). Each is
chosen for what the build changes.

=========  ==============================================================
Build      Cases
=========  ==============================================================
1/1        nrx_four_ctx_throughput, nrx_invalid_commit, nrx_legacy_mode,
           nrx_chan_full_store_rate (32-bit ports, NRX above 1 refused)
2/3        nrx_four_ctx_throughput, nrx_invalid_commit, nrx_drain_change,
           nrx_ignored_lanes (three rows in one array element)
4/5        nrx_four_ctx_throughput, nrx_invalid_commit, nrx_drain_change,
           nrx_chan_full_store_rate (a second element with one row)
4/4        nrx_four_ctx_throughput, nrx_invalid_commit, nrx_legacy_mode,
           nrx_rank_deficient (the four-antenna design)
1/8        nrx_four_ctx_throughput, nrx_ignored_lanes, nrx_drain_change,
           nrx_fullscale_4096qam (one stream on eight antennas)
=========  ==============================================================

Every one of these builds also runs prior_four_ctx_mixed, with its prior
beats in the build's own width.

The soak cases nrx_soak_seed_amber and nrx_soak_seed_birch also run on the
4/5 and 1/8 builds. Each draws its stimulus from the seed in its name. Four
contexts stream vectors at random NRX, modes, K and label maps, with range,
stale and tlast vectors, source gaps, sink stalls and every credit taken now
and then. Eight rounds each rewrite one context in one of three ways: behind
the tlast vector of its packet, twice back to back with one generation, or
as an unarmed write cut short by an early tlast, followed right behind the
NOCHAN answer to its tlast vector by the write of the next generation. In
the last two the commit must fall no earlier than the store write of a tone
that is still in the QR unit. About one write in seven is refused for its
NRX.

Each round also sets a nonzero HOLD_LIMIT, from 1 up to the top of the field,
and in most rounds one to three vectors of the next generation wait for a
write that the channel source starts only after they are answered. The head
vector then expires as a HOLD record after a wait of exactly HOLD_LIMIT
cycles, or longer only while the output buffer is short of credits, and the
rest answer NOCHAN. Every other vector of a new write is offered only once
that write has committed, so it is never held while its count advances and
the limit decides no other record. Longer seeds of 100 rounds run by hand,
with their words in ``DMD_NRX_SOAK_SEEDS`` (see dv/tb/tb.mk).

The mixed soak cases mix_soak_seed_heath and mix_soak_seed_iris run six
rounds of the antenna soak with the a priori input and per-tone adaptive K
and M added. Each write also draws ADAPT, thresholds T1 to T3, the K and M
of bins 1 to 3, EXT and the share of its vectors that set PRIOR. Most
thresholds sit exactly at a tone metric of the model's QR of the write, one
LSB above or below one, or at a quantile of the metrics, and the others at
0, at 0x7F_FFFF or anywhere below twice the largest metric. Three sets in
ten are sorted, and the rest keep the order in which they were drawn. One
channel in ten is scaled up by 3 to 10 and often saturates, so that its
metrics reach the upper bits of the thresholds.

A refused write has an invalid NRX, ADAPT set with one bin whose K is 0 or
above K_MAX or whose M is above 2 NSS, or a store range that overlaps the
active range of a context that is not EMPTY. A write with ADAPT clear may
carry such bins and is accepted. One round in five first writes an ARM
whose generation is not ahead of the last write's, which must be refused.

The prior source sends one beat per vector with PRIOR set, in order, and
the model pairs them. About three vectors with PRIOR set in a hundred have
a fault instead: the beat is lost, sent twice or replaced by a beat of
another context, tone or generation. About one vector with PRIOR clear in a
hundred is given a beat of its own tag, which no vector expects. A fault is
placed only where four vectors with PRIOR set follow it before the next
expiry or the end of the stream, with tags that differ from each other and
from the fault's, and faults are four such vectors apart. A lost, wrong or
extra beat is also not placed where the beat that it brings to the head
repeats the beat sent before it, in tag and LLRs, as all-zero priors on one
tag can, because the pairing rules then take it for the copy of a repeated
beat. Every late beat has then left and the late list is empty before an
expiring vector waits. A vector that expires with PRIOR set joins the late list, so such an expiry
is drawn only while fewer than four of them have followed the last vector
that took a beat, and a vector whose tag equals one of them keeps PRIOR
clear. No beat is then owed, and the first vector with PRIOR set after an
expiry takes its own beat and empties the list. The case writer checks that
the model answers PRIOR exactly the vector of each lost beat, the vector
that meets the copy of each repeated beat, the two vectors that meet each
other fault and every vector that expires without a beat. Because a
vector that waits for its beat counts towards HOLD_LIMIT in any state of
its context, a round either lets its vectors set PRIOR under a
limit of 0 or of at least 16 LATENCY, or draws the antenna soak's limits
and expiries with PRIOR clear. The host writes a reachable limit only once every PRIOR vector has
been accepted. In two expiries in five the head vector sets PRIOR and the
prior source holds its next beat back until the vector is answered, so the
vector expires after exactly HOLD_LIMIT cycles as a PRIOR record without a
beat, and its generation does not fail.

The shadow NRX, ADAPT, BINS and PRIOR_GAIN are read after each programming,
and the active MODE, NRX and adaptive copies whenever a write has settled.
Before each credit stall, and in two of the other rounds in five, the
streams wait until every record is out and every live context is READY.
Then 8 to 40 vectors with PRIOR clear are sent back to back, and they must
be accepted in as many cycles as the slots that the K of their tones' bins
give, so a slot count left by an older write shows. The host may then read
every counter, the bin counts and STATUS, and clear the counters and STATUS
bits. The case sets no prior gaps, so the plain runs keep every pace and
span check. Longer seeds, and runs at the K_MAX 8 corner, are started by
hand (dv/tb/README.rst, section 8).

The detector has one clock domain and one reset, so every reset run tests
that reset alone. The runs that assert it are listed below.

======================================  ======================================================
Run                                     Reset and what follows it
======================================  ======================================================
top-reset-reset_mid_traffic@620         In phase 1, with vectors and an open write in flight,
                                        then phase 2 from the first cycle after the reset
top-reset-four_ctx_throughput@3000      At full rate over four contexts
top-reset-stale_and_hold@700            With held and stale vectors
top-reset-commit_offset_sweep@2000      In a drain, with a commit pending and old vectors in
                                        flight, then phase 2 from the first cycle after it
top-reset-nrx_four_ctx_throughput@3000  At full rate over four contexts of NRX 8, 4, 2 and 1
top-reset-prior_four_ctx_mixed@3000     At full rate with prior beats queued
top-case-prior_reset_mid_traffic        With four prior beats queued, then a prior beat
                                        accepted on the third edge after the release (also
                                        on the reduced build)
top-case-reset_mid_traffic              Between phases, with a write left open, then phase 2
top-case-commit_offset_sweep            Between phases, after the sweep, then phase 2
top-case-reset_credits_holds            In a sink stall, with every credit taken, a held head
                                        vector and a failed generation, then phase 2 from the
                                        first cycle after it
top-case-chan_reset_mid_write           At the cycle given by the case, halfway through the
                                        time in the QR unit of one write's last tone, while
                                        the next write streams, then phase 2 from the first
                                        cycle after it (also on the reduced build)
top-case-nrx_reset_mid_traffic          LATENCY / 2 cycles after the 120th vector of three
                                        contexts of NRX 8, 5 and 3, with records in flight,
                                        then phase 2 from the first cycle after it (also on
                                        the reduced build)
top-reset-adapt_rate_mixed_bins@3000    At full rate among one- and two-slot vectors of every
                                        bin over four adaptive contexts
top-reset-adapt_reset_mid_traffic@1200  In phase 1, among one- and two-slot vectors of two
                                        adaptive contexts with a third armed, then phase 2
                                        from the first cycle after it
top-case-adapt_reset_mid_traffic        LATENCY / 2 cycles after the 151st vector of the same
                                        traffic, then phase 2 (also on the reduced build)
top-random-1 to top-random-6            reset_mid_traffic from a random initial state
======================================  ======================================================

In every phase of every case the testbench starts a read of ID in the first
access cycle after the reset and checks its wait states. A phase whose channel
stream begins with a beat (phase 2 of reset_mid_traffic, of
commit_offset_sweep, of reset_credits_holds, of nrx_reset_mid_traffic and of
chan_reset_mid_write, and phase 1 of chan_reset_mid_write) checks that the beat is accepted on the third
edge after the release. In chan_reset_mid_write that write then commits three
cycles after its first beat, because no tone from before the reset is left in
the QR unit. Vectors offered from the first cycle after a reset are held,
because every context is EMPTY, and their records are checked once the write
is stored. In reset_credits_holds the reset falls three D_OUT cycles into a
sink stall. After it, a vector of the generation that failed before the
reset, offered from the first cycle, and the head vectors of two other
contexts each expire after exactly the new HOLD_LIMIT, and a second stall
again takes exactly D_OUT vectors.

4.1 Per-Tone Adaptive K and M
-----------------------------

The cases of the adaptive bins are listed below. Each one sets ADAPT, the
thresholds and the bins in the shadow before the ARM of its write, and ends
with STATUS, the counters and CNT_BIN0 to CNT_BIN3 of every context read
against the model.

=================================  ================================================================
Case                               Purpose
=================================  ================================================================
adapt_threshold_edges              A tone's metric equal to each of T1 to T3, and the same tones
                                   with every threshold one LSB above, at four and two streams
adapt_unordered_thresholds         Decreasing, rotated and equal thresholds, and an unused T3 at
                                   0x7F_FFFF, on one channel written to four contexts
adapt_rate_mixed_bins              10,000 vectors over four contexts, every bin in every packet,
                                   one- and two-slot tones interleaved with the sink always ready
adapt_rate_mixed_bins_prior        As adapt_rate_mixed_bins with PRIOR set and a beat on every
                                   vector, EXT set on two contexts
adapt_bin_extremes                 Bins at K of 1 and K_MAX and at M of 0 and 2 NSS, and two pairs
                                   of bins with equal K and M whose records and counts differ only
                                   by bin
adapt_near_singular                Near-singular channels at the N0 floor, T1 at 0 on one context
                                   and one LSB above the weakest tone's metric on the other
adapt_drain_rewrite                A context rewritten with new thresholds and bins, then with
                                   ADAPT clear, each setting written while the vectors of the
                                   write before are detected and committed at the end of a drain
adapt_error_records                RANGE, STALE, HOLD and NOCHAN records between two-slot vectors
adapt_prior_mismatch               Lost beats on one- and two-slot tones, a packet whose second
                                   beat is for an unused tone (refused, then consumed by the next
                                   vector), and a RANGE vector whose beat is lost
adapt_reset_mid_traffic            Reset among one- and two-slot vectors, every adaptive register
                                   read back 0 after it, then a context at its reset mode and one
                                   with new bins
adapt_invalid_commit               Bins with K of 0, K above K_MAX, M above 2 NSS and the fields'
                                   top values refused with ADAPT set, the same bins accepted with
                                   ADAPT clear, and the active copies read after every write
adapt_registers                    Reset values, field masks, strobes, refused writes, the
                                   unmapped offsets 0x38 and 0x3C, commits with and without ARM,
                                   the bin counts and CNT_CLEAR
adapt_reset_every_register         Every adaptive register of all four contexts read 0 right after
                                   reset, at power-on and after a reset among vectors of four
                                   committed contexts with counts in every bin, other shadows and
                                   pending ARMs
adapt_floor_metric                 Zero-column tones at the smallest metric, against thresholds of
                                   0, 1, the metric and one LSB above, one metric on a rounding tie
adapt_full_scale_metric            The largest metric of full-scale channels against thresholds of
                                   2^23 - 1 and 2^23 - 2, the metric and one LSB above
adapt_slot_first_ready             The vector of tone LENGTH - 1 accepted in the first READY cycle,
                                   with the wait behind it, over rewrites that change its slots
adapt_cnt_bin_cycle                CNT_BINb read on either side of a record's count, and CNT_CLEAR
                                   in the cycle of the send event and one cycle before it
=================================  ================================================================

A case places a metric exactly at a threshold by computing the metric of
every tone with the model's QR from the beats that the write sends, and by
taking its thresholds from those metrics. adapt_threshold_edges lists the
channel's distinct metrics in order and takes those a quarter, a half and
three quarters along as T1 to T3, so each of these tones lies in the bin of
its threshold,
and repeats the write on a second context with every threshold one LSB
higher, where each falls to the bin below. The other cases set their
thresholds at the quartiles of the tones' metrics, so that every bin holds
tones.

No tone can have a metric of 0 or of 2^23 - 1. A zero column keeps r~_pp at
SIGMA x 2^6 scaled by its D, so at the N0 floor of 16 the smallest metric is
5 (4096-QAM), and 40 for 64-QAM, which is 39.5 rounded up. The column norm
bound of the QR Arithmetic Specification (section 3) keeps every metric
below 6.64 x 10^6. The largest that the model gives, 6,631,784, is reached
by one QPSK stream whose every sample is -2^15 on both parts, on eight
antennas at an N0 of 2^32 - 1. adapt_floor_metric and
adapt_full_scale_metric therefore place these two metrics at their
thresholds.

A vector that reads its entry takes two slots when its tone's K is 9 to 16
and one slot otherwise, and every vector that reads no entry takes one. The
rate cases offer their vectors back to back and give the wait of each, one
cycle behind a two-slot vector and none behind a one-slot one. They also
check that the span from the first to the last acceptance equals the slots
of every vector but the last, so the total cycles equal the sum of the slots.
adapt_slot_first_ready does the same behind a vector held until its write is
READY, and checks that it is accepted within the window of the first READY
cycle that the channel cases use. These cases and adapt_cnt_bin_cycle have no
stress run. Every bin of adapt_error_records takes two slots,
so a detected vector delays the next one by a cycle and an error record
delays it by none. In adapt_prior_mismatch a vector that refuses or
consumes a beat that does not match takes its tone's slots, and the RANGE
vector takes one. The other adaptive cases also run
with random sink stalls and source gaps.

Every adaptive case also runs on the reduced build with the prefix
``reduced_``, where every bin takes one slot and the rate cases send 2,000
vectors. The K_MAX 8 corner build (two streams, 128 tones) has no slot table
and runs adapt_rate_mixed_bins, adapt_threshold_edges, adapt_bin_extremes
and adapt_invalid_commit, named with the prefix ``k8_``. Their bins are
fitted to the build as the reduced cases are, so with ADAPT set every vector
takes one slot.

After the reset of adapt_reset_mid_traffic the testbench reads ID in the
first access cycle, and the case reads every adaptive register of three
contexts right behind it. Context 0 is then written from the first cycle
with its reset mode, so its records carry bin 0. adapt_reset_every_register
reads the adaptive registers of all four contexts right behind the
testbench's opening reads, after power-on and after its reset. The cases that never set
ADAPT show that every record with ADAPT clear is unchanged apart from its
bin field of 0.

5 Unit Tests
============

The unit testbenches are listed below.

=========  =========================================================================
Unit       Checks
=========  =========================================================================
QR         Bit-exact against the model's QR, tolerance against the floating-point QR,
           also with random rows at or above NRX forced past the front into the array.
           Bin, K and M at thresholds equal to and one LSB above a metric on a
           rounding boundary, a negative level and levels of 2^23 - 2 and above
           beside a T3 of 2^23 - 1, the last two with diagonal words forced into
           the output stage. Formal proof of the output stage's bin, K and M
           against the stored diagonal
Selection  Independent sort, ties, saturated and invalid keys, every K, formal proof
Stage      Enumeration, zero-forcing penalties and update against the model, and
           prior sums and penalty bands with random priors against a reference
           that follows each survivor to its parent, at K_MAX of 16, 4 and 2
Enumerate  Lane keys, slice and flip penalties of one parent axis against the model
Channel    Registers, ARM rule, access timing, framing, errors, commits, states
Vector     Admission, credits and rotation against the model. LLRs against a
           reference written from the specification (equal to the model without
           priors), with random and consistent priors in both output modes,
           saturated totals and bands, and contrary zero-forcing priors
Prior      Pairs of every position against a reference of the prior cost, in the
           rotation's output cycle: every modulation, NSS below NSS_MAX, label maps
           with repeated and missing entries, inversions, -2^(LLR_W-1), G of 0, 1
           and 2^18 - 1, error records, and other data on the second slot's inputs
Checker    Source rule of the top checker on offer and on acceptance, both sides,
           with tlast vectors accepted before, with and after their own write
=========  =========================================================================

The channel testbench draws every random choice from its case seed
(``+chan_seed``), and the prior gain testbench draws its random operands from
``+gain_seed``, so a failing seed replays exactly under any simulator seed.
``unit-chan`` runs case seed 1 on the default, reduced, one-stream and
four-antenna builds, and ``unit-chan-seeds`` runs a few more named seeds on
each (``unit-chan-small-seed-353`` and the like). A range of seeds is run by
hand with ``make unit-chan-soak``, which lists every failing run.

6 Cover Points
==============

The cover points below are collected in the testbench.

* Every modulation at every stream position, and every NSS.
* K of 1, K_MAX, and one- and two-slot vectors back to back.
* M of 0, odd M, and M equal to 2 NSS.
* Every record status and every context state seen by an arriving vector.
* A commit in the same cycle as an admission of another context.
* A held vector at the head while another context commits.
* Credits exhausted with the sink stalled.
* A saturated LLR and a clipped LLR.
* Every NRX from 1 to NRX_MAX committed, seen on a tone entering the QR unit.
* A context's NRX changed at a commit from its previous write, and at a commit
  that ended a DRAIN.
* A commit refused for NRX 0, for NRX above NRX_MAX and for NRX below NSS.
* A prior beat accepted in the first cycle after reset, a beat refused while
  the FIFO is full, and a beat with tlast.
* A prior beat and a PRIOR vector accepted in one cycle, a PRIOR vector
  accepted while ``prior_tready`` is low, and a PRIOR vector waiting with no
  beat offered.
* A PRIOR vector accepted right after a vector with PRIOR clear.
* A PRIOR record, and a PRIOR record with tlast.
* A refused beat kept at the head, a refused beat consumed, a late beat
  dropped, and the late beat of a vector that expired without one.
* A repeated beat consumed by a vector it does not match, a refused beat
  consumed by a vector it matches, and a weak entry pushed out of a full list
  by an expiry.
* A beat equal to the oldest entry of the late list, a weak one, consumed by
  a vector it matches and by a vector it does not match, a refusal while the
  list holds weak entries, and a head beat equal to a weak entry that is not
  the oldest.
* A record with status OK in every bin, and a one-slot and a two-slot vector
  in every bin.
* A tone whose metric equals T1, T2 and T3 of its context.

The cover points inside the datapath are counted by the model tests over
the prior cases and are listed below.

=========================================================================
Cover point
=========================================================================
A prior sum and a total at PED_MAX
A band at PED_MAX from a saturated increment, and a negative band
A hard decision that differs from the bit of the lowest-total candidate
An extrinsic side left at PED_MAX
=========================================================================
