# ==============================================================================
# formal.mk : formal proofs of every unit, run in parallel
# ==============================================================================

FORMAL_OUT   := $(BUILD)/formal
FORMAL_UNITS := out vin chst chfail qrd
FORMAL_RUNS  := $(addprefix formal-,$(FORMAL_UNITS)) formal-fold formal-prior formal-slot
FORMAL_JOBS  ?= $(shell nproc)
# Seconds for one proof file; a proof cut off by the limit fails
FORMAL_LIMIT ?= 900
SBY          ?= sby
# SymbiYosys passes a task with no assertion, or a cover task with no cover
# statement, so each task's model is searched for its properties
FORMAL_PROPS ?= $(PYTHON) dv/formal/props.py

.PHONY: formal formal-runs $(FORMAL_RUNS)

# Every task must end in PASS; FAIL, UNKNOWN, TIMEOUT and ERROR all stop the run
formal:
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) formal-runs

formal-runs: formal-ksel formal-chan $(FORMAL_RUNS)

# The two-slot fold sits beside the other selection network proofs
FORMAL_SBY      = dv/formal/$*/$*.sby
formal-fold: FORMAL_SBY = dv/formal/ksel/fold.sby
# The prior pairing and the slot table sit beside the admission proof
formal-prior: FORMAL_SBY = dv/formal/vin/prior.sby
formal-slot: FORMAL_SBY = dv/formal/vin/slot.sby

$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_OUT)
	@timeout $(FORMAL_LIMIT) $(SBY) -f --prefix $(FORMAL_OUT)/$* $(FORMAL_SBY) \
	    > $(FORMAL_OUT)/$*.log 2>&1 || { tail -n 30 $(FORMAL_OUT)/$*.log; exit 1; }
	@grep -E 'summary: Elapsed clock time|DONE' $(FORMAL_OUT)/$*.log | sed 's/^SBY [0-9:]* //'
	@$(FORMAL_PROPS) $(FORMAL_OUT)/$* $(FORMAL_SBY)
