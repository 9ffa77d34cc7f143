# ==============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# ==============================================================================

include tools/tools.mk

BUILD      ?= build
PYTHON     ?= python3
RTL_FILES  := $(shell cat rtl/dmd_top.f)
UNIT_TESTS :=
TOP_TESTS  :=

-include dv/unit/*/unit.mk
-include dv/tb/tb.mk
-include tools/flow.mk

.PHONY: all test model-test unit-test top-test lint elab snr clean

all: lint elab test

model-test:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests

unit-test: $(UNIT_TESTS)

top-test: $(TOP_TESTS)

test: model-test unit-test top-test

snr:
	cd dv/model && $(PYTHON) snr_sweep.py

clean:
	rm -rf $(BUILD)
