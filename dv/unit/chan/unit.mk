# ==============================================================================
# unit.mk : registers, channel input and channel store unit tests
# ==============================================================================

UNIT_TESTS   += unit-chan unit-chan-seeds unit-regs-gain

CHAN_OUT     := $(BUILD)/chan
CHAN_FILES   := dv/unit/chan/files.f
CHAN_SMALL   := +define+DMD_NSS_MAX=2 +define+DMD_K_MAX=4 +define+DMD_TONES=128
CHAN_ONE     := +define+DMD_NSS_MAX=1 +define+DMD_K_MAX=2 +define+DMD_TONES=64
CHAN_NRX4    := +define+DMD_NRX_MAX=4
CHAN_SEED    ?= 1
CHAN_ITERS   ?= 300
# More plusargs, such as +chan_trace for the stimulus trace
CHAN_PLUSARGS ?=
CHAN_ARGS    := +chan_seed=$(CHAN_SEED) +chan_iters=$(CHAN_ITERS) $(CHAN_PLUSARGS)
# Column-load antecedents that each build reaches. Every seed loads a column
# in the fire cycle only with two streams or more, and a complete tone waits
# for its fire only with fewer than four.
CHAN_REQUIRE_DEFAULT := +dmd_require_fires +dmd_require_fire_loads
CHAN_REQUIRE_SMALL   := +dmd_require_fires +dmd_require_fire_loads +dmd_require_held
CHAN_REQUIRE_ONE     := +dmd_require_fires +dmd_require_held
CHAN_REQUIRE_NRX4    := +dmd_require_fires +dmd_require_fire_loads
VERILATOR    ?= verilator

CHAN_BUILDS  := default small one nrx4

chan_upper    = $(shell echo $1 | tr a-z A-Z)

# One run: build, case seed, log name
chan_run = $(SIM_RUN) $(CHAN_$(call chan_upper,$1)) -f $(CHAN_FILES) --top tb_chan \
    +chan_seed=$2 +chan_iters=$(CHAN_ITERS) $(CHAN_PLUSARGS) $(CHAN_REQUIRE_$(call chan_upper,$1)) \
    > $(CHAN_OUT)/$3.log 2>&1

.PHONY: unit-chan $(addprefix unit-chan-,$(CHAN_BUILDS))
.PHONY: unit-chan-verilator unit-regs-gain

unit-chan: $(addprefix unit-chan-,$(CHAN_BUILDS))

# Default, reduced, one-stream and four-antenna builds, each in the simulator
$(addprefix unit-chan-,$(CHAN_BUILDS)): unit-chan-%:
	@mkdir -p $(CHAN_OUT)
	@$(call chan_run,$*,$(CHAN_SEED),$*) || (tail -40 $(CHAN_OUT)/$*.log; exit 1)
	@echo "unit-chan-$*: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CHAN_OUT)/$*.log | tail -n 1)"

# ------------------------------------------------------------------------------
# Named case seeds
# ------------------------------------------------------------------------------
# A few case seeds besides seed 1 on every build, each a test of its own named
# unit-chan-BUILD-seed-N. They are not part of unit-chan, so the planted-fault
# runs that name unit-chan do not repeat them. Each was taken from a soak of
# the first 400 seeds for the most write errors, commits, loads in the fire
# cycle or held cycles of its build. Seed 52 of the one-stream build is one of
# the few seeds that load a column in the fire cycle there.
CHAN_SEEDS_DEFAULT ?= 160 353 395
CHAN_SEEDS_SMALL   ?= 353 534 602 767
CHAN_SEEDS_ONE     ?= 52 261 378
CHAN_SEEDS_NRX4    ?= 261 300 353
CHAN_NAMED := $(foreach build,$(CHAN_BUILDS),\
                $(addprefix unit-chan-$(build)-seed-,$(CHAN_SEEDS_$(call chan_upper,$(build)))))

.PHONY: unit-chan-seeds $(CHAN_NAMED)

unit-chan-seeds: $(CHAN_NAMED)

$(CHAN_NAMED): unit-chan-%:
	@mkdir -p $(CHAN_OUT)
	@$(call chan_run,$(firstword $(subst -seed-, ,$*)),$(lastword $(subst -seed-, ,$*)),$*) \
	    || (tail -40 $(CHAN_OUT)/$*.log; exit 1)
	@echo "unit-chan-$*: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CHAN_OUT)/$*.log | tail -n 1)"

# ------------------------------------------------------------------------------
# Seed soak, run by hand
# ------------------------------------------------------------------------------
# make -j3 unit-chan-soak CHAN_SOAK_FIRST=1 CHAN_SOAK_LAST=500 CHAN_SOAK_BUILDS=small
# runs every case seed of the range on each build and lists the seeds that
# fail. A run that ends without its closing line counts as failed.
CHAN_SOAK_BUILDS ?= $(CHAN_BUILDS)
CHAN_SOAK_FIRST  ?= 1
CHAN_SOAK_LAST   ?= 100
CHAN_SOAK_OUT    := $(CHAN_OUT)/soak
CHAN_SOAK_RUNS    = $(foreach build,$(CHAN_SOAK_BUILDS),\
                      $(addprefix chan-soak-$(build)-,$(shell seq $(CHAN_SOAK_FIRST) $(CHAN_SOAK_LAST))))

.PHONY: unit-chan-soak

unit-chan-soak:
	@rm -rf $(CHAN_SOAK_OUT); mkdir -p $(CHAN_SOAK_OUT)
	@$(MAKE) --no-print-directory -k $(CHAN_SOAK_RUNS) CHAN_OUT=$(CHAN_SOAK_OUT) || true
	@cd $(CHAN_SOAK_OUT); pass=0; failed=""; \
	for run in $(patsubst chan-soak-%,%,$(CHAN_SOAK_RUNS)); do \
	  if [ "$$(cat $$run.rc 2>/dev/null)" = 0 ] && grep -qE '^[0-9]+ passed, 0 failed$$' $$run.log; \
	  then pass=$$((pass + 1)); else failed="$$failed $$run"; fi; \
	done; \
	[ -z "$$failed" ] || echo "failing runs:$$failed"; \
	echo "unit-chan-soak: $$pass passed, $$(echo $$failed | wc -w) failed"; \
	[ -z "$$failed" ]

chan-soak-%:
	@$(call chan_run,$(firstword $(subst -, ,$*)),$(lastword $(subst -, ,$*)),$*); \
	echo $$? > $(CHAN_OUT)/$*.rc

# Verilator build of the default testbench, for line and branch coverage
unit-chan-verilator:
	@mkdir -p $(CHAN_OUT)
	$(VERILATOR) --binary --timing --assert --coverage -Wno-fatal --timescale 1ns/1ps \
	    -CFLAGS -O0 -Mdir $(CHAN_OUT)/verilator --top-module tb_chan -f $(CHAN_FILES) \
	    > $(CHAN_OUT)/verilator-build.log 2>&1
	cd $(CHAN_OUT) && ./verilator/Vtb_chan $(CHAN_ARGS) +verilator+coverage+file+chan.dat

# Formal proof of the channel input in three builds, run apart from the unit tests
SBY          ?= sby

.PHONY: formal-chan

formal-chan:
	@mkdir -p $(CHAN_OUT)
	timeout $(FORMAL_LIMIT) $(SBY) -f --prefix $(CHAN_OUT)/formal dv/formal/chan/chin.sby
	$(FORMAL_PROPS) $(CHAN_OUT)/formal dv/formal/chan/chin.sby

# Prior gain derivation alone, over factors the register block never forms
unit-regs-gain:
	@mkdir -p $(CHAN_OUT)
	@$(SIM_RUN) -f dv/unit/chan/regs_gain.f --top tb_regs_gain > $(CHAN_OUT)/regs_gain.log 2>&1 \
	    || (tail -40 $(CHAN_OUT)/regs_gain.log; exit 1)
	@echo "unit-regs-gain: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CHAN_OUT)/regs_gain.log | tail -n 1)"
