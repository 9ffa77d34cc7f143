# ==============================================================================
# unit.mk : registers, channel input and channel store unit tests
# ==============================================================================

UNIT_TESTS   += unit-chan unit-regs-gain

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
# Column-load antecedents that each build reaches. A load in the fire cycle
# needs two streams or more, and a complete tone waits for its fire only with
# fewer than four.
CHAN_REQUIRE_DEFAULT := +dmd_require_fires +dmd_require_fire_loads
CHAN_REQUIRE_SMALL   := +dmd_require_fires +dmd_require_fire_loads +dmd_require_held
CHAN_REQUIRE_ONE     := +dmd_require_fires +dmd_require_held
CHAN_REQUIRE_NRX4    := +dmd_require_fires +dmd_require_fire_loads
VERILATOR    ?= verilator

chan_upper    = $(shell echo $1 | tr a-z A-Z)

.PHONY: unit-chan unit-chan-default unit-chan-small unit-chan-one unit-chan-nrx4
.PHONY: unit-chan-verilator unit-regs-gain

unit-chan: unit-chan-default unit-chan-small unit-chan-one unit-chan-nrx4

# Default, reduced, one-stream and four-antenna builds, each in the simulator
unit-chan-default unit-chan-small unit-chan-one unit-chan-nrx4: unit-chan-%:
	@mkdir -p $(CHAN_OUT)
	@$(SIM_RUN) $(CHAN_$(call chan_upper,$*)) -f $(CHAN_FILES) --top tb_chan $(CHAN_ARGS) \
	    $(CHAN_REQUIRE_$(call chan_upper,$*)) > $(CHAN_OUT)/$*.log 2>&1 \
	    || (tail -40 $(CHAN_OUT)/$*.log; exit 1)
	@echo "unit-chan-$*: $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CHAN_OUT)/$*.log | tail -n 1)"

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
