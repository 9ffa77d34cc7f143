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
SYNTH_KEEP_default := dmd_stage dmd_ked dmd_kenum dmd_zfl dmd_ksel dmd_candgen dmd_qrd dmd_qrd_pe
ELAB_OPTIONS   := --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) \
                  $(addprefix --blackbox ,$(MACROS))

# Synthesis of one build into a folder: $(call synth_run,folder,build)
synth_run = (SYNTH_OUT=$1 SYNTH_TOP=dmd_top SYNTH_FILE_LIST=rtl/dmd_top.f \
  SYNTH_DEFINES="$(BUILD_$2)" SYNTH_LIBS="$(WC_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
  SYNTH_SDC="$(SYNTH_SDC)" SYNTH_KEEP="$(SYNTH_KEEP_$2)" SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) tools/synth.tcl 2>&1; \
  echo $$? > $1/synth.rc) | tee $1/synth.log; exit $$(cat $1/synth.rc)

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
	$(call synth_run,$(BUILD)/synth,default)
	@grep -h "FLOW-040" $(BUILD)/synth/synth.log
	@cat $(BUILD)/synth/groups.rpt

# ------------------------------------------------------------------------------
# Layout of the reduced build under the stock flow, outside CI
# ------------------------------------------------------------------------------
PNR_HOME     ?= $(or $(TMPDIR),/tmp)/dmd_pnr
PNR_ROOT     := $(abspath $(PNR_HOME))
PNR_SYNTH    := $(PNR_ROOT)/synth
PNR_FLOW     := $(PNR_ROOT)/flow
PNR_EQUIV    := $(PNR_ROOT)/equiv
PNR_RUN      := asap7/dmd_top_reduced/base

ifneq ($(filter $(abspath .)/%,$(PNR_ROOT)),)
$(error PNR_HOME must lie outside the repository)
endif
ORFS          = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -C $(PNR_FLOW) -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(abspath syn/config.mk) OPENROAD_EXE=$(shell command -v $(ROUTER)) \
                SYNTH_NETLIST_FILES=$(PNR_SYNTH)/dmd_top.v NUM_CORES=$(shell nproc)

pnr: pnr-equiv

pnr-synth:
	rm -rf $(PNR_SYNTH) $(PNR_FLOW) $(PNR_EQUIV)
	mkdir -p $(PNR_SYNTH) $(PNR_FLOW) $(PNR_EQUIV)/in
	$(call synth_run,$(PNR_SYNTH),reduced)

pnr-layout: pnr-synth
	$(ORFS)

pnr-check: pnr-layout
	$(ORFS) run RUN_SCRIPT=$(abspath syn/signoff.tcl)
	@cat $(PNR_FLOW)/reports/$(PNR_RUN)/signoff.rpt
	@grep -q "^result pass" $(PNR_FLOW)/reports/$(PNR_RUN)/signoff.rpt

# The checker refuses inputs in its working folder, so they sit one below
pnr-equiv: pnr-check
	$(SYNTH) ref --top dmd_top $(addprefix --lib ,$(WC_LIBS)) $(addprefix -D,$(BUILD_reduced)) \
	  --findings $(PNR_EQUIV)/in/findings.txt -o $(PNR_EQUIV)/in/ref.v -f rtl/dmd_top.f
	cp $(PNR_FLOW)/results/$(PNR_RUN)/6_final.v $(PNR_EQUIV)/in/net.v
	cp -r $(PNR_SYNTH)/stages $(PNR_EQUIV)/in/stages
	sed -e 's|@TOP@|dmd_top|' -e "s|@LIBS@|$(foreach lib,$(WC_LIBS),'$(lib)',)|" \
	  -e 's|,\]|]|' tools/equiv.yaml > $(PNR_EQUIV)/job.yaml
	cd $(PNR_EQUIV) && $(EQUIV) --config job.yaml
