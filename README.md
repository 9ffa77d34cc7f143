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
                           (dmd_stage: dmd_ked, 2 x dmd_ksel, dmd_zfl)              |
                ^                                                                  |
                +-------------------- credits, in-flight counts -------------------+
```

## Features

- One to four streams, QPSK to 4096-QAM per stream, K from 1 to 16 and M
  zero-forcing layers set per context at run time.
- MMSE-sorted QR decomposition by CORDIC Givens rotations, one tone every four
  cycles, into a 2,048-tone channel store shared by four contexts.
- Exact Schnorr-Euchner enumeration, a shared shift-and-add candidate generator
  per stage and a single-stage-per-level merge network with a fixed tie rule.
- Max-log LLRs with zero-forcing counter-hypotheses, clipping, noise scaling,
  Gray labels with programmable bit order and polarity.
- Generation-tagged channel and vector streams, shadowed modes committed at
  packet boundaries, error records instead of stalls, counters and interrupt.

The specification is in `doc/`: `interface.rst` (ports, formats, registers),
`algorithm.rst` (every number of the datapath), `qrd.rst` (QR arithmetic),
`test_plan.rst` and `design_review.rst`. The register header is
`include/dmd_regs.h`.

## Build Parameters

The build is set by the macros `DMD_NSS_MAX` (1 to 4), `DMD_K_MAX` (2 to 16),
`DMD_TONES` (64 to 2,048) and `DMD_LLR_W` (5 to 8). The default build is
4, 16, 2,048 and 8. `make pnr` runs at reduced size from the same
configuration and SDC: two streams, K_MAX of 4 and a 128-tone store.
`make synth` times the full size.

## Running

The test command is:

```
make check
```

It runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` in turn,
each with parallel jobs, and ends with a tally of the targets that passed. A
full run from a fresh clone took 53 minutes on 8 cores while other jobs
shared the machine (lint 20, test 8, coverage 19, mutants 3 and formal 1.5
minutes).

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped build and the parameter corners |
| `make elab` | Synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Model tests, unit testbenches and top-level cases |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator |
| `make formal` | SymbiYosys proofs at small builds |
| `make mutants` | Thirty planted faults, each run against the test that should catch it |
| `make snr` | Floating-point BER sweep that fixed the accuracy SNRs |
| `make synth` | Full-size synthesis and timing |
| `make pnr` | Reduced-size layout and equivalence check |

`.ci/run` installs what the flow needs and runs the test command. The
testbench is described in `dv/tb/README.rst`, the proofs in
`dv/formal/README.rst` and the planted faults in `dv/mutants/mutants.tsv`. The tools
that run each step are listed in `tools/README.rst`.

## Measured Results

The results below were measured in this repository. Each names the make target
that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Rate, K up to 8 | 1 vector per cycle | 1.0000 (10,000 vectors over four contexts, every cycle counted) | `make top-test` (four_ctx_throughput) |
| Rate, K 9 to 16 | 1 vector per 2 cycles | 0.5001 (3,000 vectors) | `make top-test` (two_slot_throughput) |
| Latency | at most 100, constant | 87 on every record | `make top-test` |
| Records against the fixed-point model | bit-exact | every record of every case | `make top-test` |
| 64-QAM, K 8, M 2, 20 dB | fixed BER at most 1.10 x float | 9.925e-3 against 9.933e-3 (ratio 0.999), signs agree on 99.998% | `make model-test` |
| 256-QAM, K 16, M 2, 26 dB | fixed BER at most 1.10 x float | 1.088e-2 against 1.088e-2 (ratio 1.000), signs agree on 99.997% | `make model-test` |
| QR rate | 2,048 tones in 8,192 cycles plus latency | 2,048 tones issued in 8,192 cycles, QR latency 221 to 224 cycles | `make unit-chan`, `make unit-qrd` |
| RTL line and branch coverage | 90% each | 98.3% lines, 96.7% branches | `make coverage` |
| Planted faults | 30, at most two waived | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Formal proofs | every task decided | 13 tasks pass: k-induction proofs and their cover tasks | `make formal` |
| Clock | 575 MHz | not met, see Known Issues | `make synth` |
| Cells, reduced build | above 40,000 | 650,888 | `make pnr-synth` |

## Known Issues

Each item is a missed target, a failing or missing check, or a weakness found
by review, with its reason.

- Clock: 575 MHz is not met. Synthesis at the slow corner (ideal clock, wire
  delay by fan-out) reports these worst setup slacks: -327 ps in the QR unit's
  CORDIC direction fan-out (unit alone) and -391 ps in the same cells in the
  default top with the stages as black boxes, -376 ps to -826 ps in the child
  multiple select and the update of a stage (one stage, depending on the
  hierarchy kept), -330 ps in the zero-forcing flip distances, -257 ps in the
  rotation products and -52 ps in the LLR merge (`make synth` on parts,
  `make pnr-synth` on the reduced build). Retiming in each unit, and a third
  and fourth compensation stage in the QR unit, did not close them. The fix
  needs a cut of the high-fan-out direction and select nets, which synthesis
  merges when they are duplicated.
- Full-size synthesis (`make synth`) does not complete on a 24 GB machine. The
  default build is about 6.5 to 7 million cells, measured in two parts (the top
  with stages as black boxes, 870,665 cells, and one stage, 1,535,144 cells).
- Layout (`make pnr`) of the reduced build was stopped for lack of memory at
  clock-tree synthesis after placement, so no routed result, sign-off report or
  equivalence result exists for it. The flow ran end to end on a small
  stand-in design.
- The equivalence job runs with its control rule off, because the checker finds
  no partner for the reset synchronizer's last stage. Resets are still
  compared, but glitches on the reset tree are not checked.
- A failed channel write resent with the same generation is dropped whole. The
  source must resend with the next generation.
- The selection network's two-slot path has no formal proof. Bounded runs at
  K_MAX of 9 did not finish, so the fold is covered by simulation only.
- The zero-forcing penalty side band travels through every stage whatever M is,
  about 150,000 flops in the default build.
- The equivalence proof of one planted fault in the merge cell finishes only in
  the reduced build. The default-build proof did not finish.
- The output-buffer proof runs on a build with LLR_W of 4, below the shipped
  range, so that the buffer stays in flops. The RAM macro path of larger
  builds is covered by simulation only.
- The channel unit testbench has no cycle watchdog of its own. A second run
  with a bound watchdog (`make unit-chan-watchdog`) covers it.
