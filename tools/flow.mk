# ==============================================================================
# flow.mk : elaboration, synthesis, layout and equivalence with the team tools
# ==============================================================================

# ------------------------------------------------------------------------------
# ASAP7 libraries: slow corner cells, then the macros (the first sets the unit)
# ------------------------------------------------------------------------------
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM
MACROS         := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
WC_CELL_LIBS   := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                    SIMPLE_RVT_SS_nldm_211120.lib.gz)
WC_LIBS        := $(WC_CELL_LIBS) $(patsubst %,$(ASAP7_LIB_DIR)/%.lib,$(MACROS))
DONT_USE       := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS  ?= 8
SYNTH_SDC      := syn/dmd_top.sdc syn/preplace.sdc
ELAB_OPTIONS   := --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) \
                  $(addprefix --blackbox ,$(MACROS))

# Synthesis of one build: $(call synth_run,out_dir,build,top,extra options)
synth_run = SYNTH_OUT=$1 SYNTH_TOP=$3 SYNTH_FILE_LIST=rtl/dmd_top.f \
  SYNTH_DEFINES="$(BUILD_$2)" SYNTH_PARAMETERS="$(SYNTH_PARAMETERS)" \
  SYNTH_LIBS="$(WC_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" SYNTH_SDC="$(SYNTH_SDC)" \
  SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) tools/synth.tcl 2>&1 | tee $1/synth.log; \
  test $${PIPESTATUS[0]} -eq 0

SHELL := bash

.PHONY: elab elab-default elab-reduced synth pnr pnr-synth pnr-layout pnr-check pnr-equiv

# ------------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ------------------------------------------------------------------------------
elab: elab-default elab-reduced

elab-default elab-reduced: elab-%:
	@mkdir -p $(BUILD)/elab
	$(SYNTH) lint --top dmd_top $(ELAB_OPTIONS) $(addprefix -D,$(BUILD_$*)) \
	  --lists $(BUILD)/elab/$*_ -f rtl/dmd_top.f

# ------------------------------------------------------------------------------
# Synthesis of the default build at the slow corner
# ------------------------------------------------------------------------------
synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(BUILD)/synth,default,dmd_top)
	@grep -h "FLOW-040" $(BUILD)/synth/synth.log
	@cat $(BUILD)/synth/groups.rpt
