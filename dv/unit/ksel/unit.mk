# ==============================================================================
# unit.mk : selection network unit test and formal proof
# ==============================================================================

KSEL_DIR       := dv/unit/ksel
KSEL_BUILD     := $(BUILD)/unit_ksel
KSEL_K_MAX     := 16 8 4 2
KSEL_SEED      ?= 1
KSEL_VLT_FLAGS ?=
VERILATOR      ?= verilator
SBY            ?= sby

KSEL_SIM_RUNS  := $(addprefix unit-ksel-sim-,$(KSEL_K_MAX))
KSEL_VLT_RUNS  := $(addprefix unit-ksel-vlt-,$(KSEL_K_MAX))

UNIT_TESTS += unit-ksel

.PHONY: unit-ksel formal-ksel $(KSEL_SIM_RUNS) $(KSEL_VLT_RUNS)

unit-ksel: $(KSEL_SIM_RUNS) $(KSEL_VLT_RUNS)

# ------------------------------------------------------------------------------
# Simulator, one build per K_MAX
# ------------------------------------------------------------------------------
$(KSEL_SIM_RUNS): unit-ksel-sim-%:
	@mkdir -p $(KSEL_BUILD)/sim_k$*
	$(SIM_RUN) -f $(KSEL_DIR)/files.f --top tb_ksel +define+DMD_K_MAX=$* \
	  +seed=$(KSEL_SEED) > $(KSEL_BUILD)/sim_k$*/run.log 2>&1 \
	  || { tail -n 40 $(KSEL_BUILD)/sim_k$*/run.log; exit 1; }
	@grep -q '^PASS' $(KSEL_BUILD)/sim_k$*/run.log \
	  || { tail -n 40 $(KSEL_BUILD)/sim_k$*/run.log; exit 1; }
	@grep '^K_MAX' $(KSEL_BUILD)/sim_k$*/run.log

# ------------------------------------------------------------------------------
# Verilator, the same testbench for coverage
# ------------------------------------------------------------------------------
# The log is searched for errors too, because a run that is told to go on past
# a failed assertion still exits with zero.
$(KSEL_VLT_RUNS): unit-ksel-vlt-%:
	@mkdir -p $(KSEL_BUILD)/vlt_k$*
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps $(KSEL_VLT_FLAGS) \
	  +define+DMD_K_MAX=$* -f $(KSEL_DIR)/files.f --top-module tb_ksel \
	  -Mdir $(KSEL_BUILD)/vlt_k$* -o tb_ksel -j 0 > $(KSEL_BUILD)/vlt_k$*/build.log 2>&1 \
	  || { tail -n 40 $(KSEL_BUILD)/vlt_k$*/build.log; exit 1; }
	cd $(KSEL_BUILD)/vlt_k$* && ./tb_ksel +seed=$(KSEL_SEED) > run.log 2>&1 \
	  || { tail -n 40 run.log; exit 1; }
	@grep -q '^PASS' $(KSEL_BUILD)/vlt_k$*/run.log \
	  && ! grep -q '%Error' $(KSEL_BUILD)/vlt_k$*/run.log \
	  || { tail -n 40 $(KSEL_BUILD)/vlt_k$*/run.log; exit 1; }
	@grep '^K_MAX' $(KSEL_BUILD)/vlt_k$*/run.log

# ------------------------------------------------------------------------------
# Formal proofs at K_MAX 4 and 3 and of the merge cell, apart from the unit tests
# ------------------------------------------------------------------------------
formal-ksel:
	@mkdir -p $(KSEL_BUILD)
	timeout $(FORMAL_LIMIT) $(SBY) -f --prefix $(KSEL_BUILD)/formal dv/formal/ksel/ksel.sby
	$(FORMAL_PROPS) $(KSEL_BUILD)/formal dv/formal/ksel/ksel.sby
