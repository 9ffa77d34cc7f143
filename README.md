# Datca-MLD

Datca-MLD is a soft-output K-best MIMO detector for one to four spatial streams
on one to eight receive antennas, QPSK through 4096-QAM per stream. It accepts one
received subcarrier vector per clock and returns max-log bit LLRs and hard
decisions for each, in order, with its tag. A vector can carry a priori LLRs
from an LDPC decoder, so that detection and decoding run in turns on one
channel, and then returns a posteriori or extrinsic LLRs. K and M can follow
each tone's channel, so that well-conditioned tones take less of the shared
pipeline. It is written in synthesizable SystemVerilog for one 575 MHz clock
in ASAP7.

```
 APB4 ----> dmd_regs --(modes, prior gain, commit, counters, irq)-----------------+
                                                                                  |
 channel --> dmd_chin --> dmd_qrd --> dmd_chst (1R1W store) --+                    |
                                                              | entry              |
 vector ---> dmd_vin --------------(read)---------------------+                    |
 prior ----> (FIFO, pairing)                                                      |
                |                                                                 |
                v                                                                 |
             dmd_rot --> stage 1 --> stage 2 --> stage 3 --> stage 4 --> dmd_llr --> dmd_out --> record
             dmd_apri      ^  |        ^  |        ^  |        ^         ^  ^  ^        |
                |          |  +--------|--+--------|--+-- penalty bands -+  |  |        |
                +----------+-----------+-----------+----- (P, h) pairs -----+  |        |
                +----------------- tags, LLR modes (side line) ----------------+        |
                ^                                                                       |
                +-------------------- credits, in-flight counts ------------------------+

 dmd_qrd:   dmd_qrd_front (masking at NRX, norms, sort), ceil(NRX_MAX / 4)
            dmd_qrd_pe elements per state row, dmd_qrd_out (level units, Q1^H,
            the tone's bin, K and M, the slot bit to dmd_vin)
 dmd_stage: dmd_ked (dmd_kmult, one dmd_kenum with its dmd_zfl per parent axis,
            two dmd_ksel, dmd_kupd with dmd_candgen for the couplings),
            survivors carry their prior sums from stage to stage into dmd_llr
 dmd_vin:   dmd_vin_prior (prior port register, FIFO, drop), slot bit per
            context and tone
```

## Features

- One to four streams, QPSK to 4096-QAM per stream, K from 1 to 16 and M
  zero-forcing layers set per context at run time.
- One to eight receive antennas, set per context by its NRX register. Lanes
  at or above NRX are ignored on both input streams.
- MMSE-sorted QR decomposition of the tall stacked matrix by CORDIC Givens
  rotations, folded into one array element per four incoming rows, one tone
  every four cycles at every NRX, into a 2,048-tone channel store shared by
  four contexts.
- Exact Schnorr-Euchner enumeration from a two-step radix-8 slice, with one
  lane set per parent axis shared by the K-best children and the zero-forcing
  bit flips, and level multiples made once per stage.
- Per-tone adaptive K and M: with ADAPT set, each tone falls into one of four
  bins by the smallest diagonal entry of its R, against three thresholds per
  context, and is detected with its bin's K and M. A tone with K up to 8 takes
  one slot at any K of the context's other tones. Records carry the bin, and
  detected vectors are counted per context and bin.
- A single-stage-per-level merge network with a fixed tie rule.
- Max-log LLRs with zero-forcing counter-hypotheses, clipping, noise scaling,
  Gray labels with programmable bit order and polarity.
- A priori LLRs on a prior stream paired with the vectors that set PRIOR,
  through a four-beat FIFO at one beat per cycle, with a tag check. A beat
  that does not match is refused once, a beat equal in tag and LLRs to the
  beat before it is taken for a repeat, and the late beats of vectors answered
  without their own are dropped, so the streams pair again after a lost,
  repeated or wrong beat, a beat for a vector with PRIOR clear or a stalled
  prior source, also after such faults one after another, with contexts
  interleaved or not. The candidate list is formed without priors, and each
  candidate's prior sum enters the totals, the zero-forcing counter-hypotheses
  and the hard decisions, with a posteriori or extrinsic LLRs selected per
  context (EXT).
- Generation-tagged channel, vector and prior streams, shadowed modes
  committed at packet boundaries with a checked ARM generation, error records
  instead of stalls, counters and interrupt.

## Ports and Registers

The ports of `dmd_top` are summarised in the table below, and
`doc/interface.rst` section 3 gives them in full.

| Port group | Direction | Contents |
|---|---|---|
| `clk`, `rst_n` | in | One clock, active-low reset with a two-flop release |
| APB4 (`apb_*`) | slave | Registers, 12-bit byte address |
| Channel (`chan_*`) | AXI4-Stream in | One column of H per beat, 32 x NRX_MAX bits, context, tone and generation in tuser |
| Vector (`vec_*`) | AXI4-Stream in | y, 32 x NRX_MAX bits, context, tone, generation and PRIOR in tuser |
| Prior (`prior_*`) | AXI4-Stream in | A priori LLRs of one vector, 12 x NSS_MAX x LLR_W bits in the record's LLR layout, tlast per packet |
| Record (`rec_*`) | AXI4-Stream out | LLRs and hard decisions, tag, status, packet statistics and the tone's bin |
| `irq` | out | Level interrupt |

The registers are summarised in the table below (`doc/interface.rst`
section 7).

| Registers | Contents |
|---|---|
| Global (0x000 to 0x04C) | ID, BUILD, LATENCY, CTRL, STATUS, IRQ_ENABLE, HOLD_LIMIT and 32-bit counters, CNT_PRIOR among them |
| Per context (0x100 + 0x40 c) | Shadow MODE, N0, LLR (scale, clip, EXT), labels, store range, NRX and ARM; state, derived noise terms and the prior gain G; active copies and the context's vector count |
| Adaptive, per context (0x200 + 0x40 c) | Shadow ADAPT, thresholds T1 to T3 and the K and M of bins 1 to 3; active copies and the counts of detected vectors per bin |

The specification is in `doc/`: `interface.rst` (ports, formats, registers),
`algorithm.rst` (every number of the datapath), `qrd.rst` (QR arithmetic),
`test_plan.rst` and `design_review.rst`. The register header is
`include/dmd_regs.h`.

## Build Parameters

The build is set by the macros `DMD_NSS_MAX` (1 to 4), `DMD_K_MAX` (2 to 16),
`DMD_TONES` (64 to 2,048), `DMD_LLR_W` (5 to 8) and `DMD_NRX_MAX` (NSS_MAX to
8). The default build is 4, 16, 2,048, 8 and 8. `make pnr` runs at reduced
size from the same configuration and SDC: two streams, K_MAX of 4, a 128-tone
store and eight antennas. The reduced build is too large for one layout run on
the project's machines, so `make pnr` lays it out unit by unit, with the QR
unit's front, array elements and output stage as units of their own. `make
synth` times the full size bottom-up, unit by unit with the same split of the
QR unit, and then as one design. Besides the default and reduced builds, the
builds of one stream on one antenna, two on three, four on five, four on four
(the ports of release 1.0) and one on eight are linted and run a case set
(`make top-test-antenna`).

## Running

The test command is:

```
make check
```

It runs `lint`, `elab`, `test` and `mutants` in turn, with `coverage` and
`formal` started beside them, each with as many parallel jobs as the machine
has cores, and ends with a tally of the targets that passed. The case folders
that `test` and `coverage` both read are written first, by `make tb-cases` in
one make, and no check writes them again (`dv/tb/README.rst`, section 2).
Setting `CHECKS_BESIDE=` runs the six targets one after another.

The release runs below were made on commit 98654e2, whose files other than
the documents are those of this README's commit. Each started from a fresh
clone with an empty build folder, an empty home folder and an environment
holding only `CI=true` and the search path `/usr/local/bin:/usr/bin:/bin`, so
that Debian's Python 3.13 came first. Its pip refused to install, so every
`.ci/run` set up `build/venv`. The 8-core machine was shared with other
engineers' runs throughout, with load averages from about 15 to over 300, so
the times are longer and vary more than on an idle machine. CPU times were
not measured. The three runs of `.ci/run` are listed below, with the time of
each target in seconds.

| Run | Result | tb-cases | lint | elab | test | mutants | coverage, beside | formal, beside | make check | Wall |
|---|---|---|---|---|---|---|---|---|---|---|
| 1 | 6 passed, 0 failed | 68 | 290 | 4 | 857 | 123 | 1,137 | 194 | 1,342 | 1,350 |
| 2 | 6 passed, 0 failed | 57 | 207 | 3 | 441 | 85 | 637 | 153 | 793 | 803 |
| 3 | 6 passed, 0 failed | 65 | 141 | 2 | 335 | 84 | 478 | 81 | 627 | 634 |

In each of them `test` passed 306 model tests with the 2 expected failures,
every unit test and 253 top-level runs, `coverage` reached 97.5% of lines,
96.8% of branches and 71 of 71 cover points, and `mutants` killed 36 planted
faults and passed with 7 surviving, as its table lists them.

`make test` was then run three times in the same way, from fresh clones and
empty build folders, with its jobs at twice the core count (`make -k -j 16
test JOBS=16 TEST_JOBS=16 TB_JOBS=16`) and the Python of the first run's
`build/venv`. The model tests set the time of each (402, 933 and 649 s). In
all six runs each of the 190 case folders was written once, by `tb-cases`.
The runs are listed below.

| Run | Result | Wall, seconds |
|---|---|---|
| 1 | exit 0: 306 model tests passed with 2 expected failures, every unit test and 253 top-level runs passed | 403 |
| 2 | exit 0: 306 model tests passed with 2 expected failures, every unit test and 253 top-level runs passed | 935 |
| 3 | exit 0: 306 model tests passed with 2 expected failures, every unit test and 253 top-level runs passed | 653 |

On the RTL with per-tone adaptive K and M, `.ci/run` passed in the same way
from a fresh clone of commit 5f29603 (release 1.3, whose files other than
this README are those of the tag): 6 of 6 targets in 26.9 minutes, with 357
model tests passed and the 2 expected failures, every unit test and 293
top-level runs, while layout jobs shared the machine. After the review
cleanup and the new tests, a run of the same kind on commit ab9f3f6 failed
its coverage target, because three coverage exclusions named lines that the
cleanup had split into several. The exclusions were made to follow them, and
`.ci/run` from a fresh clone of commit da992e0, whose files other than this
README are those of this README's commit, passed 6 of 6 targets in 16.2
minutes (tb-cases 67, lint 188, elab 4, test 585 and mutants 116 seconds in
turn, coverage 700 and formal 132 seconds beside them): 373 model tests
passed and the 2 expected failures, every unit test, 312 top-level runs,
coverage 97.6% of lines, 97.2% of branches and 86 of 86 cover points, 42
planted faults killed and 35 formal tasks.

With the pairing of the prior stream whose weak late-list entries follow the
refused-beat reading, `.ci/run` passed 6 of 6 targets in 24.7 minutes from a
fresh clone of commit 40961dc, whose files other than the documents are those
of this README's commit, in the same environment (tb-cases 76, lint 203, elab
3, test 1,069 and mutants 133 seconds in turn, coverage 1,137 and formal 342
seconds beside them): 449 model tests passed and the 2 expected failures,
every unit test, 373 top-level runs, coverage 97.7% of lines, 97.3% of
branches and 97 of 97 cover points, 49 planted faults killed with 7 surviving
as the table lists them, and 35 formal tasks.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall on the shipped builds and on the corners whose generate blocks differ from theirs, slang on every build and corner |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Model tests, unit testbenches, top-level cases and random-initial-state runs |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator |
| `make formal` | SymbiYosys proofs at small builds |
| `make mutants` | The planted faults of the table, each run against the test that should catch it |
| `make snr` | Floating-point BER sweep that fixed the accuracy SNRs |
| `make loop-snr` | Closed-loop sweep of detection and LDPC decoding that fixed the closed-loop SNR |
| `make prior-accuracy` | Accuracy with consistent Gaussian priors: BER, sign agreement and extrinsic mutual information against floating point |
| `make adapt-sweep` | Floating-point sweep of thresholds and bins that fixed the adaptive K and M setting |
| `make adapt-accuracy` | Accuracy of the adaptive setting: mean slots, BER against fixed K 16 and K 8, floating and fixed point |
| `make unit-chan-soak` | The channel unit testbench over a range of case seeds at chosen builds, run by hand (`dv/unit/chan/unit.mk`) |
| `make mutants-equiv` | The equivalence proofs of the surviving planted faults (`mutants-equiv-controls` runs planted faults that must fail them) |
| `make synth` | Bottom-up synthesis of the default build and one timing run of the whole design |
| `make synth-unit UNIT=dmd_stage STAGE=2` | One unit alone, with the same port budgets as in `make synth` |
| `make pnr` | Every unit of the reduced build through synthesis, layout, sign-off and equivalence, one summary line each (`PNR_TOP=<unit> PNR_PARAMS="STAGE=2"` lays out one unit) |
| `make pnr-gates` | The reduced netlist in the simulator: one top-level case and a reset from unknown state |

`.ci/run` installs what the flow needs and runs the test command. Where the
first Python on the search path is the distribution's own, whose pip refuses
to install packages, it installs numpy, scipy and pytest into a virtual
environment under `build/venv` that also sees the distribution's packages, and
make runs that interpreter. The
testbench is described in `dv/tb/README.rst`, the proofs in
`dv/formal/README.rst` and the planted faults in `dv/mutants/mutants.tsv`. The
tools that run each step, and how synthesis and layout are run, are described
in `tools/README.rst`.

## Measured Results

The results below were measured in this repository on the RTL with per-tone
adaptive K and M. Each names the make target that produced it. `make synth`
and `make pnr-gates` were run on commit 6da32be, whose RTL and synthesis
scripts are those of this README's commit. `make pnr` was run on commit
6da32be for the ingress, on commit a88ba03 (the same RTL for these units) for
the channel input, the registers and the output, and on commit b728682
(release 1.3) for every other unit. The RTL of those other units has since
been tidied by a review (formatting, one statement per line, named widths,
padded selects and removed dead loads) with no change of any record, and they
were not laid out again.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rate, K up to 8 | 1 vector per cycle | 1.0000 with a prior beat on every vector (10,000 vectors over four contexts, every cycle counted), with PRIOR on about half the vectors, without priors, and without priors over four contexts of NRX 8, 4, 2 and 1 | `make top-test` (prior_four_ctx_every, prior_four_ctx_mixed, four_ctx_throughput, nrx_four_ctx_throughput) |
| Rate, K 9 to 16 | 1 vector per 2 cycles | 0.5000 (10,000 vectors in 19,999 cycles) with a prior beat on every vector, with PRIOR on about half, and over four contexts of NRX 8, 4, 2 and 1; 0.5001 (3,000 vectors at NRX 8) | `make top-test` (prior_two_slot_every, prior_two_slot_mixed, nrx_two_slot_throughput, two_slot_throughput) |
| Rate, adaptive K and M | total cycles equal the sum of the slots taken | 10,000 vectors of four contexts, with tones of every bin and one- and two-slot tones interleaved, accepted in 14,350 cycles for 14,350 slots (1.435 slots per vector), and in 14,360 cycles for 14,360 slots with a prior beat on every vector | `make top-test` (adapt_rate_mixed_bins, adapt_rate_mixed_bins_prior) |
| Latency | at most 100, constant | 100 on every record, in every bin, with PRIOR set or clear and at every NRX (432 records over 18 modes in latency_every_mode, 10,000 in each rate case, 807 mixed one- and two-slot records with holds in latency_mixed_slots); 49 in the reduced build. Every run also checks each record's first valid cycle exactly, with the sink's ready random too | `make top-test` |
| Records against the fixed-point model | bit-exact | every record of every case, in every build, priors included | `make top-test` |
| 64-QAM 4x4, K 8, M 2, 20 dB | fixed BER at most 1.10 x float | 9.925e-3 against 9.933e-3 (ratio 0.999), signs agree on 99.998% | `make model-test` |
| 256-QAM 4x4, K 16, M 2, 26 dB | fixed BER at most 1.10 x float | 1.088e-2 against 1.088e-2 (ratio 1.000), signs agree on 99.997% | `make model-test` |
| 64-QAM 8x4, K 8, M 2, 12.5 dB | fixed BER at most 1.10 x float | 1.122e-2 against 1.118e-2 (ratio 1.003), signs agree on 100.000% of 466,187 bits | `make model-test` |
| 256-QAM 8x4, K 16, M 2, 18.5 dB | fixed BER at most 1.10 x float | 9.739e-3 against 9.720e-3 (ratio 1.002), signs agree on 100.000% of 623,701 bits | `make model-test` |
| 64-QAM 4x4, K 8, M 2, 20 dB, Gaussian priors at I_A 0.5 | a posteriori BER at most 1.10 x float, signs 99% in both modes | 2.617e-3 against 2.596e-3 (ratio 1.008), signs agree on 99.997% (a posteriori) and 99.998% (extrinsic) | `make prior-accuracy`, `make model-test` |
| 256-QAM 4x4, K 16, M 2, 26 dB, Gaussian priors at I_A 0.5 | as above | 2.491e-3 against 2.517e-3 (ratio 0.989), signs agree on 99.992% and 99.991% | `make prior-accuracy`, `make model-test` |
| 256-QAM 4x4, 26 dB, adaptive setting of the test plan (bins K 8 M 2, K 4 M 2, K 2 M 3 above K 16 M 2) | mean slots at most 1.5, float BER at most 1.10 x that of K 16 M 2, fixed at most 1.10 x float, signs 99% | 1.030 slots per vector; float 1.124e-2 against 1.088e-2 at K 16 M 2 (ratio 1.033); fixed 1.123e-2 (ratio 0.999 to float); signs agree on 99.996% of 624,854 bits. For comparison, fixed K 8 M 2 takes 1.000 slots at float 1.185e-2 (ratio 1.090) and fixed 1.182e-2 | `make adapt-accuracy`, `make model-test` |
| Extrinsic mutual information, I_A 0 to 0.95 | within 0.02 of float, not decreasing | within 0.00008 (64-QAM) and 0.00020 (256-QAM) of float; rises up to I_A 0.75 and falls slightly at 0.95 (Known Issues) | `make prior-accuracy`, `make model-test` |
| Closed loop, 4x4 64-QAM, rate-1/2 LDPC, 15.5 dB | lower decoded BER after the second pass | 1.133e-2 after the first pass, 1.181e-3 after the second (400 codewords); the second pass of six codewords replayed through the RTL bit-exact (324 records) | `make loop-snr`, `make model-test`, `make top-test` (prior_closed_loop_pass2) |
| QR rate | 2,048 tones in 8,192 cycles plus latency | eight antennas: 2,048 tones written in 8,499 cycles against 8,504 in the QR unit alone; at the top, first beat of a 2,048-tone write to READY in 8,508 cycles, inside the specified 8,504 to 8,508 | `make unit-qrd`, `make top-test` (nrx_chan_full_store_rate) |
| RTL line and branch coverage | 90% each | 97.7% lines, 97.3% branches, 97 of 97 cover points | `make coverage` |
| Planted faults | 30, at most two waived | 56 rows: 49 killed, 5 proved equivalent, 2 waived | `make mutants` |
| Formal proofs | every task decided | 35 tasks pass: 16 proofs by k-induction or in one step, 5 bounded runs and 14 cover tasks, among them the prior FIFO and pairing (bounded, depth 12), the failed generations of the channel input and the store at three builds (k-induction, depth 12) and the ingress slot table bit read at admission against its last write (k-induction, depth 8, K_MAX 16, 64 tones) and the QR output stage's bin, K and M against its stored diagonal at the reduced and default builds (k-induction, depth 8) | `make formal` |
| Clock, 575 MHz, each part, default build before layout | slack not negative | met by every part: stage 1 +26.3 ps, stage 2 +173.1 ps, stage 3 +208.9 ps, stage 4 +180.3 ps, a priori unit +292.3 ps, ingress +206.4 ps, LLR unit +148.1 ps, rotation +280.1 ps, QR unit front +287.9 ps, array elements +229.5 to +271.8 ps, QR output stage +274.9 ps, QR glue +904.5 ps, store +832.0 ps, channel ingest +250.6 ps, registers +347.7 ps, output +321.5 ps, delay lines +797.9 ps or more | `make synth` |
| Clock, 575 MHz, whole design before layout | slack not negative | met: +35.2 ps, inside the channel input (state register to commit fire register); the path through the ingress slot table into the register that blocks the next slot, which the plan's review names (row A1), +135.6 ps | `make synth` |
| Cells, adaptive K and M, default build | at most 60,000 above release 1.2 (plan) | 43,277 above release 1.2's 4,628,708 | `make synth` |
| Cells, a priori input, default build | at most 450,000 above release 1.1 (plan) | 356,463 above release 1.1's 4,272,245 (measured on the RTL of release 1.2) | `make synth` |
| Cells, one detection stage, default build | at most 800,000 (plan) | 633,325, 789,866, 710,403 and 629,398 (STAGE 1 to 4) | `make synth` |
| Flops, one detection stage | at most a fifth of its cells (plan) | 21.0%, 20.9%, 20.9% and 21.1% (STAGE 1 to 4) | `make synth` |
| Cells, QR unit, default build | at most 1.33 million (plan) | 1,256,252: front 55,817, elements 68,224 to 188,825 (eight), output stage 35,997, glue 135,833 | `make synth` |
| Cells, rotation, default build | at most 130,000 (plan) | 119,620 | `make synth` |
| Cells, default build | at most 4.5 million (eight-antenna plan) | 4,675,291, of them 1,018,973 flops (ingress 48,924 with its slot table, LLR unit 280,837); the whole-design timing run took 20.1 GB | `make synth` |
| Layout, reduced build, unit by unit | routed, no DRC, no negative setup, hold, recovery or removal slack at both corners, decided proof | 23 of 23 laid-out units pass (table below): no DRC violation, worst setup +62.6 ps at WC (LLR unit) and +753.5 ps at BC (ingress), worst hold +20.2 ps at WC (a delay line) and +3.5 ps at BC (stage 1), every asynchronous clear timed, worst recovery +672.5 ps at WC (a QR array element) and worst removal +24.5 ps at BC (a priori unit), every proof decided; the two delay lines of depth zero proved without layout | `make pnr` |
| Reduced netlist in the simulator | records bit-exact, control outputs known from reset | 200 of 200 records of reduced_qpsk_2ss, 2,000 of 2,000 of reduced_adapt_rate_mixed_bins (every bin, four contexts), 81 of 81 of each of reduced_prior_lost_beats_four_apart and reduced_prior_lost_beat_then_wrong_tag, 160 of 160 of reduced_prior_two_extra_beats and 80 of 80 of reduced_prior_lost_beat_then_expiries bit-exact, with every testbench check of the prior stream, on the synthesized reduced netlist (1,047,271 cells); all seven control outputs known in reset and for 64 cycles after, and the six of the Interface Specification, section 4, low in reset | `make pnr-gates`, `make pnr-gates-test GATE_CASE=reduced_adapt_rate_mixed_bins`, and `GATE_CASE=` each of the four prior cases |

Figures of `make synth` are before layout, with ideal clocks. Synthesis aims
at 80% of the period and builds the buffer tree of every register output that
reaches 16 or more data pins, and every part and the whole design are timed
against the full period (`tools/README.rst`). The largest part is stage 2, as
in release 1.0, and the largest QR part is the second element of the first
state row (188,825 cells).

`make pnr` lays out the reduced build (two streams, eight antennas) unit by
unit, each from its own synthesis with the same SDC, and proves each routed
netlist equal to the RTL. The QR glue is laid out with its parts as black
boxes. In a unit layout the port rst_n carries the synchronized reset and has
the same input budget as any other port, so sign-off checks recovery and
removal at every asynchronous clear at both corners and times the reset's data
paths with setup and hold. A clear that no check reaches fails the unit. Only
the raw reset at the top, which feeds the synchronizer alone, is not timed. A
unit port wired to a port of the top keeps the top's budget of 350 ps at both
ends, and every other unit port has the unit budget. The run of every unit was
made on commit b728682, whose RTL is that of release 1.3, three units at a
time, from a fresh clone (92 minutes on a shared machine). The channel input,
the registers and the output were laid out again with the top's budget on
their top ports on commit a88ba03, and the ingress with its present pairing
and the same budgets on commit 6da32be, each in one to two minutes. Each was a
new run, not an ECO, so the tree holds no ECO or metal-change scripts. The
units and their figures are listed in the table below (slack in ps, WC then
BC).

| Unit | Cells | Setup slack | Hold slack | Recovery slack | Removal slack |
|---|---|---|---|---|---|
| dmd_apri | 16,165 | 415.5 / 1093.9 | 31.0 / 17.3 | 1440.5 / 1481.2 | 49.8 / 24.5 |
| dmd_chin | 6,915 | 551.8 / 1049.0 | 30.5 / 20.5 | 1415.4 / 1463.6 | 37.5 / 29.4 |
| dmd_chst | 11,182 | 1040.4 / 1284.7 | 22.9 / 6.4 | 1087.0 / 1300.8 | 60.5 / 39.5 |
| dmd_delay, WIDTH 1008, DEPTH 15 | 41,376 | 1202.3 / 1358.0 | 42.6 / 14.4 | no clear | no clear |
| dmd_delay, WIDTH 10, DEPTH 28 | 615 | 1345.1 / 1447.7 | 35.9 / 24.4 | no clear | no clear |
| dmd_delay, WIDTH 114, DEPTH 29 | 7,711 | 1261.6 / 1397.6 | 44.7 / 15.0 | no clear | no clear |
| dmd_delay, WIDTH 134, DEPTH 2 | 1,096 | 1338.4 / 1445.4 | 20.2 / 22.1 | no clear | no clear |
| dmd_delay, WIDTH 216, DEPTH 14 | 7,982 | 1264.7 / 1401.9 | 45.0 / 17.7 | no clear | no clear |
| dmd_delay, WIDTH 432, DEPTH 29 | 29,932 | 1209.0 / 1360.9 | 41.5 / 16.0 | no clear | no clear |
| dmd_llr | 133,675 | 62.6 / 815.5 | 54.6 / 21.6 | 914.5 / 1235.8 | 80.0 / 36.8 |
| dmd_out | 13,389 | 625.5 / 1058.7 | 46.2 / 6.2 | 1245.4 / 1384.0 | 87.1 / 45.7 |
| dmd_qrd (glue) | 59,425 | 691.5 / 1123.9 | 42.6 / 11.8 | 971.6 / 1260.4 | 112.2 / 51.1 |
| dmd_qrd_front | 34,399 | 381.8 / 1087.6 | 46.2 / 18.2 | 1126.6 / 1329.4 | 80.2 / 37.6 |
| dmd_qrd_out | 17,056 | 433.3 / 1102.5 | 49.8 / 22.2 | 1440.4 / 1479.2 | 52.8 / 27.4 |
| dmd_qrd_pe, POS 0, ELEM 0 | 95,015 | 330.4 / 1051.3 | 45.2 / 15.9 | 855.3 / 1196.3 | 160.6 / 76.1 |
| dmd_qrd_pe, POS 0, ELEM 1 | 160,193 | 315.6 / 1043.8 | 35.3 / 16.4 | 672.5 / 1116.0 | 240.2 / 107.9 |
| dmd_qrd_pe, POS 1, ELEM 0 | 71,729 | 314.9 / 1050.0 | 42.5 / 17.4 | 878.0 / 1206.1 | 210.2 / 99.9 |
| dmd_qrd_pe, POS 1, ELEM 1 | 134,169 | 333.4 / 1056.4 | 46.0 / 15.6 | 774.8 / 1158.1 | 171.7 / 88.2 |
| dmd_regs | 23,128 | 441.8 / 1031.7 | 76.1 / 30.7 | 902.5 / 1229.6 | 129.5 / 63.9 |
| dmd_rot | 67,828 | 387.2 / 1084.1 | 26.6 / 12.2 | 1192.1 / 1360.9 | 71.5 / 29.6 |
| dmd_stage, STAGE 1 | 182,587 | 231.8 / 925.5 | 28.4 / 3.5 | 999.4 / 1278.7 | 158.8 / 62.0 |
| dmd_stage, STAGE 2 | 152,000 | 373.6 / 1004.0 | 36.2 / 10.9 | 795.2 / 1165.4 | 137.1 / 64.3 |
| dmd_vin | 21,876 | 386.5 / 753.5 | 43.0 / 21.8 | 1099.4 / 1314.1 | 51.4 / 26.5 |

Every routed netlist is proved equal to the word-level reference of its own
synthesis and to the equivalence checker's independent reference of the RTL,
except the LLR unit, which is proved against the word-level reference with the
register record of its synthesis proved on the RTL (Known Issues).

## Release

Release 1.0 is the four-antenna design, tagged `release-1.0` (commit 48e75b6,
whose RTL and scripts are those of commit 61286d7). On that RTL every check of
the release rule passed: `.ci/run` from a fresh clone with an empty home folder
(6 of 6 targets, 17.7 minutes), the throughput, latency (98 cycles), QR-rate
and accuracy targets, non-negative slack in every part and in the whole design
(`make synth`, +1.1 ps, 3,477,934 cells), `make pnr` on every unit of the
reduced build with a decided proof each (13 laid-out units, the LLR unit by
the word-level job and the proof of its register record), and `make pnr-gates`
(200 of 200 records, every control output known from reset).

Release 1.1 adds one to eight receive antennas and is tagged `release-1.1`.
On its RTL every check of the release rule passed: `.ci/run` from a fresh
clone with an empty home folder (6 of 6 targets on commit f04a4cf, whose
files other than this README are those of the tag, in 19.0 minutes), the
throughput, latency (99 cycles), QR-rate and accuracy targets at eight
antennas, non-negative slack in every part and in the whole design (`make
synth`, +1.1 ps, 4,272,245 cells), `make pnr` on every unit of the reduced
build with a decided proof each (19 laid-out units, among them the QR unit's
front, four array elements, output stage and glue, and the delay line of depth
zero proved without layout), and `make pnr-gates` (200 of 200 records, every
control output known from reset). `make pnr` ran in two parts. The QR unit's
parts, the rotation and the delay lines were laid out on the release RTL, and
the other units on commit 0e5b4fd, whose sources of those units and whose
layout scripts are those of the release.

Release 1.2 adds the a priori LLR input and is tagged `release-1.2`. On its
RTL every check of the release rule passed: `.ci/run` from a fresh clone with
an empty home folder and the distribution's Python first on the search path
(6 of 6 targets three times on commit 98654e2, whose files other than the
documents are those of the tag, in 22.5, 13.4 and 10.6 minutes, Running
above), the throughput and latency targets with a prior beat on every vector
(100 cycles), the QR-rate target, the accuracy targets of the requirements and
of the a priori input, non-negative slack in every part and in the whole
design (`make synth`, +28.9 ps, 4,628,708 cells), `make pnr` on every unit of
the reduced build with a decided proof each (22 laid-out units, the delay
lines of depth zero proved without layout), and `make pnr-gates` (200 of 200
and 180 of 180 records, every control output known from reset). The figures
of `make synth`, `make pnr` and `make pnr-gates` were measured on earlier
commits whose RTL and synthesis and layout scripts are those of the tag
(`make pnr` on commit 9c44e4c). The plan's target that the extrinsic mutual information never
decreases with the a priori information is missed at I_A 0.95 (Known Issues).
A missed target does not hold a release back under the requirements.

Release 1.3 adds per-tone adaptive K and M and is tagged `release-1.3`. On
its RTL every check of the release rule passed: `.ci/run` from a fresh clone
with an empty home folder and the distribution's Python first on the search
path (6 of 6 targets on commit 5f29603, whose files other than this README are
those of the tag, in 26.9 minutes), the rate target of the adaptive case
(14,350 cycles for 14,350 slots, also with a prior beat on every vector), the
latency (100 cycles on every record in every bin), the accuracy targets of the
adaptive setting, non-negative slack in every part and in the whole design
with the slot-table path named (`make synth` on commit 876a1a4, +20.9 ps,
4,669,637 cells, 19.8 GB), `make pnr` on every unit of the reduced build with
a decided proof each (23 laid-out units and the two delay lines of depth zero
proved without layout, on commits 876a1a4, 5f29603 and 271db31), and `make
pnr-gates` with the adaptive case reduced_adapt_rate_mixed_bins on the
synthesized reduced netlist (2,000 of 2,000 records, every control output
known from reset). The figures of `make synth`, `make pnr` and `make
pnr-gates` were measured on earlier commits whose RTL and synthesis and layout
scripts are those of the tag.

The RTL on main differs from the tag in the pairing of the prior stream
(Interface Specification, section 5.4) and in the cleanup of a review that
changes no record (design review, section 12). No release has been named
since, and Measured Results gives the figures of the present RTL, each with
its commit.

## Known Issues

Each item is a missed target, a failing or missing check, or a weakness found
by review, with its reason.

- The extrinsic mutual information does not grow with the a priori
  information all the way: at 4x4 64-QAM and 256-QAM it rises from I_A 0 to
  0.75 and then falls slightly at 0.95 (0.98010 to 0.97994 and 0.98223 to
  0.98169), so the plan's target that it never decreases is missed. The
  floating-point model with the same list rule falls the same way, so the
  cause is the method (the list is formed without priors, and a bit without
  a counter-hypothesis is clipped), not the arithmetic. The test stays in
  `make model-test` as an expected failure that fails the run if it passes
  (`make prior-accuracy` prints the figures).
- The word-level equivalence job of the routed LLR unit took 3,071 s and, in
  the layout run that times the reset, 3,237 s of its 3,600 s budget on a
  loaded machine, against 26 s for an earlier version of
  the unit (`tools/README.rst`). A slower machine or a further change to the
  unit can run it out of budget, which fails `make pnr` with no answer rather
  than a verdict.
- The QR output stage's bin, K and M are proved against the stored diagonal
  for every input, with the QR unit's front and array left out (`make
  formal`). The array never gives a negative or saturated diagonal (the
  largest level is 6,631,784 against 2^23 - 1), so the QR unit test reaches
  those levels only with diagonal words forced at the output stage, and no
  top-level case can reach them. A level exactly on a rounding boundary is
  reached at the top too (adapt_floor_metric, a 64-QAM zero column at the N0
  floor, 39.5 rounded to 40, against thresholds of 40 and 41). That each
  stored diagonal entry follows the rounding of `doc/qrd.rst` rests on the
  unit test's bit-exact check, not on a proof.
- The slot table proof takes the table writes as free inputs. That every bit
  a detected vector reads was written by its own generation's write is
  checked by a concurrent assertion in every simulation, not proved.
- Every reset case reads ID (and LATENCY and BUILD at power-on) in its first
  accesses after reset, because the testbench opens every phase that way.
  adapt_reset_every_register reads every adaptive register of all four
  contexts right behind those reads, after power-on and after a reset in
  mid-traffic. No tone can have a metric of 0, because a zero column keeps
  its diagonal entry at sigma (5 for 4096-QAM at the N0 floor), so
  adapt_floor_metric reaches thresholds of 0 and 1 with metrics of 5 and 40.
  The K_MAX 8 corner, which keeps no slot table, has one-slot tones only by
  construction.
- The mixed soak (mix_soak_seed_heath and mix_soak_seed_iris, long seeds by
  hand) lets vectors set PRIOR only under a HOLD_LIMIT of 0 or of at least 16
  times the latency, apart from one planned expiry without a beat, because a
  prior wait that counts towards a reachable limit decides a record by
  timing, which the model cannot predict. Its prior source sends one beat per
  vector with PRIOR set and injects lost, repeated and wrong beats and beats
  for vectors with PRIOR clear, each at least four vectors with PRIOR set
  from the next, so every fault recovers, and it leaves out a fault after
  which a beat would equal the beat before it in tag and LLRs, because the
  pairing takes such a beat for a repeat. Fewer than four vectors expire
  without a beat between two vectors that take one, so the soak never uses
  the owed count, which prior_stall_owed_beats and the model tests reach.
- The proof of the prior FIFO and pairing is bounded at depth 12, where its
  earlier version was proved by k-induction. Its harness shares one model of
  the rule of the Interface Specification, section 5.4, with the simulation
  checker (dv/chk/dmd_vin_prior_ref.sv), and sees the ingress through its
  ports and the refused mark, late list with its weak marks, owed count, head
  repeat mark and beat flag alone, so an induction step could start from FIFO
  contents that the model does not hold, and k-induction at depth 12 fails.
  The run takes 49 s at depth 12 and 163 s at 14 when run alone, and depth 16
  ran out of the 15-minute limit of a task under the load of `make check`
  before the repeat marks were added.
- The pairing of the prior stream recovers from one lost, repeated or wrong
  beat, from a beat sent for a vector with PRIOR clear and from a stall of any
  length, and from such faults one after another, each at least four vectors
  with PRIOR set after the one before once the streams have paired again, but
  not from every combination of faults (design review, section 13). Two faults
  closer together, a fault among the beats of a stall, even of one expiry
  (rows S10, S12, S13 and S19), or three or more beats in a row that belong to
  no vector, can leave the streams unpaired, so that later vectors with PRIOR
  set get PRIOR records, or records with status OK and the priors of other
  vectors, until reset. A vector resent alone with the tag of a listed vector
  has its beat dropped as late until a vector of another tag takes its beat. A
  beat whose tag equals another vector's is paired with that vector, so
  recovery needs neighbouring vectors with PRIOR set to differ in context,
  tone or generation, and a wrong or extra beat can give one vector another
  vector's priors with status OK.
- A lost prior beat between two beats equal in tag and LLRs is taken for a
  repeated beat, and a beat for a vector with PRIOR clear that carries the tag
  of one of the next two vectors is taken for a lost beat, because no rule can
  tell these streams apart (Interface Specification, section 5.4). Where the
  vectors around the fault alternate between two tags, the first can leave the
  streams unpaired until reset, and the second gives vectors the priors of the
  vector two before them with status OK until the alternation ends. For the
  same reason, when a lost beat is followed by vectors on two tags by turns, a
  second fault at the vector that ends the alternation that puts the tag of
  the vector two before it at the head is taken for the beat of that vector
  after a beat for no vector, and can leave the streams unpaired until reset.
  Equal beats are not rare: at NSS 1 and QPSK a beat holds two LLRs, so
  saturated priors of random bits make two beats of one tag equal once in
  four.
- The stress runs of the soaks skip the slot-run spans, the expiry waits and
  the commit spans, because the testbench turns its timing checks off under
  stalls and gaps. Two-slot tones appear in the mixed soak only on the
  default build, since the other builds have a K_MAX of 8 or less.
- The routed LLR unit has no decided proof against the equivalence checker's
  independent reference. That job ended with no answer (no relation found
  between the registers) in three layouts of the unit, once with a 25-minute
  budget, and an open sequential check that stood in for it ended undecided at
  its 30-minute limit on the unchanged netlist (it reported a planted fault at
  the output valid as not equal, and ended undecided on a planted fault deep
  in the data path). The unit is proved instead against the word-level
  reference of its own synthesis, with the register record of that synthesis
  proved on the RTL (Measured Results).
- Cells: the default build is 4,675,291 cells against the eight-antenna
  plan's 4.5 million, while the budgets of the a priori input (450,000 cells
  above release 1.1, 356,463 used) and of the adaptive K and M (60,000 above
  release 1.2, 43,277 used) are met. Every stage has just over a fifth of its
  cells in flops (20.9% to 21.1%) against the plan's fifth, and stage 2 is
  789,866 cells, under the a priori plan's 800,000 but over the area plan's
  700,000. The parts outside the stages are well above the four-antenna
  plan's 500,000 (`make synth`).
- The whole design meets 575 MHz before layout by 35.2 ps, on a path inside
  the channel input from its state register to the register that fires a
  commit. The path through the ingress slot table (a 13-bit one-hot select
  over 8,192 bits) into the register that blocks the slot after a two-slot
  vector meets it by 135.6 ps (`make synth`). The reduced build has no slot
  table, so that path is not in `make pnr`. The ingress with its table was
  laid out alone at the default build only before the new pairing of the prior
  stream (`make pnr PNR_TOP=dmd_vin PNR_CONFIG=default`, commit 271db31), with
  no DRC violation, proved equal to the RTL, 64,140 cells, worst setup slack
  +397.6 ps at WC and worst hold +26.8 ps at BC, under the unit's port budget
  of 250 ps at its inputs in place of the top's 350 ps that its ports now
  keep. Stage 1 alone meets 575 MHz by 26.3 ps on the base multiples of its
  diagonal. Stage 1 takes its lattice in the cycle of its first enumeration
  step, because a lead there would add to the latency.
- The layouts of release 1.3 (commits 876a1a4, 5f29603 and 271db31) did not
  time the release of reset, because the SDC cut the synchronized reset at a
  unit's port as it cuts the raw reset at the top, and sign-off checked only
  setup and hold. The layout run in Measured Results times it, on the same
  RTL. The path from the synchronizer to each unit is timed only by the port
  budget (150 ps of wire, 40 ps minimum input delay), because the top is not
  laid out.
- The slot table's write (the QR output stage's slot valid and the tone's
  two-slot bit) reaches all 8,192 table flops across the QR unit and the
  ingress. These flops hold their value through a select, not an enable pin,
  so the count of enable loads above does not include them, and no layout
  covers them at the reduced build.
- The ingress drives the rotation's entry and the vector's K, M and bin from
  the store's read data through a select, with no register of its own. The
  path is timed by the unit port budgets and the whole-design run. A register
  there would add a cycle of latency.
- The ingress decodes its admission table (every context and generation) from
  the state, generation, failed-generation and pending registers of the store
  and the channel input, about three gate levels beside the port's select, and
  does not hold those terms in registers of its own. Registering them in the
  ingress would see each change a cycle late and alter the admission rules,
  and the store does not export a registered table.
- The delay line of depth zero (the penalty band of the last stage) is only
  wires with port buffers, so `make pnr` does not lay it out. Its synthesized
  netlist is proved equal to the RTL instead.
- A failed channel write resent with the same generation is dropped whole. The
  source must resend with the next generation.
- The channel port cases accept a window of a few cycles around the specified
  cycle in which a tone enters the QR unit and is stored, not the exact cycle.
  The channel unit test checks the exact issue cycle of every tone.
- A build with NRX_MAX of 4 has the ports and timing of release 1.0 on the
  vector and record streams, but its channel writes reach READY six cycles
  later: a tone enters the QR unit two cycles after its last beat instead of
  one, and the QR unit's registered part ports add five cycles.
- The QR array element's skip of the phase step for a row at or above NRX
  changes no output of the QR unit, because such a row is discarded after the
  last element. Only the element's bound checker sees a fault there, and only
  in the runs that force nonzero rows past the front (`make unit-qrd`).
- One flop still enables more than about 1,000 flops at the default build,
  counted on the synthesized netlist: the QR unit's store write valid into the
  store (3,800). Synthesis builds its buffer tree, and only the reduced build
  is laid out. Inside the QR unit, the rotation,
  the ingress, the LLR unit and the output buffer no flop enables more than
  about 1,000 (design review, row E6).
- The QR front still adds two 35-bit words in one stage.
- The antenna soak cases check only a lower bound on the cycle of a commit
  that waits for the QR unit, and the stress runs skip that wait and the hold
  expiry wait. A rewrite's first beat comes at the earliest one cycle after
  the tlast vector is accepted, though the specification allows the same
  cycle.
- No case places a commit of the expiring context in its expiry cycle or the
  cycle after it. With a fixed HOLD_LIMIT that cannot happen, because the hold
  count stops once the first beat of the write is pending, and forcing it
  needs a HOLD_LIMIT write during the pending write, which the model cannot
  predict. The proofs of the store and of the failed generations cover that
  placement (`make formal`).
- The planted-fault script has no fault type for the rotation's stream valid
  copies (a replicated bit or an enable without an operator), so no row tests
  them. The rotation's records are checked bit-exact and cycle-exact in the
  vector unit test and every top-level case.
- The proofs behind the equivalent rows of the mutant table are run by `make
  mutants-equiv`, not by `make check`, which checks only that the row names
  its proof. The equivalence script once let eqy's sat strategy decide each
  partition, and that strategy was found to pass any partition that holds a
  register without an initial value, because it asks for initial values that
  are both undefined and defined. A planted fault in the prior gain's ceiling
  flag passed that way. The script now proves every partition with the sby
  strategy (k-induction), and `make mutants-equiv-controls` runs four planted
  faults that must fail. The whole target ran to its end with all four
  failing as planted (the one in the LLR minimum search finds 24 of 3,421
  partitions unequal in 38 minutes at the reduced build). Rows m03, m17 and
  m26 were proved again with the new setup, every one of their `make
  mutants-equiv` runs ending equivalent (2 to 19 minutes each), and m03 once
  more on the output stage that decides the bin (1,965 of 1,965 partitions,
  36 minutes).
  Rows m65 and m67 are proved by SymbiYosys checks bound into the unchanged
  units (`make mutants-equiv-lemmas`) rather than by eqy, because m65 changes
  the gain unit's output while its division runs, in cycles that no other unit
  reads.
- The antecedent counts of the QR unit's element, delay-line and front
  checkers and of the channel input's column loads fail a run on a zero only
  where the run requires them (`+dmd_require_fires` and the groups listed in
  `dv/chk/dmd_chk_pkg.sv`). The QR and channel unit runs and the top-level
  case nrx_ignored_lanes require them, and every other top-level run only
  prints them. The number of delay lines that must see a word off the strobe
  is taken from the QR unit's structure, so a change to its chained lines must
  revisit it.
- The proof of the LLR unit's register record has nothing to prove on the
  current RTL, because the record holds no twin and no constant. It still fails
  on an unreadable record and on any twin or constant that appears later.
- The selection network at two slots is proved in two parts, the fold with
  the merge tree's root cut (K_MAX 10 and 16) and the merge cell alone (8, 10
  and 16 entries), with keys narrowed to five bits. The whole network is
  proved end to end only at K_MAX 3 and 4.
- The output-buffer proof runs through the RAM wrapper with the behavioural
  model of the 32x46 macro tile. The wrapper's 128x64 and 64x64 tiles are
  covered by simulation and lint alone.
- The equivalence proof of one planted fault in the merge cell finishes only in
  the reduced build. The default-build proof did not finish. A planted fault
  in the QR unit's Q1^H clamp (m50) is equivalent by reasoning, but its proof
  did not finish, so it is one of the two waived rows.
- One run of the channel unit testbench at the reduced build once reported
  116 failed-flag mismatches and could not be repeated. Its stimulus came
  from the simulator's seed, and its cause is still unknown. The channel
  input's commits and write errors and every context's failed generation are
  proved by k-induction against a reference written from the interface
  specification, at one and two streams and at the reduced build (`make
  formal-chfail`), and the same comparison runs as concurrent assertions in
  every top-level and channel unit simulation. The testbench now draws every
  random choice from its case seed (`+chan_seed`), and its channel source and
  vector-path activity act a quarter period after the falling edge, so a seed
  gives the same stimulus under any simulator seed and in Verilator. With this
  testbench, 1,500 case seeds at the reduced build and 400 at each of the
  default, one-stream and four-antenna builds passed (`make unit-chan-soak`),
  and so did 60 reduced-build seeds at five times the usual length. CI runs
  seed 1 and 13 named seeds (`unit-chan-seeds`).
