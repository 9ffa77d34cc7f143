# Datca-MLD

Datca-MLD is a soft-output K-best MIMO detector for one to four spatial streams
on four receive antennas, QPSK through 4096-QAM per stream. It accepts one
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

 dmd_stage: dmd_ked (dmd_kmult, one dmd_kenum with its dmd_zfl per parent axis,
            two dmd_ksel, dmd_kupd with dmd_candgen for the couplings)
```

## Features

- One to four streams, QPSK to 4096-QAM per stream, K from 1 to 16 and M
  zero-forcing layers set per context at run time.
- MMSE-sorted QR decomposition by CORDIC Givens rotations, one tone every four
  cycles, into a 2,048-tone channel store shared by four contexts.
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
`DMD_TONES` (64 to 2,048) and `DMD_LLR_W` (5 to 8). The default build is
4, 16, 2,048 and 8. `make pnr` runs at reduced size from the same
configuration and SDC: two streams, K_MAX of 4 and a 128-tone store. The
reduced build is too large for one layout run on the project's machines, so
`make pnr` lays it out unit by unit. `make synth` times the full size
bottom-up, unit by unit, and then as one design.

## Running

The test command is:

```
make check
```

It runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` in turn,
each with as many parallel jobs as the machine has cores, and ends with a tally
of the targets that passed. A full run of `.ci/run` from a fresh clone, with
an empty home folder, took 17.7 minutes on an 8-core machine that was also
running layout and synthesis jobs (lint 2.5, elab 0.1, test 3.6, coverage 6.9,
formal 1.6 and mutants 3.1 minutes), and 16.2 minutes on an idle one before
the last change of the LLR unit. Its CPU time was not measured. An earlier run
of the same checks used about five minutes of CPU time per minute of wall
time, which puts a 2-core machine at about an hour.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall on the shipped builds and on the corners whose generate blocks differ from theirs, slang on every build and corner |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Model tests, unit testbenches, top-level cases and random-initial-state runs |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator |
| `make formal` | SymbiYosys proofs at small builds |
| `make mutants` | Thirty planted faults, each run against the test that should catch it |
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

The results below were measured in this repository. Each names the make target
that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rate, K up to 8 | 1 vector per cycle | 1.0000 (10,000 vectors over four contexts, every cycle counted) | `make top-test` (four_ctx_throughput) |
| Rate, K 9 to 16 | 1 vector per 2 cycles | 0.5001 (3,000 vectors) | `make top-test` (two_slot_throughput) |
| Latency | at most 100, constant | 98 on every record (18 modes in latency_every_mode, 10,000 records in four_ctx_throughput, 807 mixed one- and two-slot records with holds in latency_mixed_slots); 47 in the reduced build | `make top-test` |
| Records against the fixed-point model | bit-exact | every record of every case | `make top-test` |
| 64-QAM, K 8, M 2, 20 dB | fixed BER at most 1.10 x float | 9.925e-3 against 9.933e-3 (ratio 0.999), signs agree on 99.998% | `make model-test` |
| 256-QAM, K 16, M 2, 26 dB | fixed BER at most 1.10 x float | 1.088e-2 against 1.088e-2 (ratio 1.000), signs agree on 99.997% | `make model-test` |
| QR rate | 2,048 tones in 8,192 cycles plus latency | 2,048 tones issued in 8,192 cycles; at the top, first beat of a 2,048-tone write to READY in 8,422 cycles against 8,425 | `make unit-chan`, `make unit-qrd`, `make top-test` (chan_full_store_rate) |
| RTL line and branch coverage | 90% each | 97.2% lines, 96.5% branches, 49 of 49 cover points | `make coverage` |
| Planted faults | 30, at most two waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Formal proofs | every task decided | 19 tasks pass: k-induction and one-step proofs, one bounded run of depth 24, and their cover tasks | `make formal` |
| Clock, 575 MHz, each part, default build before layout | slack not negative | met by every part: stage 1 +4.7 ps, stage 2 +146.2 ps, stage 3 +196.1 ps, stage 4 +182.9 ps, QR unit +199.1 ps, LLR unit +233.0 ps, rotation +306.9 ps, store +611.6 ps, ingress +269.9 ps, channel ingest +258.4 ps, registers +353.2 ps, output +220.0 ps, delay lines +859.2 ps or more | `make synth` |
| Clock, 575 MHz, whole design before layout | slack not negative | met: +1.1 ps, from the rotation unit's lattice register into stage 1's base multiples of the diagonal | `make synth` |
| Cells, one detection stage, default build | at most 700,000 (plan) | 585,914, 733,396, 653,593 and 575,616 (STAGE 1 to 4) | `make synth` |
| Flops, one detection stage | at most a fifth of its cells (plan) | 20.7%, 20.4%, 20.3% and 20.4% (STAGE 1 to 4) | `make synth` |
| Cells outside the stages, default build | at most 500,000 (plan) | 929,433: QR unit 532,500, LLR unit 230,190, rotation 61,523, penalty lines in RAM 26,589, LLR side line 20,960, store 19,132, output 16,048, registers 10,222, ingress 6,525, channel ingest 3,464, other delay lines and the top level 2,280 | `make synth` |
| Cells, default build | at most 3.3 million (plan) | 3,477,934, of them 711,200 flops | `make synth` |
| Cells, reduced build | above 40,000 (so laid out unit by unit) | 591,701 flat | `make pnr-synth` |
| Layout, reduced build, unit by unit | routed, no DRC, no negative setup or hold slack at both corners | every unit met it (table below) | `make pnr` |
| Equivalence of each routed unit | proved | proved for all 13 laid-out units: 12 under the control rule and against the independent reference, the LLR unit under the control rule with its register record proved on the RTL (table below) | `make pnr` |
| Reduced netlist from unknown state | every control output known | known in reset and for 64 cycles after release | `make pnr-gates-reset` |
| Reduced netlist, one top-level case | passes | `reduced_qpsk_2ss`: 200 of 200 records bit-exact on the flat synthesized netlist | `make pnr-gates-test` |

Figures of `make synth` are before layout, with ideal clocks. Synthesis aims
at 80% of the period and builds the buffer tree of every register output that
reaches 16 or more data pins, and every part and the whole design are timed
against the full period (`tools/README.rst`).

`make pnr` lays out every distinct unit instance of the reduced build with its
own parameters, from `syn/config.mk` and the one SDC with the unit port
budgets. The table below is one run of `make pnr` over the final RTL, two
units at a time with three threads each, which took 78 minutes on a machine
that was also running CI and synthesis, and passed on every unit. Setup and
hold are the worst slacks at the slow (WC) and fast (BC) corners, and every
unit has no unrouted net and no router DRC violation.

| Unit | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Equivalence |
|---|---|---|---|---|---|
| Stage 1 | 149,394 | 21,357.1 | +120.2 / +855.0 | +30.7 / +11.1 | proved (both jobs) |
| Stage 2 | 121,755 | 17,441.8 | +428.1 / +1013.3 | +39.9 / +13.9 | proved (both jobs) |
| QR unit (dmd_qrd) | 199,728 | 29,906.1 | +328.4 / +1049.6 | +49.2 / +18.9 | proved (both jobs) |
| LLR unit (dmd_llr) | 103,459 | 12,931.9 | +182.9 / +881.3 | +58.4 / +26.0 | proved (word-level job and register record proof) |
| Rotation (dmd_rot) | 34,585 | 4,410.7 | +382.6 / +1079.6 | +47.0 / +20.4 | proved (both jobs) |
| Store (dmd_chst) | 6,425 | 2,667.9 | +1137.4 / +1330.0 | +22.4 / +11.6 | proved (both jobs) |
| Registers (dmd_regs) | 13,307 | 1,863.6 | +485.2 / +1056.7 | +77.3 / +35.5 | proved (both jobs) |
| Channel ingest (dmd_chin) | 4,152 | 472.8 | +591.2 / +1066.7 | +28.0 / +23.5 | proved (both jobs) |
| Ingress (dmd_vin) | 8,842 | 1,084.2 | +451.7 / +1004.0 | +29.1 / +17.4 | proved (both jobs) |
| Output (dmd_out) | 13,470 | 3,183.1 | +523.9 / +1040.7 | +37.1 / +5.0 | proved (both jobs) |
| Penalty line of stage 1 (dmd_delay, 864 x 15) | 35,023 | 5,246.5 | +1202.2 / +1356.2 | +40.9 / +15.5 | proved (both jobs) |
| LLR side line (dmd_delay, 121 x 29) | 8,016 | 1,277.6 | +1280.1 / +1402.7 | +46.7 / +17.7 | proved (both jobs) |
| Last slot fields (dmd_delay, 131 x 2) | 1,069 | 129.0 | +1341.2 / +1446.6 | +21.1 / +22.6 | proved (both jobs) |
| Penalty line of the last stage (dmd_delay, 864 x 0) | wires only, not laid out | | | | |

Every unit is proved by two jobs. The first proves the routed netlist equal to
the word-level reference of the unit's own synthesis under the control rule.
The second proves it against the independent reference, except for the LLR
unit, where that job never decided (Known Issues). For that unit the second
job proves on the RTL every register that the synthesis record reports as a
twin of another or as a constant, which is all that the word-level reference
takes on trust (`tools/README.rst`). The record of the final RTL has no such
register, so that proof has nothing to take on trust. On the RTL before the
last change of the LLR unit it proved 80 twins in 28 s, and a planted twin
fault in a copy of that RTL made it fail.

## Release

Release 1.0 is this revision, the four-antenna design. Its RTL and scripts are
those of commit 61286d7, on which every check of the release rule passed:
`.ci/run` from a fresh clone with an empty home folder (6 of 6 targets), the
throughput, latency, QR-rate and accuracy targets above, non-negative slack in
every part and in the whole design (`make synth`), `make pnr` on every unit of
the reduced build with a decided proof each, and `make pnr-gates` (200 of 200
records, every control output known from reset). This revision adds only this
file. The known issues below hold no missing feature, data corruption or hang.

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
- Cells: stage 2 is 733,396 cells against the plan's 700,000, every stage
  has just over a fifth of its cells in flops (20.3% to 20.7%), the parts outside
  the stages are 929,433 cells against 500,000 and the default build is
  3,477,934 against 3.3 million (`make synth`).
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
- The Interface Specification does not give the cycle in which a tone enters
  the QR unit after its last beat, so the channel port cases accept one or two
  cycles there and a frame wait of up to three. The credit return after a
  sink stall is checked to the rate rule, not to the cycle.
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
