# ==============================================================================
# mutants.mk : planted-fault check of the unit tests
# ==============================================================================

MUTANTS_OUT  := $(abspath $(BUILD))/mutants
MUTANTS_JOBS ?= 8
MUTANTS_IDS  ?=

.PHONY: mutants

# Every row whose unit passes its own tests on the unchanged RTL
mutants:
	dv/mutants/run.sh --build $(MUTANTS_OUT) --jobs $(MUTANTS_JOBS) $(MUTANTS_IDS)
