==============================
Datca-MLD Design Review
==============================

.. contents::
   :local:
   :depth: 1

1 Scope
=======

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. Each finding is a concrete case worked
through the plan. A second reading of the plan and the requirements added the
findings of section 5, a review of the revised specification those of
section 6, the review of the revision for area and timing those of
section 7, the review of the release closure those of section 8, the
review of the eight-antenna revision those of section 9, the review of
the a priori input those of section 10, and the review of the prior stream's
pairing rule those of section 13. The tables give the failing case, its severity, the fix that the
specification carries (or the reason for none) and the test or run that
covers it.

2 Ordinary Operation
====================

The findings on ordinary operation are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - One stream QPSK, K 2, M 1, c_Im 0.1, r~ 1. The counter-hypothesis added the best child's increment twice, giving an LLR of 1.21 where max-log gives 0.40.
     - High
     - The zero-forcing unit outputs a penalty, the flipped increment minus the best increment, and the counter-hypothesis is PED plus penalty.
     - m_odd_1ss, model test of the hand case, paper_4ss_16qam_k6_m3
   * - O2
     - One stream on an estimate whose unused columns are nonzero. The QR projected the stream against streams never sent.
     - High
     - The QR unit zeroes every column at or above NSS first.
     - nss_below_max_unused_cols
   * - O3
     - Two streams, 256-QAM and QPSK, whose norm order swaps per tone. Stages that looked up the modulation by stream index used the wrong constellation on half the tones.
     - High
     - The store entry carries the modulation of every position, and every stage and the LLR unit use it.
     - mixed_mod_2ss_swap
   * - O4
     - One stream 16-QAM at N0 0.1. The MMSE-extended metric picks level 1 where plain ML picks 3, so a plain exhaustive reference would break the full-coverage invariant.
     - Medium
     - Every reference uses the MMSE-extended metric, which the Algorithm Specification states.
     - full_coverage_1ss, qpsk_2ss_k16
   * - O5
     - A held vector of one context blocks another context's old- packet vectors while that context's new channel commits, so they were detected with the new channel.
     - High
     - Both streams carry a two-bit generation. Vectors are admitted, held or answered with a stale record by the admission rules.
     - stale_and_hold, ctx_rewrite_drain

3 Limits, Errors and Mode Changes
=================================

The findings on limits, errors and mode changes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A vector is admitted in the cycle in which the first beat of its context's write arrives with an empty in-flight count, and it is detected with the new mode.
     - High
     - The first beat is registered and raises a pending flag. The commit waits until the flag was visible and no vector is in flight or admitted. Each vector carries its mode fields.
     - Channel unit test, commit rule assertion in the channel checker
   * - L2
     - A context is rewritten while its previous write is still in the QR unit. Completion and commit meet with no priority and stale tones land in another context's range.
     - High
     - A write waits until no earlier tone of its context is in the QR unit. The store address is stamped per tone. One state process per context, commit ahead of error ahead of completion.
     - Channel unit test (back-to-back rewrite beside a live context)
   * - L3
     - A write with tlast on tone 31 of 64, or with no tlast, leaves the context READY with unwritten entries or waiting forever.
     - High
     - A write completes only on the tlast beat that ends the last tone. Anything else fails the write and empties the context.
     - malformed_writes, channel unit test
   * - L4
     - The first beat lands between the APB writes of a mode, so a torn mode commits. A commit right after an N0 write uses stale derived terms.
     - High
     - Shadow registers with an ARM bit written last. An N0 write holds PREADY until its derived terms are in the shadow.
     - Channel unit test, arm_gen_mismatch
   * - L5
     - N0 of zero with a rank-deficient channel gives r_ii of zero.
     - High
     - N0 below 16 is refused with PSLVERR, so r_ii is at least sigma. No reciprocal is formed in detection.
     - near_singular_floor_n0, rank_deficient, apb_errors
   * - L6
     - M equal to the full depth gave K Re survivors at the root.
     - Medium
     - In a zero-forcing layer every parent, the root included, keeps one child.
     - m_full_depth
   * - L7
     - 16-QAM, K 8, full-scale y. Saturated valid PEDs tied with invalid children and the tie rule kept the invalid ones.
     - Medium
     - The sort key has a valid bit above the PED.
     - Selection unit test, fullscale_4096qam

4 Budgets
=========

The findings on budgets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - With two register stages per merge level the selection depth is 9 and the latency 103 cycles.
     - Medium
     - Each merge level is one stage carrying only key and source index. The latency is 98 cycles in the default build after the area and timing revision and the closure work (section 7).
     - four_ctx_throughput latency check, synthesis timing
   * - B2
     - The default build is about two million cells, and a per- vector model with one compile per test would take CI far past ten minutes.
     - Medium
     - Vectorized model, one compile of the default build for every default-build case, parameter corners on small builds.
     - CI wall time in the README
   * - B3
     - For NSS_MAX 1 or 3 with LLR_W 6 or 8 the record is not a whole number of bytes.
     - Low
     - tdata is padded to a multiple of 8 bits.
     - Lint of every parameter corner

5 Second Reading
================

The findings of the second reading are listed below. Each one held for the
plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A context's next write commits while vectors of its current packet still wait behind another context's held vector, and they come back stale. A stalled sink does the same, and steady traffic keeps the drain from ending.
     - High
     - The channel source must not start a context's next write before the tlast vector of the current generation is accepted. The bound checker flags a violation. Waiting for that tlast inside the detector could deadlock, so it is a source rule.
     - ctx_rewrite_drain, source-rule assertion in the top checker
   * - R2
     - A near-singular 64-QAM tone with a saturated ratio puts the slice several levels off, so a child list reaches the merge network unsorted and the best child can be dropped.
     - High
     - The stored ratios and the approximate quotient are removed. The slice is exact, from comparisons of c with multiples of r~_ii, and the lists are sorted by construction.
     - near_singular_floor_n0, fullscale_4096qam
   * - R3
     - An armed mode is taken by whichever write commits next, so a packet still queued behind another context's long write is detected with the next packet's mode.
     - High
     - ARM holds a target generation. Only a commit of that generation copies the shadow.
     - arm_gen_mismatch
   * - R4
     - With a per-vector hold limit, one missing channel blocks every context for one limit per vector, seconds per packet.
     - High
     - After the first expiry the context and generation are marked failed, and later vectors of that generation get an error record at once until the context commits.
     - stale_and_hold
   * - R5
     - Vectors that arrive before a context's first commit, or after a failed write, are answered with error records instead of waiting for their channel.
     - High
     - An EMPTY context holds vectors, subject to the hold limit. Only vectors of a failed generation get an error record at once.
     - empty_ctx_hold
   * - R6
     - A write that lacks only its final tlast also drops the next good write of the same context, because the context does not change.
     - High
     - Dropping after an error also ends at a beat whose generation differs from the failed write's, which starts a new write.
     - missing_tlast_next_gen

6 Review of the Revised Specification
======================================

The specification that answered section 5 was reviewed again by a reviewer who
had only the requirements, the plan and the specification. The findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Two contexts whose packets come in different orders on the two streams. A held vector of context 1 blocks the tlast vector of context 0, whose next write waits for it by the source rule, and context 1's write waits behind context 0's on the channel stream. Both streams stop.
     - High
     - The source rule now says that a write waiting for it must not delay another context's write. A nonzero HOLD_LIMIT bounds a stop. No change to the detector.
     - Interface Specification section 5.1. The case writer's sources follow the rule; no case builds the deadlock.
   * - V2
     - HOLD_LIMIT 4,096 and LENGTH 2,048. The next packet's first vector expires while its own write is still being stored, its generation is marked failed, and the whole packet comes back as NOCHAN.
     - High
     - The hold count stops while the context has a write pending or in WRITE.
     - Vector unit test (hold across a pending write)
   * - V3
     - A failed generation answers 2,047 vectors at once with NOCHAN records. Each counted as in flight, so the next commit, and with it the channel stream for every context, waited on the vector stream.
     - Medium
     - Only vectors admitted with status OK count as in flight. Error records never delay a commit.
     - Vector unit test, bound checkers of the vector input and output units
   * - V4
     - The specification gave no time for WRITE to become READY, no state codes and no rule for a malformed first beat, so a model could admit a vector before its entry was stored.
     - High
     - READY in the cycle after the store write of the last tone, with the QR latency, the state codes and the first-beat rules stated.
     - Channel unit test (cycle model of every output)
   * - V5
     - Accepted and admitted were not said to be one cycle. A register slice at the port could accept a tlast vector that waits for a credit, and the next write could then commit and make it stale.
     - Medium
     - A vector is accepted only in the cycle in which it is admitted. No vector waits inside the detector.
     - Vector unit test, admission assertions of the vector input checker
   * - V6
     - An ARM written after its generation's commit is taken by the write of the same generation value four packets later.
     - Medium
     - ARM_GEN must be one or two generations ahead of the last committed or failed write, checked after a commit in the same cycle. Any other value is refused with PSLVERR, and a commit or write error drops an ARM that falls behind.
     - arm_late_and_pending, arm_commit_race, channel unit test (ARM rule), ARM assertion of the register checker
   * - V7
     - A failed write resent with the same generation is dropped whole, because only a tlast or a change of context or generation ends the drop.
     - Low
     - None. The specification requires a resend to carry the next generation.
     - malformed_writes
   * - V8
     - For K_MAX of 3, 5, 6 or 7 the stated selection depth log2(min(K_MAX, 8)) is not an integer.
     - Low
     - The depth is the ceiling of the logarithm, as the package already computes it.
     - Selection unit test at K_MAX 3, 5, 6 and 7
   * - V9
     - The hold count had no definition, so a limit written after a long hold could expire at once or after 16 million cycles.
     - Low
     - The count is defined: cycles at the head under a hold rule, stopped during a write, saturating, with expiry at HOLD_LIMIT or more.
     - Vector unit test
   * - V10
     - Random initial state with the reset synchronizer's last flop starting low. No register sees a reset edge before the first clock edge in simulation, so the reset checks sampled start values of the record valid, the interrupt and PREADY on that edge.
     - Low
     - A checker fault, since the asynchronous reset clears those flops in silicon. The reset-value checks start at the second edge of the run, and later resets are still checked from their first edge.
     - top-random-1 to top-random-6
   * - V11
     - A write waiting for its context's tlast vector is offered on the channel stream. An offered beat cannot be withdrawn, so every other context's write waits behind it, and the checker looked only at accepted beats.
     - Medium
     - The specification forbids offering the first beat of such a write, and the top checker flags it when it is offered.
     - Checker unit test, source_rule_cross_ctx
   * - V12
     - The APB address decoded from the port drove the counter clear and the read multiplexer, 160 ps short of 575 MHz.
     - Medium
     - The request is registered in the first access cycle and answered from registers two cycles later. Counter events and the clear are registered once. The N0 reciprocal takes two cycles per quotient bit.
     - make synth (register unit), channel unit test (access timing)

7 Revision for Area and Timing
==============================

The revision of the plan for area and timing was reviewed once by a reviewer
who had only the requirements and the plan. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Bottom-up synthesis with each stage as a black box loses the path from one stage's survivor register into the next stage's slice, and the credit return from the output unit into admission. A unit run gives those ports no input delay, or the top's port budget, and the top run sees black boxes without arcs.
     - High
     - Every unit run times its ports between units against a register in the neighbouring unit (clock-to-output plus a wire allowance in, setup plus the same allowance out) and its ports wired to the top's ports against the top's budget, and one timing run links every unit netlist under the top and times the whole design.
     - make synth (whole-design worst slack with the unit at each end of the path)
   * - A2
     - In a 4096-QAM zero-forcing layer the sign-bit flip lane needs a step of up to 32 levels (s of -32 at a0 of 63), so lanes built from adds alone would need a 32-way select of two wide operands, or a product.
     - Medium
     - The sign bit always flips to the innermost level across zero, so its error is abs(c) + r~_ii, one term per parent axis. Every other lane selects among at most 16 steps. The Algorithm Specification states the flip rule.
     - zf_4096qam_outer_levels, model tests of the flip rule against the smallest-increment search
   * - A3
     - At the default build the penalty band of one position is 1,728 bits wide, under a width threshold of 2,000 bits, so the RAM rule never applies and about 166,000 flops stay in delay lines.
     - Medium
     - A band goes into register-file RAM when its width times its wait exceeds about 16,000 bits.
     - Flop count per stage from synthesis (make synth)
   * - A4
     - The budget for everything but the stages (500,000 cells, against 870,000 measured) named no cut, and the revision adds cells outside the stages.
     - Medium
     - The level-unit estimate u is dead once the slice is exact, so its multiply in the rotation unit and any reciprocal kept for it in the QR unit and the store entry are removed (none is left in either). The LLR, rotation and QR units were rebuilt and measured unit by unit.
     - make synth per unit (see the known issues for the parts still above budget)
   * - A5
     - The latency table still counted 4 cycles of enumeration. The slice, the delta products and the lane sums need about 9, which gives 94 cycles, and merge levels of two cycles would give about 116.
     - Medium
     - A new latency table with the enumeration depth, and every merge level closing in one cycle.
     - latency_every_mode, four_ctx_throughput
   * - A6
     - Coupling multiples regenerated in the update cycle chain three adds (43 r = 8 (5 r) + 3 r, then the subtraction from c).
     - Low
     - The multiples are regenerated one cycle before the update.
     - Worst slack of a stage from synthesis (make synth)
   * - A7
     - The lattice was to be shed by row, but the stage of position p is the last reader of column p. The modulation codes were listed as read only by the LLR unit, but every stage reads its own.
     - Low
     - The lattice is shed by column, and each modulation code rides to its own stage and to the LLR unit.
     - mixed_mod_2ss_swap, hiqam_4ss_positions
   * - A8
     - A hold expiry leaves admission registered, a cycle after the vector is admitted. An expiry admitted in the commit cycle reaches the store after the commit and fails the generation that has just committed, so the new packet's vectors become NOCHAN records.
     - Medium
     - The store's state process ignores an expiry that arrives in the cycle after a commit or write error of its context, so the event overrides an expiry admitted in its own cycle, as before.
     - unit-chan (hold expiry in the commit cycle), formal-chst, store checker
   * - A9
     - With the channel input's commit registered, the decision and the copy fall in different cycles. An APB write of the shadow or ARM that takes effect at the end of the decision cycle (for example an ARM for the committing generation) is then checked against the old generation and accepted, while the channel input has already chosen and checked the old mode. The commit copies a mode that was never checked, or drops the accepted ARM without a copy. A stream error that takes effect in the cycle after a new write's first beat likewise leaves the other context's state and ARM unsettled for the check.
     - High
     - The mode check is registered and the decision uses it. The register block flags every cycle at whose end a write takes effect (cycle 2 of a write, the N0 result), and no decision is made when that cycle is the decision cycle or the check cycle before it, or when an earlier event is on the channel input's outputs in the check cycle. The pending flag stays up through the commit cycle, so admission holds the context until it is in WRITE.
     - unit-chan (cycle-exact model, APB write in the decision and commit cycles), arm_commit_race, vec_in_commit_cycle, formal-chan, register checker (shadow and ARM change only in flagged cycles)
   * - A10
     - The store of the default build is 16 rows by 16 columns of register files. The ingress drives the read address and enable of every macro from one register, the write port reaches every macro the same way, and a 16-to-1 row select follows the macro read in the same cycle. Before layout the address net is one unbuffered load of 256 macros, and synthesis times the whole design at -9,842 ps. The read pointers of the penalty delay lines in RAM show the same fault (-2,069 to -3,811 ps).
     - High
     - The RAM wrapper registers its ports once per group of at most eight macros, in copies kept apart from each other, and registers the row select. Its read latency is one constant of the package that the ingress, the output unit and the delay lines read. A delay line keeps its read pointer in a register of its own.
     - make synth (whole-design worst slack), make synth-unit of the store and of a penalty delay line

8 Release Closure
=================

The closure of the last timing misses before the first release was reviewed
once by a reviewer who had only the requirements and the plan. The two
findings below changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A two-entry register slice in front of the vector port, with a back-to-back source at K of 16. The slice takes V2 while V1 is in its second slot, so the wait from acceptance to admission grows 1, 2, 3, 3 cycles, and a held vector keeps the one behind it in the slice for a whole channel write. The latency, counted from acceptance, is then neither constant nor bounded.
     - High
     - No slice sits in front of admission, so acceptance is admission. Every term of the ready that does not depend on the port (credit available, slot busy, the hold flags of each context and generation, hold expiry) is a register, and the port's context and generation fields only select among them. The credit and in-flight counts see the admission through that select alone.
     - latency_every_mode, two_slot_throughput and four_ctx_throughput (latency checked on every record), latency_mixed_slots (wait of every vector and latency of every record under mixed slots, holds and an expiry), gen_edges_ready_drain_write, make synth (whole-design worst slack)
   * - C2
     - Every lattice field delivered two cycles ahead of the survivors, stage 1 included. Stage 1's y and root would then wait two cycles in the rotation unit, and the latency would pass 100 cycles.
     - High
     - Only the stages after the first receive their diagonal and coupling row two cycles ahead. Stage 1 keeps its inputs as they were, and the latency stays 98 cycles.
     - latency_every_mode, make synth (slack of stages 3 and 4)

9 Eight Receive Antennas
========================

The revision to one to eight receive antennas, with a tall QR decomposition,
was reviewed once by a reviewer who had only the requirements and the plan.
The five findings below changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The reduced build (two streams, eight antennas) folds the array into 30 CORDIC channels, more than the whole four-antenna array of the default build. The QR unit would then be about 550,000 cells in one layout run and about 1.3 million in one synthesis run, far above the largest unit either flow has taken.
     - High
     - The QR unit's front, each array element and its output stage register their ports, and both flows descend into the QR unit and take them as parts of their own, with the rest of the unit as glue. No part is larger than the largest part of the four-antenna design.
     - make synth and make pnr part tables (the QR unit's parts named by path)
   * - E2
     - A rewrite behind a drain changes NRX from 4 to 8. The first beat of the rewrite is taken before its commit, so a channel input that masked lanes with the active NRX would clear lanes 4 to 7 of column 0, and tone 0 would be decomposed with four rows missing and no error.
     - Medium
     - The channel input passes every lane unchanged. Only the QR unit masks, with the NRX that the write's commit made active, carried with each tone.
     - nrx_drain_change (nonzero lanes 4 to 7 in the first beat, 4 to 8 and back), nrx_ignored_lanes, unit-chan (random data in every lane, NRX changes at rewrites)
   * - E3
     - NRX placed in a spare field of MODE. Software written for four antennas writes the reserved bits as zero, so every commit carries NRX of 0, is refused, and every context stays EMPTY.
     - Medium
     - NRX has a context register of its own, reset to NRX_MAX, so a host that never writes it uses every antenna.
     - nrx_legacy_mode, nrx_invalid_commit
   * - E4
     - The port data doubles to 256 bits. If the channel beat and the vector data registers kept their enables from the handshake, the acceptance decision, which met the clock by 1.1 ps in the whole design, would drive twice as many enable pins.
     - Medium
     - Both data registers load in every cycle with no enable, and the registered valid or admission qualifies them. A register that must hold takes its enable from a register.
     - make synth (whole-design worst slack), make synth-unit of the channel input and the ingress
   * - E5
     - The planned build list named the four-stream four-antenna build twice and had no build below four antennas and none that splits the rows unevenly between the two elements of a state row.
     - Low
     - The named builds are one stream on one antenna, two on three, four on five, four on four (the four-antenna design) and one on eight, beside the default (four on eight) and the reduced build (two on eight).
     - make lint on every named build, make top-test-antenna (a case set on each)

9.1 Enable Loads of the Eight-Antenna RTL
-----------------------------------------

A review of the eight-antenna RTL, before layout of the default build, found
one further fault, listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E6
     - Single flops enable thousands of flops at the default build. Three bits of the QR unit's frame ring enable about 22,000, 19,000 and 14,000 flops of its delay lines, the QR front's take and launch registers about 1,100 and 2,100, and the rotation's input valid about 4,000. Synthesis buffers each net, but the tree and its skew grow with the build, and only the reduced build is laid out.
     - Medium
     - Every delay line of the QR unit runs its own ring copies, each enabling at most 512 flops, and so does every element column. The QR front keeps a copy of its hold state per word group, and each stream of the rotation takes its own valid copies. The ingress drives the rotation's loads from five kept copies of its slot valid, each enabling at most about 800 flops. The LLR unit's input registers load with no enable, and its wider enables and merge flags run from copies per candidate or per position and axis, the largest enabling 773 flops. Each prefetch slot of the output buffer decodes its loads from a copy of the queue state of its own, so no flop of the output buffer enables more than about 570. A copy loaded from a common register would be merged back by synthesis, so the QR and output buffer copies run from their own reset state. The QR unit's store write valid into the store still has such an enable (Known Issues of the README).
     - unit-qrd (the QR checkers require every copy to equal its original in every cycle), unit-vec (the LLR and output buffer checkers hold every copy equal to its original), formal-out and the top-level cases (rotation, LLR unit and records bit-exact and cycle-exact), make synth-unit of the QR parts, the rotation, the ingress, the LLR unit and the output buffer, make synth, make pnr

10 A Priori Input
=================

The a priori LLR input was reviewed once, before design work, by a reviewer
who had only the requirements and the plan. The five findings below changed
the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A prior FIFO of two entries behind the port's data register, with a registered ready. A beat accepted in cycle t reaches the head in t + 2, so with a beat offered in every cycle the ready runs high, high, low, and vectors with PRIOR set are accepted in only two cycles of three.
     - Medium
     - The FIFO holds four beats, and the ready rule and the round trip of two cycles are stated in the specification.
     - prior_four_ctx_every and prior_two_slot_every (a beat on every vector, every cycle counted), prior_beat_timing, the prior ready check of every testbench run, formal-prior
   * - P2
     - One QPSK stream, K 2, M 2, and one final candidate at +1 with a strong prior for -1. The zero-forcing hypothesis plus its prior change is the smallest on the side of -1, so the LLR favours -1, while the hard decision taken from the candidate with the lowest total still reports +1.
     - Medium
     - The hard decision follows the sign of the a posteriori difference, and the lowest-total candidate decides only where the difference is zero or the bit is clipped. Without priors nothing changes.
     - prior_zf_contrary, prior_exhaustive (both output modes), the LLR unit test's contrary zero-forcing vectors, the model tests of the hard-decision rule
   * - P3
     - The prior source sends one beat twice. Every later vector with PRIOR set, in every context, takes the beat of the vector before it and mismatches until reset. A beat that is lost leaves the last vector of the pass waiting for it forever, past any hold limit, and the vector stream stops.
     - Medium
     - A vector waiting for its beat counts toward the hold limit and then takes a PRIOR record without a beat. A mismatched beat is handled by the pairing rule of section 13, which replaced a realignment up to the next tlast of each stream (cases S1 to S4).
     - prior_repeated_beat, prior_lost_beat_mid, prior_lost_beat_end, prior_tuser_mismatch, unit-vec (tb_vinprior), formal-prior
   * - P4
     - Candidate A has bit value 1 and a true PED of 300,000, saturated to 262,143. Candidate B has bit value 0, PED 262,000 and a prior sum of 10,000. Totals wider than the PED give 262,143 against 272,000, so the difference favours 1, where the exact totals favour 0.
     - Low
     - Totals and hypotheses saturate at the PED ceiling, and a term built from a saturated PED, prior sum or increment takes the ceiling, so a difference keeps the sign of the exact totals or becomes zero.
     - prior_saturation, the LLR unit test's saturated totals and bands, the model tests of the saturation rule
   * - P5
     - The PRIOR bit of the vector port gates the port's ready, and the FIFO's pop loads the admission, on the acceptance path that met 575 MHz by 1.1 ps in the whole design.
     - Low
     - The PRIOR bit only selects between registered terms, and the pop takes its enable through no more logic than the admission.
     - make synth (whole-design worst slack), make synth-unit UNIT=dmd_vin (vec_tready path)
   * - P6
     - Consistent Gaussian priors on 4x4 64-QAM and 256-QAM channels at the accuracy settings of the test plan. The extrinsic mutual information rises up to I_A 0.75 and falls at I_A 0.95 (0.98010 to 0.97994 at 64-QAM and 0.98223 to 0.98169 at 256-QAM in fixed point), and the floating-point K-best falls the same way, so the target that it never decreases with I_A is missed. The list is formed without priors, and a bit whose counter-hypothesis is missing from the list is clipped.
     - Low
     - None. A prior term in the layer keys would break the sorted child lists that the Schnorr-Euchner enumeration and the merge network rely on. The target stays as written and stays missed.
     - make prior-accuracy (the figures), the strict expected failure test_extrinsic_information_does_not_decrease of make model-test, which fails the run if it passes

11 Per-Tone Adaptive K and M
============================

The per-tone choice of K and M was reviewed once, before design work, by a
reviewer who had only the requirements and the plan, with the specification
for reference. The four findings below changed the plan. The reviewer judged
the accuracy target of the revision plausible, because on 4 by 4 256-QAM at
26 dB the strong half of the tones carries about 6% of the bit errors, so
doubling their errors raises the BER by a factor of about 1.06.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Back-to-back vectors of context 0 at BASE 1,024, with a tone of K 16 accepted in cycle A. A slot count looked up by store address needs the base select, an 11-bit add and a 2,048-to-1 bit select before the slot register, about 2.0 to 2.4 ns at the slow corner against the 1.74 ns cycle. Moving the lookup a cycle later would put it into vec_tready.
     - High
     - The ingress keeps one bit per context and tone (4 x TONES bits), set where the tone's K is above 8 and written with the tone's store write. It is read with the port's context and tone directly through a predecoded select, with no add, and only the register that blocks the cycle after a two-slot vector reads it. The bit is valid from the cycle after the store write, which for the last tone is the first cycle in which READY admits a vector. A build with K_MAX of 8 or less keeps no bit.
     - make synth (whole-design run, with the slack of the slot-table path named in its report), make formal (the slot-table proof), the slot-count checker in every top-level case, adapt_rate_mixed_bins
   * - A2
     - A vector with PRIOR set on a tone of K 12 meets a beat of another tone. The specification gives it the slots and the store read of its own outcome, two slots, while the plan had every error record take one slot, so the slot-count checker would fire or the tuser compare would enter the slot path.
     - Low
     - A vector that reads its entry takes the slots of its tone, a PRIOR mismatch included, and an error record that reads no entry takes one slot. The tuser compare stays off the path into the slot register. The checker compares the slot count taken at admission with the entry's K for every vector that reads an entry.
     - adapt_prior_mismatch (one- and two-slot tones), adapt_error_records, adapt_rate_mixed_bins_prior, the slot-count checker in every top-level case
   * - A3
     - Bins 1 and 2 both with K 8 and M 2. An entry that holds only K and M cannot give the record's bin or the per-bin counts, and one that holds only the bin makes every unit after the store look K and M up in the mode.
     - Low
     - The entry holds the bin with its K and M. Every unit after the store takes K and M from the entry, and the record and the counts take the bin from it.
     - adapt_bin_extremes (two bins of equal K and M, records and counts checked), adapt_registers
   * - A4
     - Carrying the adaptive fields of a tone's context, about 106 bits, with every tone through the QR unit's 309-cycle pipeline costs about 33,000 flops.
     - Low
     - None needed. The commit of a write precedes its tones into the QR unit and waits until no tone of an earlier write of the context is left there, so the output stage reads the active fields of the tone's context from the register block. A bound checker asserts that those fields do not change while a tone of the context is in the QR unit.
     - The bound checker of the QR unit's mode fields in every top-level case, adapt_drain_rewrite

12 RTL Review of Release 1.3
============================

The RTL of release 1.3 was read once more as it would be taped out, by a
reviewer who had the requirements, the plan, the specification and the
synthesis reports, and no part in the code. The review found no functional
fault against the specification. It found the hazards below and a list of
style items (formatting, one statement per line, named widths and fields,
port names of the adaptive register block, dead loads and comments), which
were mended with no change of any record, latency or port cycle.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A unit laid out alone takes the synchronized reset at its port rst_n, and the SDC cut that port as it cuts the raw reset at the top. Sign-off checked only setup and hold, so recovery and removal at some 7,100 asynchronous clears, and chan_tready and prior_tready, which read the synchronized reset in the first cycle after it, were timed nowhere.
     - High
     - A unit run keeps the port's input budget on rst_n, so the clears are checked for recovery and removal and the reset's data paths for setup and hold. Sign-off reports recovery and removal at both corners and fails a unit on a negative slack, on a clear that no check reaches or on a missing report line. Only the raw reset at the top stays cut.
     - make pnr (every unit's summary line)
   * - R2
     - The path from the vector port's tone through the slot table into the slot register has 20.9 ps before layout in the whole design, through decode nets of fan-out 103 and 128, and the reduced build, which has no table, is the only one laid out.
     - High
     - None in the RTL. The ingress was laid out alone at the default build with its table.
     - make pnr PNR_TOP=dmd_vin PNR_CONFIG=default, make synth (slot_path.rpt)
   * - R3
     - The slot table's write valid and two-slot bit reach all 8,192 table flops, which hold through a select rather than an enable pin, so the count of enable loads does not see them.
     - Medium
     - None. The fan-out is listed in the README's known issues beside the store write valid.
     - make pnr PNR_TOP=dmd_vin PNR_CONFIG=default
   * - R4
     - The ingress drives the rotation's entry and the vector's K, M and bin from the store's read data through a select, against the rule that every unit registers its outputs.
     - Low
     - None. A register there would add a cycle of latency. The path is timed by the port budgets of both units and by the whole-design run.
     - make synth, make pnr
   * - R5
     - No check asserts that a RAM wrapper never reads and writes one address in one cycle, where the macro's behaviour is not given.
     - Low
     - A bound checker of the wrapper asserts it for every instance.
     - Every top-level, channel, stage and ingress simulation
   * - R6
     - Reads of six-entry axis arrays and of the counter words with indices that synthesis cannot bound, which give any value in a netlist and an unknown in simulation.
     - Low
     - The selects read padded copies through indices of their own width. No reachable value changes.
     - make elab (no warning), make test

13 Pairing of the Prior Stream
==============================

The rule that pairs vectors with PRIOR set with their beats (Interface
Specification, section 5.4) was reviewed three times, each time by a reviewer who
had no part in it and had the requirements and the specification. In the rule
a beat that does not match is refused once and consumed by the next vector
that does not match it, and beats of vectors answered without their own beat
are dropped as late. Rows S1 to S4 are the cases that the earlier realignment
up to the next tlast of each stream never recovered from. Rows S5 to S9 are
faults that the first review found in a version with a late list of two and no
owed count, and row S10 is a fault that remains in the present rule. Rows S1
to S10 give the outcomes of the rule before repeat marks and weak entries were
added. Under the present rule the repeated beat of S2 gives one PRIOR record,
that of v(4).

The second review covered the present rule, in which a beat equal to the beat
accepted before it is suspect, and a vector that consumes a refused beat or a
beat equal to a weak entry turns the late list weak instead of emptying it.
The rule was worked by hand and in a cycle model of section 5.4 written for
the review and not kept in the repository. The review covered the five traffic
cases that the rule was changed for (a beat sent twice in traffic of two
tones, of two contexts by turns, of PRIOR on half the tones and of packets in
two orders, and one beat for a vector with PRIOR clear), the three examples of
section 5.4, and one lost, repeated, wrong-tagged or extra beat in traffic of
two, three and four recurring tags and of distinct tags, with distinct LLRs
and with equal LLRs. It also covered stalls of one to nineteen expiries with
and without such a fault (20,736 model runs), a stray beat among owed beats,
interleaved contexts, neighbouring vectors of equal tag, and reset. The five
cases give one PRIOR record each, two for the beat for a vector with PRIOR
clear, and the three examples come out as section 5.4 states. Traffic without
a fault stays paired through every stall, also where neighbouring vectors
share a tag and LLRs. ``vec_tready`` still depends on no tone, and the rules
for ``prior_tready``, the rate and the latency are unchanged. Rows S11 to S16
are the findings of this review.

The third review covered the rule in which weak entries hold only the beats
that a refused-beat reading still expects and a refusal empties the late list.
The rule was worked in a transaction model of section 5.4 written for the
review and not kept in the repository, in about 210,000 runs of the text as
written and about 200,000 runs of the fix proposed in row S17. The review
covered the case that the rule was changed for (b(4) and b(8) lost in three
tones in packets of three orders) and the same two faults five to nine vectors
apart, one lost, repeated, wrong-tagged or extra beat in traffic of two, three
and four recurring tags and of distinct tags, with distinct and with equal
LLRs, two to four faults at least four vectors apart, stalls of one to twenty
expiries after up to two recovered faults and of up to 150 expiries in the
traffic of the defect, interleaved contexts, neighbouring vectors of equal
tag, the five cases of the second review, the four examples of section 5.4 and
the cases of rows S1, S2, S4 to S7, S11 and S15. The defect case gives the
PRIOR records of v(4) and v(8) alone, and the other spacings give two records
each. Outside the named traffic every statement for one fault and for faults
one after another holds, the four examples come out as written, every list
change keeps every weak entry older than every firm entry, and every stall
outside a fault gives its expiry records and no more. The five cases still
give one PRIOR record each, two for the beat for a vector with PRIOR clear,
and the rows named above keep their outcomes, except the two beats of S5 (row
S17). ``vec_tready`` still depends on no tone, the rules for ``prior_tready``,
the rate and the latency are unchanged, and the compare that can lower the
ready (a head beat equal to a firm entry) is that of the previous rule. The
new list changes need at most one more select level in the list's next state,
driven by the registered weak marks, and none in the ready. The RTL, the
synthesis timing and races of an expiry with the arrival of a beat were not
checked. Rows S17 and S18 are the findings of this review, and row S19 is a
weakness of the present rule that was found when it was built.

In every case HOLD_LIMIT is 500 unless the case says otherwise, v(i) is the
i-th vector with PRIOR set and b(i) is its beat.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - One context, 40 packets of four vectors with PRIOR set on tones 4(p mod 8) to 4(p mod 8) + 3, with b(3), the beat of packet 0's last vector, which carries prior_tlast, lost. The realignment never closed the offset, and every one of the 148 vectors after the third packet got a PRIOR record.
     - High
     - Fixed by the present rule. v(3) meets b(4) and gets a PRIOR record, b(4) stays at the head as refused and v(4) consumes it. Every later vector takes its own beat, so there is one PRIOR record and no idle cycle.
     - prior_lost_tlast_beat, the model tests of the prior stream
   * - S2
     - As S1 with b(3) sent twice. Every vector after the third packet got a PRIOR record.
     - High
     - Fixed by the present rule. v(4) meets the copy and leaves it refused, v(5) consumes it, and b(4) and b(5) are dropped as late in the next two cycles. Two PRIOR records and two idle cycles on the vector stream.
     - prior_repeated_tlast_beat, the model tests of the prior stream
   * - S3
     - As S1 with HOLD_LIMIT 0 and 12 packets. A vector waited for a beat that would never come, with no expiry to end the wait, and the vector stream stopped for good.
     - High
     - Fixed by the present rule. No beat is dropped before a vector has been answered without it, so v(3) is answered from b(4) at once. One PRIOR record, and no vector waits. A vector with PRIOR set whose beat is lost just before the prior stream goes idle still waits for the next beat, as HOLD_LIMIT 0 defines.
     - prior_lost_beat_no_hold, the model tests of the prior stream
   * - S4
     - Contexts 0 and 1 interleaved vector by vector, in packets of four and three vectors with PRIOR set, with the ninth beat lost in mid-packet. 423 of the 452 later vectors got PRIOR records.
     - High
     - Fixed by the present rule, which does not depend on packets or contexts. v(8) meets b(9) of the other context, which stays refused and is consumed by v(9). One PRIOR record.
     - prior_interleaved_lost_beat, the model tests of the prior stream
   * - S5
     - One context on tones 0 to 2,047 in order, with a beat for every vector. Any of the following leaves the beats of more than two vectors that were answered with PRIOR records still to come: the prior source idles for about 1,500 cycles before b(20), so v(20), v(21) and v(22) expire without beats; beats are sent for two neighbouring vectors with PRIOR clear; b(3) is sent three times; b(3) and b(4) are each sent twice; or b(3) is sent twice and b(4) comes after one more expiry. The late list keeps two vectors, so the oldest such beat (b(20) in the first case) is not recognised as late. v(23) refuses it and v(24) consumes it, every later beat is refused by one vector and consumed by the next, the beats fall one vector further behind with every pair, and every later vector gets a PRIOR record until reset. With the tones of S1, which repeat every 32 vectors, the stall gives PRIOR records to v(20) to v(79), and every vector from v(80) on is recorded OK with the priors of the vector 32 before it.
     - High
     - The list holds four vectors, and a vector that expires without a beat and pushes an entry out of a full list raises an owed count. While the count is not zero every head beat is late and lowers it by one whatever its tag, because those beats belong to vectors older than every entry, so a stall longer than the period of the tags cannot clear the count on a tag that repeats. Every case of this row then recovers: the stall gives the three expiry records and no more, and each of the other cases gives at most four PRIOR records. Three or more beats in a row that belong to no vector still overflow the list by refusals, which raise no owed count, and the streams then stay unpaired (README, Known Issues).
     - The model tests of the prior stream, unit-vec (tb_vinprior), formal-prior
   * - S6
     - b(4) carries the tone of v(5), one bit away. v(4) refuses it, v(5) consumes it as its own and is recorded OK with the priors of v(4), and b(5) is then refused by v(6) and consumed by v(7) before b(6) and b(7) are dropped as late. Three PRIOR records, where section 5.4 gives at most two for one beat whose tag is wrong.
     - Low
     - A vector that consumes a refused matching beat empties the list and joins it, so b(5) is dropped as late. One PRIOR record (v(4)), and v(5) is recorded OK with the priors of v(4), because its tag is that of v(5).
     - The model tests of the prior stream, unit-vec (tb_vinprior)
   * - S7
     - v(20) and v(21) carry the same tag and both expire without beats while the prior source idles, so both entries of the late list are equal. When b(20) reaches the head, "that entry and every older one" can leave an empty list, after which b(21) is refused by v(22) and consumed by v(23) and b(22) and b(23) are dropped (four PRIOR records), or a list holding v(21), after which b(21) is dropped (two PRIOR records). The specification does not say which.
     - Low
     - A dropped beat that equals entries removes the oldest of them and every older entry, so b(20) removes v(20) alone and b(21) is then dropped as late. Two PRIOR records. Removing fewer entries can drop a beat too many, which the refusal of the next beat recovers from, while removing more can leave a late beat to be refused and consumed.
     - The model tests of the prior stream
   * - S8
     - b(9) is lost and v(9), the last vector with PRIOR set for a while, expires without a beat. The host then resends v(9) with its beat and no other vector with PRIOR set. The resent beat equals the list entry and is dropped as late, and the resent vector expires again and takes the entry's place, so every resend gets a PRIOR record until a vector of another tag consumes a beat.
     - Low
     - None. A beat whose tag is on the list cannot be told from the late beat of the listed vector. The list empties as soon as a vector of another tag consumes its beat (README, Known Issues).
     - Not covered
   * - S9
     - Section 5.2 lists the registers that vec_tready may depend on (the credits, the slot, the hold count, the prior FIFO's head and the states and flags of the contexts). A vector with PRIOR set is admitted only while the head beat is not late, which compares the head with the late list, so a check of the ready's inputs written from section 5.2 flags a correct design.
     - Low
     - Section 5.2 names the refused mark, the late list and the owed count among the registers that vec_tready may depend on.
     - Not covered; a reading of the specification
   * - S10
     - A stall leaves more than four vectors expired without a beat, so the owed count is not zero, and one beat that belongs to no vector arrives among the owed beats. That beat takes one unit of the count, so the last owed beat arrives with the count at zero and equal to no entry. It is refused and consumed by the next two vectors, whose refusals push entries out of the full list without raising the count, and from then on every beat is refused and consumed by two vectors and every vector gets a PRIOR record until reset. Found by a random check of the ingress against a model of section 5.4 with faults injected.
     - Medium
     - None. It takes two faults, a stall past four expiries and a stray beat within its payoff, and no bounded list tells a stray beat from an owed one (README, Known Issues).
     - Not covered
   * - S11
     - One context and 80 vectors with PRIOR set on tones 0, 1, 0, 1 and so on, with b(5) lost and the prior source idle before b(20) until v(20) alone expires. v(5) refuses b(6) and v(6) consumes it, so the list turns weak. From then on the own beat of every vector equals the weak entry of the vector two before it, so each vector weakens the list again and joins it as a firm entry, and the list never empties. Before v(20) it holds v(19) firm and v(16) to v(18) weak. v(20) expires, pushes out the weak v(16) and raises the owed count to one. b(20) is dropped by the count, and b(21) to b(24) are dropped as late because they equal the firm entries of v(19) and v(20). Each of the first two of these drops removes only an older weak entry of its tone. v(21) then consumes b(25) with status OK, and all 55 records from v(21) to v(75) have status OK with the priors of the vector four after them. Contexts 0 and 1 by turns on one tone give the same. The previous rule, which emptied the list when a vector consumed a beat that was not refused, gives PRIOR records on v(5) and v(20) only.
     - High
     - Fixed in section 5.4. An expiry owes a beat only when it pushes a firm entry out of the list, and a late beat removes the oldest firm entry that it equals and every older entry, firm or weak. In the case above the expiry of v(20) pushes out the weak v(16) and owes nothing, b(20) equals the firm entry of v(20) and empties the list when it is dropped, and v(5) and v(20) get the only PRIOR records. The five cases and every outcome of one fault without a stall are unchanged, and with a stall after a recovered fault every vector outside the stall takes its own beat in the review's model and the model tests.
     - prior_lost_beat_then_expiry (default and reduced); the model tests of an expiry after a lost beat in two-tone traffic and of stalls in alternating traffic
   * - S12
     - One context on tones 0 to 119 in order, with PRIOR on every vector. The prior source idles before b(20) until v(20) to v(23) expire, so the list holds four firm entries and the owed count stays zero. Then (a) a beat for no vector arrives between b(20) and b(21), or (b) b(20) carries a tag of no nearby vector, or (c) v(20) to v(24) expire and b(20) is sent twice, or (d) a beat with the tag of v(20) arrives before b(20) and is consumed by v(20), and then v(21) to v(23) expire. The vectors that refuse and consume the faulty beat join the full list and push out entries of expired vectors, which raises no owed count. The beat of the oldest vector pushed out is then refused and consumed in turn, and from v(24) on (v(25) in case c) every vector gets a PRIOR record until reset. S10 needs more than four expiries, while these cases need three or four, or five with a repeated beat.
     - Medium
     - None. Each case needs a fault among the beats of a stall of three or more expiries, which the recovery statement of section 5.4 leaves out. The proposed expiry marks cure some of these runs but not S10, and add a mark per entry and an owed rule of two sources, so they were not taken with this change (README, Known Issues).
     - Not covered
   * - S13
     - The traffic of S11 without a lost beat. The prior source idles before b(20) until v(20) and v(21) expire, then sends b(20) twice and b(21) on. b(20) is dropped as late and removes the entry of v(20). The copy repeats but is not late, and v(22), whose tone is that of v(20), matches it and consumes it as its own with status OK and the priors of v(20). That empties the list, the entry of v(21) included, so b(21) is not late, and all 58 records from v(22) to the end have status OK with the priors of the vector two before them. With distinct tones the copy gives one PRIOR record, that of v(22), and the streams pair again.
     - Medium
     - None, for the reason of S12: the copy falls among the beats of a stall (README, Known Issues).
     - Not covered
   * - S14
     - Section 5.4 says that a lost beat between two beats equal in tag and LLRs gives two PRIOR records, those of v and v + 1. In the traffic of S11 with b(20) lost instead of b(5) and b(19) and b(21) equal in LLRs, v(20) consumes b(21), which repeats b(19), with a PRIOR record, b(22) is dropped as late and v(21) consumes b(23) with status OK. v + 1 gets no PRIOR record, all records from v(21) to v(77) have status OK with the priors of the vector two after them, and v(78) and v(79) expire. Where the two tones alternate only up to v(22), v(20) to v(23) get four PRIOR records. Two records come out only where v - 1 to v + 2 do not alternate (400 of 400 model runs). The case is not rare, because with NSS 1 and QPSK a beat holds two LLRs, so saturated priors of random bits make two beats of one tag equal once in four.
     - Medium
     - Section 5.4 now gives two PRIOR records only where v - 1 to v + 2 do not alternate, and otherwise states v's record alone and that the streams may stay unpaired until reset. None for the behaviour, because such a stream is the same as one with a repeated beat.
     - The statement checks of the model test of injected faults
   * - S15
     - Three statements of section 5.4 are inexact. First, for one beat whose tag is wrong or one beat for a vector with PRIOR clear it gives the outcome of v to v + 2 and of v + 4 on but not of v + 3. With tones 2, 3, 2, 0 on v to v + 3 and a beat with the tone of v before b(v), v takes that beat, v + 1 refuses b(v), v + 2 consumes b(v) with status OK, and v + 3 gets a PRIOR record for b(v + 1), which equals a weak entry. In the model v + 3 takes its own beat whenever it gets no PRIOR record. Second, the second exception does not happen when the beat for a vector with PRIOR clear equals the beat before it or b(v) in tag and LLRs. It is then taken for a repeated beat, gives one PRIOR record (v or v + 1), and every other vector takes its own beat (11,859 of 11,859 model runs). Third, "however many vectors expired" holds only when no other fault meets the stall (S10 to S13).
     - Low
     - Taken into section 5.4 as proposed, except that the stall sentence now reads that the beats are dropped also after a fault that the rules recovered from, as long as no fault falls among the beats of the stall.
     - The statement checks of the model test of injected faults
   * - S16
     - Section 4 says that reset clears the last accepted beat, so that the first beat after reset never repeats. Read as a register cleared to zero, a first beat with context 0, tone 0, generation 0 and all LLRs zero repeats. When that beat belongs to no vector, v(0) consumes it with a PRIOR record and b(0) is dropped as late, one PRIOR record, where the rule as meant gives two (v(0) refuses it, v(1) consumes it, and b(0) and b(1) are dropped). A checker and the RTL can then disagree on this beat.
     - Low
     - Section 4 now says that the first beat after reset never repeats, whatever its content. The ingress keeps a flag of a beat accepted since reset beside the last accepted beat, which its port register holds.
     - The reset sequence of the ingress's prior testbench and the model test of reset
   * - S17
     - One context on tones 0 to 199 in order, with PRIOR on every vector and beats sent for two neighbouring vectors with PRIOR clear just before b(10), with tags of no nearby vector and different LLRs (a case of row S5). v(10) refuses the first of them and v(11) consumes it. v(12) refuses the second, which empties the list and drops the firm entries of v(10) and v(11), and v(13) consumes it. b(10) then equals no entry, so v(14) refuses it and v(15) consumes it, every later beat is refused by one vector and consumed by the next, and every vector from v(10) on gets a PRIOR record until reset. The previous rule kept the list at a refusal, dropped b(10) to b(13) as late and gave four PRIOR records, as row S5 states, and the known-issues list names only three or more such beats. In traffic of two to four recurring tags and of distinct tags the text fails to recover in 1,600 of 2,400 model runs of two such beats, and recovers only where the second beat repeats the first.
     - Medium
     - Taken into section 5.4. A vector that refuses a beat removes every weak entry and joins as a firm entry, as a vector that consumes a beat that does not match does. A vector that consumes a refused matching beat keeps only the entry of the vector that refused it, as a weak entry, and joins as a firm entry. The rule then differs from the present text only where a refused beat is consumed without a match, and it makes the sentence that the weak entries leave the list at a beat that fits neither reading exact. In the model the fix gives the four PRIOR records of v(10) to v(13) in 2,400 of 2,400 runs of two such beats and keeps every result of this review. Among two faults zero to three vectors apart, which section 5.4 does not state, it recovers in 635 runs that the text does not and fails in 12 that the text recovers from (two neighbouring beats sent with one wrong tag of no nearby vector in traffic of two tags, which the previous rule also failed). It adds no term to ``vec_tready``.
     - prior_two_extra_beats (default, stress and reduced), the sequence of two beats for vectors with PRIOR clear in the ingress's prior testbench, and the model tests test_two_beats_for_no_vector_in_a_row_recover and test_cycle_level_two_stray_beats_in_a_row
   * - S18
     - Section 5.4 says of the later fault of its named traffic that w consumes the faulty beat with a PRIOR record and that the next beats with the tags of w - 1 and w are dropped as late. On tones 0, 1 and 2 in turn with b(3) lost and b(5) sent with the tone of v(3), v(3) refuses b(4) and v(4) consumes it, so w is v(5). v(5) consumes the wrong beat with a PRIOR record, but b(6), with the tone of v(3), is not late and v(6) consumes it as its own. No beat is dropped, and v(3) and v(5) get the only PRIOR records, the outcome stated for one fault. On the tones 2, 1, 0, 1, 2, 1, 2, 0, 1, 2, 0, 2, 0, 2, 1, 2, 0, 1, 0, 2, repeated, with b(7) and b(9) lost, only b(11), which carries the tag of w, is dropped, and v(10) to v(20) get PRIOR records or the priors of other vectors before the streams pair again. In 635 of 774 model runs of the named case the statements for one fault hold, so the paragraph names more traffic than breaks them, and its sentence on dropped beats holds in neither example.
     - Low
     - Taken into section 5.4, which also requires that no beat is dropped as late after u + 1 consumes the refused beat, because such a drop settles the reading, and gives the later fault precedence over the sentence on a beat for a vector with PRIOR clear in an alternation. The sentence ends with "w consumes it with a PRIOR record and joins the list with w - 1 as firm entries, and later vectors may take the beats of other vectors with status OK or get PRIOR records, so that the streams may stay unpaired until reset." The opening sentence of the paragraph says that every traffic that breaks the statements above is named in it and that some of the named traffic recovers as from one fault, in place of "it is named here exactly".
     - prior_wrong_tag_ends_alternation (default, stress and reduced), and the model tests test_later_fault_at_the_break_of_an_alternation, test_later_fault_after_a_late_drop_recovers_as_one_fault, test_extra_beat_at_the_break_follows_the_later_fault_statement and the named-traffic checks of test_faults_one_after_another_recover
   * - S19
     - One context on tones 0 to 39 in order with PRIOR on every vector. The prior source idles before b(20) until v(20) expires, and then sends a beat with the tag of v(22) for no vector ahead of b(20). v(21) refuses it and v(22) consumes it with status OK, which leaves only the entry of v(21) in the list, so the firm entry of the expired v(20) is gone and b(20) is refused in turn. From then on every vector gets a PRIOR record until reset. The rule before this change kept every entry, weak, at that consumption, and recovered. In a model of section 5.4 written for this row and not kept in the repository, one fault among the beats of a stall of one to six expiries left the streams unpaired in 1,759 of 6,000 runs, against 1,713 under the previous rule. The previous rule recovered in 46 runs in which the present rule does not, and the present rule recovers in no run in which the previous rule does not.
     - Low
     - None. Section 5.4 leaves out faults among the beats of a stall. Keeping the entries of expired vectors at that consumption would break the rule that every weak entry is older than every firm entry, and keeping every entry, as before, left a stale firm entry of a repeated-beat reading to drop the own beat of a later vector after a lost beat between equal beats followed four vectors later by a second lost beat, a case the present rule must recover from. The weakness is in the README's known issues.
     - Not covered
