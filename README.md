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
            dmd_candgen for the couplings), two dmd_ksel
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
configuration and SDC: two streams, K_MAX of 4 and a 128-tone store.
`make synth` times the full size bottom-up, unit by unit.

## Running

The test command is:

```
make check
```

It runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` in turn,
each with as many parallel jobs as the machine has cores, and ends with a tally
of the targets that passed. A full
run of `.ci/run` from a fresh clone took 11 minutes on an otherwise idle
8-core machine (lint 1.1, elab under 0.1, test 2.3, coverage 4.0, formal 1.1
and mutants 2.0 minutes), and 13 and 18 minutes while layout jobs shared it.
The runs used 47 to 59 minutes of CPU time, so a 2-core machine needs about
30 to 40 minutes.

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
| `make pnr` | Reduced-build synthesis, layout, sign-off summary and equivalence check (`PNR_TOP=<unit>` lays out one unit) |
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
| Latency | at most 100, constant | 96 on every record (18 modes in latency_every_mode, 10,000 records in four_ctx_throughput) | `make top-test` |
| Records against the fixed-point model | bit-exact | every record of every case | `make top-test` |
| 64-QAM, K 8, M 2, 20 dB | fixed BER at most 1.10 x float | 9.925e-3 against 9.933e-3 (ratio 0.999), signs agree on 99.998% | `make model-test` |
| 256-QAM, K 16, M 2, 26 dB | fixed BER at most 1.10 x float | 1.088e-2 against 1.088e-2 (ratio 1.000), signs agree on 99.997% | `make model-test` |
| QR rate | 2,048 tones in 8,192 cycles plus latency | 2,048 tones issued in 8,192 cycles | `make unit-chan`, `make unit-qrd` |
| RTL line and branch coverage | 90% each | 96.6% lines, 95.2% branches, 49 of 49 cover points | `make coverage` |
| Planted faults | 30, at most two waived | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Formal proofs | every task decided | 19 tasks pass: k-induction and one-step proofs, one bounded run of depth 24, and their cover tasks | `make formal` |
| Cells, one detection stage, default build | at most 700,000 (plan) | 508,483, 666,214, 604,448 and 551,891 (STAGE 1 to 4); the old stage was 1,535,144 | `make synth` |
| Flops, one detection stage | at most a fifth of its cells (plan) | 21.2%, 20.4%, 20.0% and 19.5% (STAGE 1 to 4) | `make synth` |
| Cells outside the stages, default build | at most 500,000 (plan) | 812,695: QR unit 515,777, LLR unit 194,258, rotation 52,139, LLR side line 20,960, registers 10,645, store 7,388, ingress 4,669, channel ingest 2,903, output 1,802, other delay lines 2,154 | `make synth` |
| Cells, default build | at most 3.3 million (plan) | 3,143,739, of them 624,393 flops | `make synth` |
| Clock, 575 MHz, default build before layout | slack not negative | not met: whole design -9,842 ps (ingress store read address into the store macros), parts from -342 ps (stages) to -7 ps, see Known Issues | `make synth` |
| Cells, reduced build | above 40,000 (so laid out unit by unit) | 553,852 flat | `make pnr-synth` |
| Layout, reduced build, unit by unit | routed, no DRC, no negative setup or hold slack at both corners | eight units met it: stage 1 (137,898 cells, setup +134.9 ps, hold +46.4 / +18.7 ps at the slow / fast corner), channel ingest, ingress, registers, rotation, output, QR unit, LLR unit (setup +96 to +372 ps at the slow corner, hold +14 to +70 ps); the store has 898 router DRC violations; stage 2 and the delay lines were not laid out, see Known Issues | `make pnr PNR_TOP=<unit>` |
| Equivalence of each routed unit | proved | proved for seven units (stage 1 included) under the control rule and against the independent reference; the LLR unit is proved against the word-level reference and undecided against the independent one | `make pnr PNR_TOP=<unit>` |
| Reduced netlist from unknown state | every control output known | known in reset and for 64 cycles after release | `make pnr-gates-reset` |
| Reduced netlist, one top-level case | passes | `reduced_qpsk_2ss`: 200 of 200 records bit-exact on the flat synthesized netlist | `make pnr-gates-test` |

Figures of `make synth` are before layout, with ideal clocks and wire delay by
fan-out, so a net that fans out to many macros is not yet buffered. The unit
layouts other than stage 1 were run before the last timing changes to the
stage, LLR, rotation and register units. Stage 1 and the reduced netlist runs
are of the final RTL.

## Known Issues

Each item is a missed target, a failing or missing check, or a weakness found
by review, with its reason.

- Clock: 575 MHz is not met before layout. `make synth` of the default build
  (ideal clocks, wire delay by fan-out) gives a whole-design worst setup slack
  of -9,842 ps, on the ingress's store read address register, whose net fans
  out unbuffered to every macro of the 2,048-tone store (-7,292 ps at the
  macro pins). The free-running pointers of the penalty delay lines in RAM
  show the same effect (-2,069 to -3,811 ps). Such nets need a register
  copy per group of macros, which the RTL does not have yet. Within the
  parts the worst slacks are -283 to -342 ps in the stages, -353 ps in the QR
  unit, -141 ps in the LLR unit, -131 ps in the rotation, -11 ps in the
  channel ingest and -7 ps in the ingress. In a stage the worst path is the lane distance of the
  enumeration (`up_e3_q` to `lane_over_e4_q` in `dmd_kenum`), which meets the
  clock with +39 ps when `dmd_kenum` is synthesized alone, so the shared step
  and threshold buses that fan out to 16 enumerators are the likely cause.
  The coupling generator adds, the last update cycle and the Re subtraction of
  stage 1 also miss by up to 168 ps. In the QR unit synthesis folds the pair
  of precomputed CORDIC sums and their select back into one 29-bit adder
  behind the direction and skip copies. Two attempts were made on each unit.
  In the reduced build every unit laid out so far meets setup after placement
  and repair (stage 1 +134.9 ps, QR unit +96.2 ps), so most of the part
  figures are estimates that layout improves, but the macro fan-out is not.
- Flops of a stage: STAGE 1 has 21.2% and STAGE 2 20.4% of its cells in flops,
  above the plan's one fifth (`make synth`). The parent and Re-survivor delay
  lines, shorter than the 16 cycles from which the delay module moves a line
  into RAM, hold most of them.
- Area outside the stages: 812,695 cells against the plan's 500,000
  (`make synth`). The QR unit alone is 515,777 cells, the LLR unit 194,258.
- Cross-unit paths: the channel ingest's commit, error and register events,
  the vector ingress's hold-failure and accept events and the output unit's
  completion event leave their units without a register. Registering the
  commit would move it one cycle later, which the specification and
  `arm_commit_race` fix.
- A failed channel write resent with the same generation is dropped whole. The
  source must resend with the next generation.
- The selection network at two slots is proved in two parts, the fold with
  the merge tree's root cut (K_MAX 10 and 16) and the merge cell alone (8, 10
  and 16 entries), with keys narrowed to five bits. The whole network is
  proved end to end only at K_MAX 3 and 4.
- The output-buffer proof runs through the RAM wrapper with the behavioural
  model of the 32x46 macro tile. The wrapper's 128x64 and 64x64 tiles are
  covered by simulation and lint alone.
- The equivalence proof of one planted fault in the merge cell finishes only in
  the reduced build. The default-build proof did not finish.
- The channel unit testbench has no cycle watchdog of its own, so the test list
  runs it with a bound watchdog (`make unit-chan-watchdog`) in place of
  `make unit-chan`.
- The ARM generation, sample alignment and admission-rule cases run on the
  default build only, with no reduced-build run.
- The reduced build is 553,852 cells flat against the plan's 250,000, so it
  is laid out unit by unit (`make pnr PNR_TOP=<unit>`). `make pnr` builds a
  unit with its default parameters, so only stage 1 can be laid out alone,
  and stage 2 and the delay lines have no routed result. Paths between units
  are covered by the port budgets, not by one routed netlist.
- The channel store (`make pnr PNR_TOP=dmd_chst`) does not route cleanly:
  898 router DRC violations with a 2 um macro halo, mostly M4 spacing beside
  the register files' pin edges, and 1,923 with a 10 um halo, most against
  the supply nets. Extraction then refuses the layout, so it has no slack or
  equivalence result.
- The equivalence job of the routed LLR unit against the independent
  reference ends with no answer (no relation found between the registers),
  and a run with the reset named was stopped after 15 minutes. The job
  against the word-level reference proves it.
- No release is named, because the sign-off of `make pnr` (575 MHz with no
  negative slack on a whole routed block) is not met.
