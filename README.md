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
an empty home folder, took 19.5 minutes on an otherwise idle 8-core machine
(lint 2.7, elab 0.1, test 5.7, coverage 6.3, formal 1.7 and mutants 2.9
minutes). Its CPU time was not measured. An earlier run of the same checks
used about five minutes of CPU time per minute of wall time, which puts a
2-core machine at about an hour.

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
| Latency | at most 100, constant | 98 on every record (18 modes in latency_every_mode, 10,000 records in four_ctx_throughput); 47 in the reduced build | `make top-test` |
| Records against the fixed-point model | bit-exact | every record of every case | `make top-test` |
| 64-QAM, K 8, M 2, 20 dB | fixed BER at most 1.10 x float | 9.925e-3 against 9.933e-3 (ratio 0.999), signs agree on 99.998% | `make model-test` |
| 256-QAM, K 16, M 2, 26 dB | fixed BER at most 1.10 x float | 1.088e-2 against 1.088e-2 (ratio 1.000), signs agree on 99.997% | `make model-test` |
| QR rate | 2,048 tones in 8,192 cycles plus latency | 2,048 tones issued in 8,192 cycles | `make unit-chan`, `make unit-qrd` |
| RTL line and branch coverage | 90% each | 97.3% lines, 96.2% branches, 49 of 49 cover points | `make coverage` |
| Planted faults | 30, at most two waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Formal proofs | every task decided | 19 tasks pass: k-induction and one-step proofs, one bounded run of depth 24, and their cover tasks | `make formal` |
| Clock, 575 MHz, each part, default build before layout | slack not negative | met by every part but two: stage 1 +25.0 ps, stage 2 +3.1 ps, QR unit +209.9 ps, LLR unit +188.6 ps, rotation +306.9 ps, store +611.6 ps, ingress +225.3 ps, channel ingest +264.8 ps, registers +353.2 ps, output +220.0 ps; stage 3 -36.6 ps and stage 4 -26.0 ps, see Known Issues | `make synth` |
| Clock, 575 MHz, whole design before layout | slack not negative | not met: -265.4 ps, from the channel ingest into the QR unit's input registers, see Known Issues (the store macro fan-out, -9,842 ps before, is gone) | `make synth` |
| Cells, one detection stage, default build | at most 700,000 (plan) | 593,076, 736,996, 655,335 and 577,925 (STAGE 1 to 4) | `make synth` |
| Flops, one detection stage | at most a fifth of its cells (plan) | 20.5%, 20.3%, 20.3% and 20.3% (STAGE 1 to 4) | `make synth` |
| Cells outside the stages, default build | at most 500,000 (plan) | 924,469: QR unit 529,280, LLR unit 228,871, rotation 61,523, penalty lines in RAM 26,589, LLR side line 20,960, store 19,132, output 16,048, registers 10,222, ingress 6,366, channel ingest 3,480, other delay lines 1,990 | `make synth` |
| Cells, default build | at most 3.3 million (plan) | 3,487,801, of them 712,637 flops | `make synth` |
| Cells, reduced build | above 40,000 (so laid out unit by unit) | 592,521 flat | `make pnr-synth` |
| Layout, reduced build, unit by unit | routed, no DRC, no negative setup or hold slack at both corners | every unit met it (table below) | `make pnr` |
| Equivalence of each routed unit | proved | proved for 12 of 13 laid-out units under the control rule and against the independent reference; the LLR unit is proved against the word-level reference and undecided against the independent one | `make pnr` |
| Reduced netlist from unknown state | every control output known | known in reset and for 64 cycles after release | `make pnr-gates-reset` |
| Reduced netlist, one top-level case | passes | `reduced_qpsk_2ss`: 200 of 200 records bit-exact on the flat synthesized netlist | `make pnr-gates-test` |

Figures of `make synth` are before layout, with ideal clocks. Synthesis aims
at 80% of the period and builds the buffer tree of every register output that
reaches 16 or more data pins, and every part and the whole design are timed
against the full period (`tools/README.rst`).

`make pnr` lays out every distinct unit instance of the reduced build with its
own parameters, two at a time, from `syn/config.mk` and the one SDC with the
unit port budgets. The units of the final RTL were run by the per-unit rule
of `make pnr` (`pnr-one`), two at a time and smaller units first, and the
table below lists them. Setup and
hold are the worst slacks at the slow (WC) and fast (BC) corners, and every
unit has no unrouted net and no router DRC violation.

| Unit | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Equivalence |
|---|---|---|---|---|---|
| Stage 1 | 154,638 | 21,885.4 | +128.9 / +877.5 | +39.3 / +15.8 | proved (both jobs) |
| Stage 2 | 122,352 | 17,499.3 | +78.4 / +836.5 | +35.9 / +10.7 | proved (both jobs) |
| QR unit (dmd_qrd) | 199,095 | 29,878.5 | +328.5 / +1026.2 | +46.6 / +18.8 | proved (both jobs) |
| LLR unit (dmd_llr) | 102,177 | 12,817.1 | +149.4 / +855.4 | +55.8 / +22.6 | proved against the word-level reference, undecided against the independent one |
| Rotation (dmd_rot) | 34,585 | 4,410.7 | +382.6 / +1079.6 | +47.0 / +20.4 | proved (both jobs) |
| Store (dmd_chst) | 6,425 | 2,667.9 | +1137.4 / +1330.0 | +22.4 / +11.6 | proved (both jobs) |
| Registers (dmd_regs) | 13,307 | 1,863.6 | +485.2 / +1056.7 | +77.3 / +35.5 | proved (both jobs) |
| Channel ingest (dmd_chin) | 4,199 | 476.4 | +590.5 / +1058.2 | +29.1 / +23.1 | proved (both jobs) |
| Ingress (dmd_vin) | 8,640 | 1,053.2 | +424.1 / +936.0 | +28.3 / +16.0 | proved (both jobs) |
| Output (dmd_out) | 13,470 | 3,183.1 | +523.9 / +1040.7 | +37.1 / +5.0 | proved (both jobs) |
| Penalty line of stage 1 (dmd_delay, 864 x 15) | 35,023 | 5,246.5 | +1202.2 / +1356.2 | +40.9 / +15.5 | proved (both jobs) |
| LLR side line (dmd_delay, 121 x 29) | 8,016 | 1,277.6 | +1280.1 / +1402.7 | +46.7 / +17.7 | proved (both jobs) |
| Last slot fields (dmd_delay, 131 x 1) | 791 | 83.7 | +1342.8 / +1448.2 | +23.8 / +24.8 | proved (both jobs) |
| Penalty line of the last stage (dmd_delay, 864 x 0) | wires only, not laid out | | | | |

## Known Issues

Each item is a missed target, a failing or missing check, or a weakness found
by review, with its reason.

- Clock, parts: stages 3 and 4 miss 575 MHz by 36.6 and 26.0 ps in `make
  synth`, on the path from the stage's lattice input into the base multiples
  of the diagonal (`u_kmult.low_q`, `high_q`, `thr_e0_q`), timed against the
  unit port budget of a register in the previous stage plus 150 ps of wire.
  The adds were moved to the first stage cycle to give the lane sum a second
  cycle inside the same latency. Stages 1 and 2, built the same way, meet
  with 25.0 and 3.1 ps. Two attempts were made on each side of the stage.
- Clock, whole design: the timing run of all unit netlists gives -265.4 ps.
  The channel ingest's tone-issue valid leaves the unit through logic (an AND
  of three register decodes), and in the whole design it drives the QR unit's
  input enables and the ingest's own assembly registers (-265.4, -194.8 and
  -132.7 ps). Registering it needs a second copy of the 540-bit tone. The
  ingress's credit and in-flight counts miss by up to 65.4 ps from the vector
  port's tuser, which the top's budget gives 350 ps, and one stage-to-stage
  path into the enumeration's magnitude register by 15.0 ps. The channel and
  vector ready ports (`chan_tready`, `vec_tready`) and the tone-issue valid
  are the unit outputs that stay unregistered.
- Cells: stage 2 is 736,996 cells against the plan's 700,000, every stage has
  just over a fifth of its cells in flops (20.3% to 20.5%), the parts outside
  the stages are 924,469 cells against 500,000 and the default build is
  3,487,801 against 3.3 million (`make synth`). The closure work added cells:
  the RAM wrapper's port copies and the output buffer's prefetch queue, the
  split adds of the coupling generator and the enumeration, and the 80% aim
  of synthesis.
- The routed LLR unit is proved against the word-level reference under the
  control rule. The job against the independent reference ends with no
  answer (no relation found between the registers) after about five minutes.
  A job run by hand with the reset named (rst_n low for two cycles) ran out
  of its 25-minute budget with no answer as well.
- The delay line of depth zero (the penalty band of the last stage) is only
  wires with port buffers, so `make pnr` reports it as not laid out.
- Of the layouts, stage 1 and the QR unit were synthesized with the
  buffer-tree setting of the synthesis script and the other units before it
  was added. All are of the final RTL.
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
  the reduced build. The default-build proof did not finish. A planted fault
  in the QR unit's Q1^H clamp (m50) is equivalent by reasoning, but its proof
  did not finish, so it is one of the two waived rows.
- `commit_offset_sweep` sweeps the first beat of a rewrite across a burst of
  old vectors. The commit at the end of a drain is checked against the model
  by the drain cases, not swept cycle by cycle.
- One run of the channel unit testbench at the reduced build reported 116
  failed-flag mismatches during the event rework and could not be repeated.
  Three reruns and every later run passed. A stale compiled image is the
  suspected cause, but this was not shown.
- No release is named, because the whole-design timing at 575 MHz is not met
  and the LLR unit's proof against the independent reference is undecided.
