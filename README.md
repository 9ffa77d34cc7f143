# Datca-MLD

Datca-MLD is a soft-output K-best MIMO detector for one to four spatial streams
on one to eight receive antennas, QPSK through 4096-QAM per stream. It accepts one
received subcarrier vector per clock and returns max-log bit LLRs and hard
decisions for each, in order, with its tag. It is written in synthesizable
SystemVerilog for one 575 MHz clock in ASAP7.

```
 APB4 ----> dmd_regs --(modes, commit, counters, irq)--------------------------+
                                                                               |
 channel --> dmd_chin --> dmd_qrd --> dmd_chst (1R1W store) --+                 |
                                                              | entry           |
 vector ---> dmd_vin --------------(read)---------------------+                 |
                |                                                              |
                v                                                              |
             dmd_rot --> stage 1 --> stage 2 --> stage 3 --> stage 4 --> dmd_llr --> dmd_out --> record
                |          |           |           |                    ^  ^         |
                |          +-----------+-----------+-- penalty bands ---+  |         |
                +----------------- tags, LLR modes (side line) ------------+         |
                ^                                                                    |
                +-------------------- credits, in-flight counts ---------------------+

 dmd_qrd:   dmd_qrd_front (masking at NRX, norms, sort), ceil(NRX_MAX / 4)
            dmd_qrd_pe elements per state row, dmd_qrd_out (level units, Q1^H)
 dmd_stage: dmd_ked (dmd_kmult, one dmd_kenum with its dmd_zfl per parent axis,
            two dmd_ksel, dmd_kupd with dmd_candgen for the couplings)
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
- A single-stage-per-level merge network with a fixed tie rule.
- Max-log LLRs with zero-forcing counter-hypotheses, clipping, noise scaling,
  Gray labels with programmable bit order and polarity.
- Generation-tagged channel and vector streams, shadowed modes committed at
  packet boundaries with a checked ARM generation, error records instead of
  stalls, counters and interrupt.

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

It runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` in turn,
each with as many parallel jobs as the machine has cores, and ends with a tally
of the targets that passed. A full run of `.ci/run` from a fresh clone, with
an empty home folder, took 26.3 minutes on an 8-core machine that was also
running synthesis (lint 3.3, elab 0.1, test 6.2, coverage 11.2, formal 1.8 and
mutants 3.7 minutes). Its CPU time was not measured. An earlier
run of the four-antenna checks used about five minutes of CPU time per minute
of wall time, which puts a 2-core machine at well over an hour.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall on the shipped builds and on the corners whose generate blocks differ from theirs, slang on every build and corner |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Model tests, unit testbenches, top-level cases and random-initial-state runs |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator |
| `make formal` | SymbiYosys proofs at small builds |
| `make mutants` | The planted faults of the table, each run against the test that should catch it |
| `make snr` | Floating-point BER sweep that fixed the accuracy SNRs |
| `make synth` | Bottom-up synthesis of the default build and one timing run of the whole design |
| `make synth-unit UNIT=dmd_stage STAGE=2` | One unit alone, with the same port budgets as in `make synth` |
| `make pnr` | Every unit of the reduced build through synthesis, layout, sign-off and equivalence, one summary line each (`PNR_TOP=<unit> PNR_PARAMS="STAGE=2"` lays out one unit) |
| `make pnr-gates` | The reduced netlist in the simulator: one top-level case and a reset from unknown state |

`.ci/run` installs what the flow needs and runs the test command. The
testbench is described in `dv/tb/README.rst`, the proofs in
`dv/formal/README.rst` and the planted faults in `dv/mutants/mutants.tsv`. The
tools that run each step, and how synthesis and layout are run, are described
in `tools/README.rst`.

## Measured Results

The results below were measured in this repository on the eight-antenna RTL.
Each names the make target that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rate, K up to 8 | 1 vector per cycle | 1.0000 (10,000 vectors over four contexts of NRX 8, 4, 2 and 1, every cycle counted; the same over four contexts of NRX 8) | `make top-test` (nrx_four_ctx_throughput, four_ctx_throughput) |
| Rate, K 9 to 16 | 1 vector per 2 cycles | 0.5000 (10,000 vectors over four contexts of NRX 8, 4, 2 and 1), 0.5001 (3,000 vectors at NRX 8) | `make top-test` (nrx_two_slot_throughput, two_slot_throughput) |
| Latency | at most 100, constant | 99 on every record at every NRX (432 records over 18 modes in latency_every_mode, 10,000 in each throughput case, 807 mixed one- and two-slot records with holds in latency_mixed_slots); 48 in the reduced build | `make top-test` |
| Records against the fixed-point model | bit-exact | every record of every case, in every build | `make top-test` |
| 64-QAM 4x4, K 8, M 2, 20 dB | fixed BER at most 1.10 x float | 9.925e-3 against 9.933e-3 (ratio 0.999), signs agree on 99.998% | `make model-test` |
| 256-QAM 4x4, K 16, M 2, 26 dB | fixed BER at most 1.10 x float | 1.088e-2 against 1.088e-2 (ratio 1.000), signs agree on 99.997% | `make model-test` |
| 64-QAM 8x4, K 8, M 2, 12.5 dB | fixed BER at most 1.10 x float | 1.122e-2 against 1.118e-2 (ratio 1.003), signs agree on 100.000% of 466,187 bits | `make model-test` |
| 256-QAM 8x4, K 16, M 2, 18.5 dB | fixed BER at most 1.10 x float | 9.739e-3 against 9.720e-3 (ratio 1.002), signs agree on 100.000% of 623,701 bits | `make model-test` |
| QR rate | 2,048 tones in 8,192 cycles plus latency | eight antennas: 2,048 tones written in 8,499 cycles against 8,504 in the QR unit alone; at the top, first beat of a 2,048-tone write to READY in 8,505 cycles, inside the specified 8,504 to 8,508 | `make unit-qrd`, `make top-test` (nrx_chan_full_store_rate) |
| RTL line and branch coverage | 90% each | 97.4% lines, 96.7% branches, 62 of 62 cover points | `make coverage` |
| Planted faults | 30, at most two waived | 33 rows: 28 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Formal proofs | every task decided | 19 tasks pass: k-induction and one-step proofs, one bounded run of depth 24, and their cover tasks | `make formal` |
| Clock, 575 MHz, each part, default build before layout | slack not negative | met by every part: stage 1 +4.7 ps, stage 2 +146.2 ps, stage 3 +196.1 ps, stage 4 +182.9 ps, QR unit front +256.0 ps, array elements +229.5 to +271.8 ps, QR output stage +274.5 ps, QR glue +604.3 ps, LLR unit +233.0 ps, rotation +260.8 ps, store +814.3 ps, ingress +324.1 ps, channel ingest +254.6 ps, registers +327.3 ps, output +202.3 ps, delay lines +859.2 ps or more | `make synth` |
| Clock, 575 MHz, whole design before layout | slack not negative | met: +1.1 ps, from the rotation unit's lattice register into stage 1's base multiples of the diagonal, as in release 1.0 (the first two runs at eight antennas missed by 75.1 and 43.0 ps on the QR unit's frame strobe into the enables of its front, fixed by registering the strobe and the launch a cycle ahead) | `make synth` |
| Cells, QR unit, default build | at most 1.33 million (plan) | 1,252,495: front 55,441, elements 68,224 to 188,825 (eight), output stage 34,969, glue 133,480 | `make synth` |
| Cells, rotation, default build | at most 130,000 (plan) | 117,067 | `make synth` |
| Cells, one detection stage, default build | at most 700,000 (plan) | 585,914, 733,396, 653,593 and 575,616 (STAGE 1 to 4) | `make synth` |
| Flops, one detection stage | at most a fifth of its cells (plan) | 20.7%, 20.4%, 20.3% and 20.4% (STAGE 1 to 4) | `make synth` |
| Cells, default build | at most 4.5 million (plan) | 4,269,784, of them 901,072 flops; the whole-design timing run took 18.9 GB | `make synth` |
| Layout, reduced build, unit by unit | routed, no DRC, no negative setup or hold slack at both corners, decided proof | not run on the eight-antenna RTL (Known Issues) | `make pnr` |

Figures of `make synth` are before layout, with ideal clocks. Synthesis aims
at 80% of the period and builds the buffer tree of every register output that
reaches 16 or more data pins, and every part and the whole design are timed
against the full period (`tools/README.rst`). The largest part is stage 2, as
in release 1.0; the largest QR part is the second element of the first state
row (188,825 cells).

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

This revision adds one to eight receive antennas. It is not a release: its
layout has not been run (Known Issues).

## Known Issues

Each item is a missed target, a failing or missing check, or a weakness found
by review, with its reason.

- The routed LLR unit has no decided proof against the equivalence checker's
  independent reference. That job ended with no answer (no relation found
  between the registers) in three layouts of the unit, once with a 25-minute
  budget, and an open sequential check that stood in for it ended undecided at
  its 30-minute limit on the unchanged netlist (it reported a planted fault at
  the output valid as not equal, and ended undecided on a planted fault deep
  in the data path). The unit is proved instead against the word-level
  reference of its own synthesis, with the register record of that synthesis
  proved on the RTL (Measured Results).
- `make pnr` and `make pnr-gates` have not been run on the eight-antenna RTL,
  so the layout of the reduced build (two streams, eight antennas) with the QR
  unit's parts as units of their own, their proofs and the gate-level checks
  are not measured. Synthesis of the reduced QR unit gives 487,542 cells flat
  and 145,304 cells for its largest element (`make synth-unit` at the reduced
  build), under the 199,728 cells of the largest unit laid out so far. The
  part split of `make pnr` was laid out and proved once on the four-antenna QR
  unit's glue only.
- Cells: stage 2 is 733,396 cells against the plan's 700,000 and every stage
  has just over a fifth of its cells in flops (20.3% to 20.7%). The parts
  outside the stages are 1,721,265 cells at eight antennas against the
  four-antenna plan's 500,000; the eight-antenna plan's budgets for the QR
  unit, the rotation and the whole build are met (`make synth`).
- The whole design meets 575 MHz before layout by 1.1 ps, on the path from the
  rotation unit's lattice register into stage 1's base multiples of the
  diagonal, and stage 1 alone by 4.7 ps on the same multiples. Stage 1 takes
  its lattice in the cycle of its first enumeration step, because a lead there
  would add to the latency.
- The ingress decodes its admission table (every context and generation) from
  the state, generation, failed-generation and pending registers of the store
  and the channel input, about three gate levels beside the port's select, and
  does not hold those terms in registers of its own. Registering them in the
  ingress would see each change a cycle late and alter the admission rules,
  and the store does not export a registered table.
- The delay line of depth zero (the penalty band of the last stage) is only
  wires with port buffers, so `make pnr` reports it as not laid out.
- A failed channel write resent with the same generation is dropped whole. The
  source must resend with the next generation.
- The two write errors of a beat that cuts a write and is not tone 0 are
  checked by the channel unit testbench and its proof, and no top-level case
  times them.
- The channel port cases accept a window of a few cycles around the specified
  cycle in which a tone enters the QR unit and is stored, not the exact cycle.
  The channel unit test checks the exact issue cycle of every tone. The credit
  return after a sink stall is checked to the rate rule, not to the cycle.
- A build with NRX_MAX of 4 has the ports and timing of release 1.0 on the
  vector and record streams, but its channel writes reach READY six cycles
  later: a tone enters the QR unit two cycles after its last beat instead of
  one, and the QR unit's registered part ports add five cycles.
- The QR array element skips both rotation steps for a row at or above the
  tone's NRX. The front already zeroes those rows, so no test exercises the
  skip by itself, and a fault that removed it is not known to be caught.
- The proof of the LLR unit's register record has nothing to prove on the
  current RTL, because the record holds no twin and no constant. It still fails
  on an unreadable record and on any twin or constant that appears later.
- The mutant run counts a row as not failing when its unit's tests fail on the
  unchanged RTL (pending); those unit tests then fail `make test` instead.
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
- `commit_offset_sweep` sweeps the first beat of a rewrite across a burst of
  old vectors. The commit at the end of a drain is checked against the model
  by the drain cases, not swept cycle by cycle.
- One run of the channel unit testbench at the reduced build once reported
  116 failed-flag mismatches and could not be repeated. On the final RTL,
  `make unit-chan-small` was run twenty times, each from a deleted build
  folder, on seed 1 (the only case seed it uses) with the simulator's default
  seed, and all twenty passed with the same 1,135,334 checks. On the RTL
  before the last change of the channel input, 20 such runs and 239 more with
  both seeds varied from 1 to 200 passed, and so did 100 runs of the RTL
  before the registered tone issue. No cause was found. The random idle gaps,
  hold-expiry pulses and source gaps of that testbench follow the simulator's
  seed, not `+chan_seed`, so the case seed alone does not vary them.
