# ==============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# ==============================================================================

include tools/tools.mk

BUILD      ?= build
PYTHON     ?= python3
RTL_FILES  := $(shell cat rtl/dmd_top.f)
UNIT_TESTS :=
TOP_TESTS  :=

# Builds: default, reduced (layout), parameter corners on the reduced one and
# the stream and antenna counts on the reduced one
build_corner   = $(filter-out $(firstword $(subst =, ,$1))=%,$(BUILD_reduced)) $1
build_antennas = $(filter-out DMD_NSS_MAX=% DMD_NRX_MAX=%,$(BUILD_reduced)) \
                 DMD_NSS_MAX=$1 DMD_NRX_MAX=$2
BUILD_default :=
BUILD_reduced := DMD_NSS_MAX=2 DMD_K_MAX=4 DMD_TONES=128 DMD_LLR_W=8 DMD_NRX_MAX=8
BUILD_nss1    := $(call build_corner,DMD_NSS_MAX=1)
BUILD_nss3    := $(call build_corner,DMD_NSS_MAX=3)
BUILD_k2      := $(call build_corner,DMD_K_MAX=2)
BUILD_k8      := $(call build_corner,DMD_K_MAX=8)
BUILD_tones64 := $(call build_corner,DMD_TONES=64)
BUILD_llr5    := $(call build_corner,DMD_LLR_W=5)
BUILD_llr6    := $(call build_corner,DMD_LLR_W=6)
BUILD_ss1_rx1 := $(call build_antennas,1,1)
BUILD_ss2_rx3 := $(call build_antennas,2,3)
BUILD_ss4_rx5 := $(call build_antennas,4,5)
BUILD_ss4_rx4 := $(call build_antennas,4,4)
BUILD_ss1_rx8 := $(call build_antennas,1,8)
ANTENNA_BUILDS := ss1_rx1 ss2_rx3 ss4_rx5 ss4_rx4 ss1_rx8
BUILDS        := default reduced nss1 nss3 k2 k8 tones64 llr5 llr6 $(ANTENNA_BUILDS)
MACRO_MODELS  := $(sort $(wildcard dv/models/fakeregfile_*.sv))

-include dv/unit/*/unit.mk
include dv/tb/tb.mk
include dv/cover/cover.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include lint/lint.mk
include tools/flow.mk

.PHONY: all check test model-test unit-test top-test lint elab snr loop-snr prior-accuracy adapt-sweep \
        adapt-accuracy clean

all: check

# ------------------------------------------------------------------------------
# Every CI check, each with its own parallel jobs, then one tally
# ------------------------------------------------------------------------------
# Every parallel job set takes the machine's core count, so one rule serves
# two cores and eight. The checks in CHECKS_BESIDE each run in the background
# beside the others, because the coverage build's front end runs on one core
# for minutes and lint leaves most cores idle. Their output is held in logs of
# their own and printed after the other checks, and one that ends without an
# exit status fails. The case folders that test and coverage both read are
# written before any check starts, and the checks only read them.
CHECKS        ?= lint elab test coverage formal mutants
CHECKS_BESIDE ?= coverage formal
CHECK_INPUTS  := $(if $(filter test coverage,$(CHECKS)),tb-cases)
CHECK_OUT     := $(BUILD)/check
JOBS          ?= $(shell nproc)
CHECK_JOBS    ?= $(JOBS)
LINT_JOBS     ?= $(JOBS)
TEST_JOBS     ?= $(JOBS)

# The Verilator runs of the selection network testbench check the network in
# a second simulator. Their C++ takes longer to compile than to run, so it is
# compiled without optimization.
KSEL_VLT_FLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

check:
	@rm -rf $(CHECK_OUT); mkdir -p $(CHECK_OUT); \
	start_all=$$(date +%s); \
	beside="$(filter $(CHECKS_BESIDE),$(CHECKS))"; \
	run() { \
	  jobs=$(CHECK_JOBS); [ $$1 = lint ] && jobs=$(LINT_JOBS); [ $$1 = test ] && jobs=$(TEST_JOBS); \
	  echo "=== make $$1"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j $$jobs $$1 TB_CASES_MADE=1; rc=$$?; \
	  echo "=== make $$1: $$(( $$(date +%s) - start )) s"; return $$rc; \
	}; \
	for target in $(CHECK_INPUTS); do \
	  echo "=== make $$target"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j $(CHECK_JOBS) $$target; \
	  echo "=== make $$target: $$(( $$(date +%s) - start )) s"; \
	done; \
	for target in $$beside; do \
	  ( run $$target > $(CHECK_OUT)/$$target.log 2>&1; \
	    echo $$? > $(CHECK_OUT)/$$target.rc.new; mv $(CHECK_OUT)/$$target.rc.new $(CHECK_OUT)/$$target.rc ) & \
	  echo $$! > $(CHECK_OUT)/$$target.pid; \
	done; \
	failed=""; \
	for target in $(filter-out $(CHECKS_BESIDE),$(CHECKS)); do \
	  run $$target || failed="$$failed $$target"; \
	done; \
	for target in $$beside; do \
	  pid=$$(cat $(CHECK_OUT)/$$target.pid); \
	  while [ ! -f $(CHECK_OUT)/$$target.rc ] && kill -0 $$pid 2>/dev/null; do sleep 2; done; \
	  cat $(CHECK_OUT)/$$target.log 2>/dev/null; \
	  if [ ! -f $(CHECK_OUT)/$$target.rc ]; then \
	    echo "=== make $$target: ended without a verdict"; failed="$$failed $$target"; \
	  elif [ "$$(cat $(CHECK_OUT)/$$target.rc)" != 0 ]; then \
	    failed="$$failed $$target"; \
	  fi; \
	done; \
	wait; \
	echo "=== make check: $$(( $$(date +%s) - start_all )) s"; \
	count=$$(echo $$failed | wc -w); \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "$$(( $(words $(CHECKS)) - count )) passed, $$count failed"; \
	[ -z "$$failed" ]

model-test:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests

# The unit makefiles are found by a wildcard, so an empty list fails
unit-test: $(UNIT_TESTS)
	@test -n "$(strip $(UNIT_TESTS))" || { echo "test: no unit test is listed"; exit 1; }

top-test: $(TOP_TESTS)
	@test -n "$(strip $(TOP_TESTS))" || { echo "test: no top-level test is listed"; exit 1; }

test: model-test unit-test top-test

snr:
	cd dv/model && $(PYTHON) snr_sweep.py

loop-snr:
	cd dv/model && $(PYTHON) loop_sweep.py

prior-accuracy:
	cd dv/model && $(PYTHON) prior_accuracy.py

adapt-sweep:
	cd dv/model && $(PYTHON) adapt_sweep.py

adapt-accuracy:
	cd dv/model && $(PYTHON) adapt_accuracy.py

clean:
	rm -rf $(BUILD)
