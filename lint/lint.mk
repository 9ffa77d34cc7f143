# ==============================================================================
# lint.mk : Verilator and slang lint of every build
# ==============================================================================

VERILATOR ?= verilator
SLANG     ?= slang

# RAM wrapper geometries: flops, and 128x64, 64x64 and 32x46 tiles
RAM_SHAPES      := 16x32 2048x200 64x100 32x200
ram_depth        = $(word 1,$(subst x, ,$1))
ram_width        = $(word 2,$(subst x, ,$1))

# Verilator -Wall runs on the shipped builds and on the corners that take a
# generate branch that no shipped build takes, or leave out blocks that both
# shipped builds elaborate. One stream leaves out the QR unit's later
# columns, the candidate generator and the survivor select of later stages,
# and LLR_W 5 takes the clip limit branch. The other corners only combine
# branches of the shipped builds (NSS_MAX 3 and K_MAX 8 put a delay line in
# RAM as the default build does, and TONES 64 picks the 64x64 tile that the
# RAM shapes below cover), so slang alone elaborates them. The antenna builds
# each take an array fold of their own: one antenna, three rows in one
# element, a second element with one row, and one element at four streams
# (the four-antenna design). One stream on eight antennas is the nss1 corner.
# A change to a generate condition must revisit this list.
LINT_VL_BUILDS  ?= default reduced nss1 llr5 ss1_rx1 ss2_rx3 ss4_rx5 ss4_rx4
LINT_VERILATOR  := $(addprefix lint-verilator-,$(LINT_VL_BUILDS))
LINT_SLANG      := $(addprefix lint-slang-,$(BUILDS))
LINT_RAM        := $(addprefix lint-ram-,$(RAM_SHAPES))

.PHONY: lint lint-files $(LINT_VERILATOR) $(LINT_SLANG) $(LINT_RAM)

lint: lint-files $(LINT_VERILATOR) $(LINT_SLANG) $(LINT_RAM)

# A source missing from the file list fails lint
lint-files:
	@missing="$(filter-out $(wildcard $(RTL_FILES)),$(RTL_FILES))"; \
	if [ -n "$$missing" ]; then echo "lint: missing sources:$$missing"; exit 1; fi

$(LINT_VERILATOR): lint-verilator-%:
	$(VERILATOR) --lint-only --quiet-stats -Wall --top-module dmd_top $(addprefix -D,$(BUILD_$*)) \
	  lint/waivers.vlt -f rtl/dmd_top.f $(MACRO_MODELS)

$(LINT_SLANG): lint-slang-%:
	$(SLANG) -q --top dmd_top -f lint/slang.f $(addprefix -D,$(BUILD_$*)) \
	  -f rtl/dmd_top.f $(MACRO_MODELS)

$(LINT_RAM): lint-ram-%:
	$(VERILATOR) --lint-only --quiet-stats -Wall --top-module dmd_ram_1r1w \
	  -GDEPTH=$(call ram_depth,$*) -GWIDTH=$(call ram_width,$*) \
	  lint/waivers.vlt rtl/dmd_pkg.sv rtl/dmd_ram_1r1w.sv $(MACRO_MODELS)
	$(SLANG) -q --top dmd_ram_1r1w -f lint/slang.f \
	  -G DEPTH=$(call ram_depth,$*) -G WIDTH=$(call ram_width,$*) \
	  rtl/dmd_pkg.sv rtl/dmd_ram_1r1w.sv $(MACRO_MODELS)
