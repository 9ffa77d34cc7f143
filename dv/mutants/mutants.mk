# ==============================================================================
# mutants.mk : planted-fault check of the unit tests
# ==============================================================================

MUTANTS_OUT  := $(abspath $(BUILD))/mutants
MUTANTS_JOBS ?= $(JOBS)
MUTANTS_IDS  ?=

.PHONY: mutants

# Every row of the table. A kill is read from the simulator's status files, and
# a row whose unit fails its own tests on the unchanged RTL fails the run.
mutants:
	SIM_VERDICT="$(SIM_VERDICT)" dv/mutants/run.sh --build $(MUTANTS_OUT) --jobs $(MUTANTS_JOBS) \
	  $(MUTANTS_IDS)

# ------------------------------------------------------------------------------
# Tests added for mutants
# ------------------------------------------------------------------------------
# Rows of the table name unit-chan-watchdog, so that name stays as another
# name for unit-chan
.PHONY: unit-chan-watchdog

unit-chan-watchdog: unit-chan

# The LLR testbench reads the output valid only when it is high, so an unknown
# valid after reset passes it. This run holds the input idle after each reset.
UNIT_TESTS += unit-vec-llr-reset

.PHONY: unit-vec-llr-reset

unit-vec-llr-reset:
	$(SIM_RUN) -f dv/unit/vec/llr_reset.f --top tb_llr_reset
	$(SIM_RUN) $(VEC_SMALL) -f dv/unit/vec/llr_reset.f --top tb_llr_reset

# ------------------------------------------------------------------------------
# Equivalence proofs of the surviving mutants, run apart from the mutant run
# ------------------------------------------------------------------------------
MUTANTS_SMALL := DMD_NSS_MAX=2 DMD_K_MAX=4 DMD_TONES=128 DMD_LLR_W=8

.PHONY: mutants-equiv mutants-equiv-controls mutants-equiv-lemmas

# Planted faults that change their module, so each of these proofs must fail
MUTANTS_CONTROLS := --table dv/mutants/controls.tsv --differs

mutants-equiv-controls:
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-c01 c01 dmd_regs_gain $(MUTANTS_CONTROLS)
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-c02 c02 dmd_regs_gain $(MUTANTS_CONTROLS)
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-c03 c03 dmd_regs_gain $(MUTANTS_CONTROLS)
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-c04-small c04 dmd_llr_min $(MUTANTS_CONTROLS) \
	    $(MUTANTS_SMALL)

# Faults that change their module's outputs only in cycles in which no other
# unit reads them, or not at all. Each proof binds a check of the faulty
# value into the unchanged module and proves it in every reachable cycle.
mutants-equiv-lemmas:
	$(SBY) -f -d $(MUTANTS_OUT)/lemma-m65 dv/mutants/lemmas/m65.sby
	$(SBY) -f -d $(MUTANTS_OUT)/lemma-m67 dv/mutants/lemmas/m67.sby

mutants-equiv: mutants-equiv-lemmas
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-m03 m03 dmd_qrd_out
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-m17-k2 m17 dmd_ksel --nomatch '*a_first' DMD_K_MAX=2
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-m17-small m17 dmd_ksel --nomatch '*a_first' \
	    $(MUTANTS_SMALL)
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-m26 m26 dmd_chin
	dv/mutants/equiv.sh $(MUTANTS_OUT)/equiv-m26-small m26 dmd_chin $(MUTANTS_SMALL)
