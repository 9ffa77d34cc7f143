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

SYNTH_THREADS  ?= 4
SYNTH_SDC      := syn/dmd_top.sdc syn/preplace.sdc
ELAB_OPTIONS   := --rules chip --no-latches $(addprefix --ours ,$(MACRO_MODELS)) \
                  $(addprefix --blackbox ,$(MACROS))

# Synthesis of one build into a folder: $(call synth_run,folder,build)
synth_run = (SYNTH_OUT=$1 SYNTH_TOP=dmd_top SYNTH_FILE_LIST=rtl/dmd_top.f \
  SYNTH_DEFINES="$(BUILD_$2)" SYNTH_LIBS="$(WC_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
  SYNTH_SDC="$(SYNTH_SDC)" SYNTH_KEEP="$(SYNTH_KEEP_$2)" SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) tools/synth.tcl 2>&1; \
  echo $$? > $1/synth.rc) | tee $1/synth.log; exit $$(cat $1/synth.rc)

.PHONY: elab elab-default elab-reduced synth synth-unit pnr pnr-synth pnr-layout pnr-check pnr-equiv

# ------------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ------------------------------------------------------------------------------
elab: elab-default elab-reduced

elab-default elab-reduced: elab-%:
	@mkdir -p $(BUILD)/elab
	$(SYNTH) lint --top dmd_top $(ELAB_OPTIONS) $(addprefix -D,$(BUILD_$*)) \
	  --lists $(BUILD)/elab/$*_ -f rtl/dmd_top.f

# ------------------------------------------------------------------------------
# Bottom-up synthesis of the default build at the slow corner
# ------------------------------------------------------------------------------
# Every unit under the top alone with port budgets, then the top with the units
# as black boxes, then one timing run of all the netlists together. SYNTH_LOCK
# names a file locked around each run on a shared machine. The units in
# SYNTH_DESCEND are too large for one run, so each of their children is a part
# of its own and the unit itself is glue with its children as black boxes.
# SYNTH_GLUE modules stay in the run of their parent (the QR unit's frame-rate
# delay lines in its glue).
SYNTH_CONFIG   ?= default
SYNTH_JOBS     ?= 1
SYNTH_GLUE     := dmd_rst_sync dmd_qrd_delay
SYNTH_DESCEND  := dmd_qrd
SYNTH_LOCK     ?=
# The whole-design timing run needs about 4.2 kB per cell (14.7 GB for 3.48
# million cells), so its guard leaves 2 GB of a 24 GB machine to the system
SYNTH_TIMING_GB ?= 22

synth:
	@mkdir -p $(BUILD)/synth
	env SYNTH=$(SYNTH) SYNTH_LIBS="$(WC_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
	  SYNTH_SDC="$(SYNTH_SDC)" SYNTH_THREADS=$(SYNTH_THREADS) \
	  $(PYTHON) tools/synth_parts.py --out $(BUILD)/synth --file-list rtl/dmd_top.f \
	  --defines "$(BUILD_$(SYNTH_CONFIG))" --glue "$(SYNTH_GLUE)" --descend "$(SYNTH_DESCEND)" \
	  --jobs $(SYNTH_JOBS) \
	  --lock "$(SYNTH_LOCK)" --timing-limit-gb $(SYNTH_TIMING_GB)

# One unit alone, as in the bottom-up run: make synth-unit UNIT=dmd_stage STAGE=2
UNIT           ?= dmd_top
UNIT_PARAMS    ?= $(if $(STAGE),STAGE=$(STAGE))
UNIT_BUDGET    := $(if $(filter dmd_top,$(UNIT)),top,unit)
UNIT_OUT       := $(BUILD)/synth-unit/$(UNIT)$(subst $() ,,$(subst =,_,$(addprefix __,$(UNIT_PARAMS))))

synth-unit:
	@mkdir -p $(UNIT_OUT)
	(SYNTH_OUT=$(UNIT_OUT) SYNTH_TOP=$(UNIT) SYNTH_FILE_LIST=rtl/dmd_top.f \
	  SYNTH_DEFINES="$(BUILD_$(SYNTH_CONFIG))" SYNTH_PARAMETERS="$(UNIT_PARAMS)" \
	  SYNTH_PORT_BUDGET=$(UNIT_BUDGET) SYNTH_LIBS="$(WC_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
	  SYNTH_SDC="$(SYNTH_SDC)" SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTH) tools/synth.tcl \
	  > $(UNIT_OUT)/synth.log 2>&1; echo $$? > $(UNIT_OUT)/synth.rc)
	@test "$$(cat $(UNIT_OUT)/synth.rc)" = 0 || { tail -20 $(UNIT_OUT)/synth.log; exit 1; }
	@grep -E "^(cells|registers|worst slack|peak memory) " $(UNIT_OUT)/results.rpt
	@test $$(grep -cE "^(cells|registers|worst slack) " $(UNIT_OUT)/results.rpt) = 3
	@cat $(UNIT_OUT)/groups.rpt
	@awk '$$1 == "worst" && $$2 == "slack" { slack = $$3 } END { \
	  if (slack !~ /^[-+]?[0-9.]+$$/ || slack < 0) { print "synth: worst slack " slack ", not met"; exit 1 } }' \
	  $(UNIT_OUT)/results.rpt

# ------------------------------------------------------------------------------
# Layout of the reduced build under the stock flow, outside CI
# ------------------------------------------------------------------------------
# Without PNR_TOP, make pnr lays out every distinct unit instance of the top,
# PNR_JOBS at a time. PNR_TOP names one unit and PNR_PARAMS its parameters
# (STAGE=2), laid out alone from the same config and SDC. PNR_BOXES names the
# modules, separated by commas, that a glue unit holds as black boxes (the QR
# unit around its parts). Such a unit is synthesized with its boxes named by
# their parameters, as the reference names them, and syn/hollow.py takes the
# boxes out for layout, their pins becoming ports under the unit budgets. The
# routed netlist is proved inside a wrapper that puts the boxes back.
PNR_SET      := $(if $(filter undefined,$(origin PNR_TOP)),all,one)
PNR_TOP      ?= dmd_top
PNR_PARAMS   ?=
PNR_BOXES    ?=
PNR_COMMA    := ,
PNR_CONFIG   ?= reduced
PNR_JOBS     ?= 1
PNR_HOME     ?= $(or $(TMPDIR),/tmp)/dmd_pnr
PNR_SPACE    := $(subst ,, )
PNR_UNIT     := $(PNR_TOP)$(subst $(PNR_SPACE),,$(subst =,_,$(addprefix __,$(PNR_PARAMS))))
PNR_BUDGET   := $(if $(filter dmd_top,$(PNR_TOP)),top,unit)
PNR_DESIGN   := $(PNR_TOP)$(if $(PNR_BOXES),_hollow)
PNR_BOX_FLAGS = $(if $(PNR_BOXES),$(addprefix --blackbox ,$(subst $(PNR_COMMA), ,$(PNR_BOXES))) --boxes-by-parameters)
PNR_ROOT     := $(abspath $(PNR_HOME))/$(PNR_UNIT)
PNR_SYNTH    := $(PNR_ROOT)/synth
PNR_FLOW     := $(PNR_ROOT)/flow
PNR_EQUIV    := $(PNR_ROOT)/equiv
PNR_GATES    := $(PNR_ROOT)/gates
PNR_NICKNAME := $(PNR_UNIT)_$(PNR_CONFIG)
PNR_RUN      := asap7/$(PNR_NICKNAME)/base
PNR_REPORT   := $(PNR_FLOW)/reports/$(PNR_RUN)/signoff.rpt
PNR_LINE     := $(abspath $(PNR_HOME))/$(PNR_UNIT).summary
NUM_CORES    ?= 4

ifneq ($(filter $(abspath .)/%,$(abspath $(PNR_HOME))/),)
$(error PNR_HOME must lie outside the repository)
endif
ORFS          = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -C $(PNR_FLOW) -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(abspath syn/config.mk) OPENROAD_EXE=$(shell command -v $(ROUTER)) \
                DESIGN_NAME=$(PNR_DESIGN) DESIGN_NICKNAME=$(PNR_NICKNAME) \
                SYNTH_NETLIST_FILES=$(PNR_SYNTH)/$(PNR_DESIGN).v NUM_CORES=$(NUM_CORES)
SUBMAKE       = $(MAKE) --no-print-directory PNR_TOP=$(PNR_TOP) PNR_PARAMS="$(PNR_PARAMS)" \
                PNR_BOXES="$(PNR_BOXES)"

.PHONY: pnr-all pnr-one pnr-gates pnr-gates-test pnr-gates-reset pnr-signoff pnr-prove

pnr: pnr-$(PNR_SET)

# Every unit, each to a summary line of its own; a unit that fails does not
# stop the others, but fails the run
pnr-all:
	@mkdir -p $(PNR_HOME)
	$(PYTHON) tools/synth_parts.py --list --out $(abspath $(PNR_HOME))/units --file-list rtl/dmd_top.f \
	  --defines "$(BUILD_$(PNR_CONFIG))" --glue "$(SYNTH_GLUE)" --descend "$(SYNTH_DESCEND)" \
	  > $(PNR_HOME)/units.txt
	@rm -f $(PNR_HOME)/*.summary
	@xargs -P $(PNR_JOBS) -L 1 sh -c 'unit=$$0 top=$$1; shift; params=; boxes=; \
	  for word; do case $$word in boxes=*) boxes=$${word#boxes=};; *) params="$$params $$word";; esac; done; \
	  $(MAKE) --no-print-directory pnr-one PNR_TOP=$$top PNR_PARAMS="$$params" PNR_BOXES="$$boxes" \
	    > $(PNR_HOME)/$$unit.log 2>&1; \
	  echo "pnr: $$unit done, exit $$?"' < $(PNR_HOME)/units.txt
	@failed=0; while read unit module parameters; do \
	  cat $(PNR_HOME)/$$unit.summary 2>/dev/null || { echo "$$unit: no summary, see $(PNR_HOME)/$$unit.log"; failed=1; }; \
	  grep -qs " pass$$" $(PNR_HOME)/$$unit.summary || failed=1; \
	done < $(PNR_HOME)/units.txt; exit $$failed

# One unit through every step, then its summary line. Equivalence is checked
# even where sign-off fails, as long as a routed netlist was written. A unit
# with no register and no macro (a delay line of depth zero) is only wires
# with port buffers, which leave too little core for its pins, so it is not
# laid out. Its synthesized netlist goes through the same equivalence jobs
# instead, and the unit passes only if both prove it.
pnr-one:
	@rm -f $(PNR_LINE)
	@$(SUBMAKE) pnr-synth || { echo "$(PNR_UNIT): synthesis failed fail" > $(PNR_LINE); cat $(PNR_LINE); exit 1; }
	@if grep -q "^registers 0$$" $(PNR_SYNTH)/results.rpt && ! grep -q "fakeregfile" $(PNR_SYNTH)/$(PNR_TOP).v; then \
	  $(SUBMAKE) pnr-prove PNR_NETLIST=$(PNR_SYNTH)/$(PNR_DESIGN).v; \
	  $(PYTHON) syn/pnr_summary.py --wires --line $(PNR_UNIT) --verdicts $(PNR_EQUIV)/verdicts.txt > $(PNR_LINE); \
	  rc=$$?; cat $(PNR_LINE); exit $$rc; fi; \
	$(ORFS); layout=$$?; \
	[ $$layout -ne 0 ] || $(SUBMAKE) pnr-signoff; \
	[ ! -f $(PNR_FLOW)/results/$(PNR_RUN)/6_final.v ] || $(SUBMAKE) pnr-prove; \
	$(PYTHON) syn/pnr_summary.py --line $(PNR_UNIT) --verdicts $(PNR_EQUIV)/verdicts.txt $(PNR_REPORT) > $(PNR_LINE); \
	rc=$$?; cat $(PNR_LINE); exit $$rc

# Registers keep their source names, so the word-level reference of the same
# run pairs them under the control rule. The unit's ports have the budgets of
# the bottom-up synthesis.
pnr-synth:
	rm -rf $(PNR_ROOT)
	mkdir -p $(PNR_SYNTH) $(PNR_FLOW) $(PNR_EQUIV)/in
	(SYNTH_OUT=$(PNR_SYNTH) SYNTH_TOP=$(PNR_TOP) SYNTH_FILE_LIST=rtl/dmd_top.f \
	  SYNTH_DEFINES="$(BUILD_$(PNR_CONFIG))" SYNTH_PARAMETERS="$(PNR_PARAMS)" \
	  SYNTH_BLACKBOXES="$(subst $(PNR_COMMA), ,$(PNR_BOXES))" SYNTH_BOXES_BY_PARAMETERS="$(PNR_BOXES)" \
	  SYNTH_PORT_BUDGET=$(PNR_BUDGET) SYNTH_LIBS="$(WC_LIBS)" SYNTH_DONT_USE="$(DONT_USE)" \
	  SYNTH_SDC="$(SYNTH_SDC)" SYNTH_WORDS=$(PNR_EQUIV)/in/words.v SYNTH_THREADS=$(SYNTH_THREADS) \
	  $(SYNTH) tools/synth.tcl 2>&1; echo $$? > $(PNR_SYNTH)/synth.rc) > $(PNR_SYNTH)/synth.log
	@test "$$(cat $(PNR_SYNTH)/synth.rc)" = 0 || { tail -20 $(PNR_SYNTH)/synth.log; exit 1; }
	@grep -qE "^module $(PNR_TOP)\b" $(PNR_SYNTH)/$(PNR_TOP).v || \
	  { echo "pnr: $(PNR_SYNTH)/$(PNR_TOP).v has no module $(PNR_TOP)"; exit 1; }
	@if [ -n "$(PNR_BOXES)" ]; then \
	  $(SYNTH) ref --top $(PNR_TOP) $(addprefix --lib ,$(WC_LIBS)) $(addprefix -D,$(BUILD_$(PNR_CONFIG))) \
	    $(addprefix -G,$(PNR_PARAMS)) $(PNR_BOX_FLAGS) -o $(PNR_SYNTH)/boxes_ref.v -f rtl/dmd_top.f \
	    > $(PNR_SYNTH)/boxes_ref.log 2>&1 || { tail -5 $(PNR_SYNTH)/boxes_ref.log; exit 1; }; \
	  $(PYTHON) syn/hollow.py --netlist $(PNR_SYNTH)/$(PNR_TOP).v --boxes $(PNR_SYNTH)/boxes_ref.v.boxes \
	    --top $(PNR_TOP) --hollow-name $(PNR_DESIGN) --hollow $(PNR_SYNTH)/$(PNR_DESIGN).v \
	    --wrapper $(PNR_SYNTH)/wrapper.v || exit 1; \
	fi
	@grep -E "^(cells|registers|worst slack|peak memory) " $(PNR_SYNTH)/results.rpt

pnr-layout: pnr-synth
	$(ORFS)

pnr-check: pnr-layout
	@$(SUBMAKE) pnr-signoff

pnr-signoff:
	$(ORFS) run RUN_SCRIPT=$(abspath syn/signoff.tcl)
	$(PYTHON) syn/pnr_summary.py $(PNR_REPORT)

pnr-equiv: pnr-check
	@$(SUBMAKE) pnr-prove

# The checker refuses inputs in its working folder, so they sit one below. The
# first job pairs registers with the word-level reference under the control
# rule; the second proves against the independent reference, which has no
# flip-flop cells for the rule to pair. For the units in TRUST_UNITS the second
# job is the trust proof below in place of eqcheck. verdicts.txt names the
# jobs of the unit, then holds each job's exit code, and only 0 passes.
# PNR_NETLIST is the routed netlist, or the synthesized one of a unit that is
# not laid out.
EQUIV_LIBS  = $(foreach lib,$(WC_LIBS),'$(lib)',)
PNR_JOBS_2  = $(if $(filter $(PNR_TOP),$(TRUST_UNITS)),trust,reference)
PNR_NETLIST ?= $(PNR_FLOW)/results/$(PNR_RUN)/6_final.v

pnr-prove:
	rm -f $(PNR_EQUIV)/verdicts.txt
	echo "jobs words $(PNR_JOBS_2)" > $(PNR_EQUIV)/verdicts.txt
	$(SYNTH) ref --top $(PNR_TOP) $(addprefix --lib ,$(WC_LIBS)) $(addprefix -D,$(BUILD_$(PNR_CONFIG))) \
	  $(addprefix -G,$(PNR_PARAMS)) $(PNR_BOX_FLAGS) --findings $(PNR_EQUIV)/in/findings.txt \
	  -o $(PNR_EQUIV)/in/ref.v -f rtl/dmd_top.f
	cat $(PNR_NETLIST) $(if $(PNR_BOXES),$(PNR_SYNTH)/wrapper.v) > $(PNR_EQUIV)/in/net.v
	rm -rf $(PNR_EQUIV)/in/stages && cp -r $(PNR_SYNTH)/stages $(PNR_EQUIV)/in/stages
	@failed=0; for job in words $(PNR_JOBS_2); do \
	  if [ $$job = trust ]; then \
	    $(SUBMAKE) pnr-trust; rc=$$(cat $(TRUST_DIR)/rc 2>/dev/null || echo 2); \
	    echo "$$job $$rc" >> $(PNR_EQUIV)/verdicts.txt; \
	    [ $$rc -eq 0 ] || { echo "equivalence: $$job job ended with exit $$rc"; failed=1; }; \
	    continue; \
	  fi; \
	  $(SUBMAKE) pnr-eqcheck EQUIV_JOB=$$job EQUIV_DIR=$(PNR_EQUIV); rc=$$?; \
	  echo "$$job $$rc" >> $(PNR_EQUIV)/verdicts.txt; \
	  [ $$rc -eq 0 ] || { echo "equivalence: $$job job ended with exit $$rc"; failed=1; }; \
	done; exit $$failed

# One eqcheck job in EQUIV_DIR, whose folder in/ holds the netlist and the
# references. EQUIV_NETLIST copies a changed netlist into a folder of its own
# first, with the references of the unit's run, to show that the job fails.
EQUIV_JOB     ?= words
EQUIV_DIR     ?= $(PNR_EQUIV)
EQUIV_NETLIST ?=

.PHONY: pnr-eqcheck

pnr-eqcheck:
	@if [ -n "$(EQUIV_NETLIST)" ]; then \
	  test "$(abspath $(EQUIV_DIR))" != "$(abspath $(PNR_EQUIV))" || { echo "equivalence: EQUIV_DIR must differ from $(PNR_EQUIV)"; exit 2; }; \
	  rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/in && \
	  cp -r $(PNR_EQUIV)/in/words.v $(PNR_EQUIV)/in/ref.v $(PNR_EQUIV)/in/ref.v.boxes $(PNR_EQUIV)/in/stages $(EQUIV_DIR)/in/ && \
	  cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v || exit 2; \
	fi
	@sed -e 's|@TOP@|$(PNR_TOP)|' -e "s|@LIBS@|$(EQUIV_LIBS)|" -e 's|,\]|]|' \
	  $(if $(PNR_BOXES),-e "s|\['in/net.v'\]|['in/net.v'$(PNR_COMMA) 'in/ref.v.boxes']|") \
	  tools/equiv_$(EQUIV_JOB).yaml > $(EQUIV_DIR)/$(EQUIV_JOB).yaml || exit 2
	@start=$$(date +%s); (cd $(EQUIV_DIR) && $(EQUIV) --config $(EQUIV_JOB).yaml > $(EQUIV_JOB).out 2>&1); rc=$$?; \
	grep -hs "Verdict" $(EQUIV_DIR)/$(EQUIV_JOB).log | sed 's/^.*Verdict/Verdict/'; \
	echo "equivalence: $(EQUIV_JOB) job exit $$rc, $$(( $$(date +%s) - start )) s"; exit $$rc

# ------------------------------------------------------------------------------
# Trust proof of the register record, for the units in TRUST_UNITS
# ------------------------------------------------------------------------------
# The word-level reference takes the register record of the synthesis run on
# trust: a register bit without a flip-flop is a wire of its twin or a
# constant. register_trust.py lists these bits from the record of the run and
# writes a SymbiYosys task that proves each of them on the RTL, by abc pdr, in
# every cycle from reset, and a cover task that shows its start assumptions
# can hold. A record line it cannot read fails the run. With no twin and no
# constant in the record nothing is taken on trust, and the job passes without
# a task. Only a proof and a cover that both end PASS pass (rc 0); a failed
# proof is rc 1, and anything else (an unread record, a yosys error, the time
# limit, UNKNOWN, an unreached cover) is rc 2. TRUST_RTL can name a changed copy of rtl/, with TRUST_DIR
# a folder of its own, and TRUST_STAGES another run's stages.
TRUST_UNITS  ?= dmd_llr
TRUST_DIR    ?= $(PNR_EQUIV)/trust
TRUST_STAGES ?= $(PNR_SYNTH)/stages
TRUST_RTL    ?= rtl
TRUST_WALL_S ?= 1800
SBY          ?= sby

.PHONY: pnr-trust

pnr-trust:
	@rm -rf $(TRUST_DIR) && mkdir -p $(TRUST_DIR)
	@test -z "$(PNR_PARAMS)" || { echo "trust: units with parameters are not covered"; echo 2 > $(TRUST_DIR)/rc; exit 2; }
	@start=$$(date +%s); \
	$(PYTHON) tools/register_trust.py --stages $(TRUST_STAGES) --list $(TRUST_DIR)/trust.txt \
	  --task $(TRUST_DIR) --top $(PNR_TOP) --defines "$(BUILD_$(PNR_CONFIG))" \
	  $(abspath $(addprefix $(TRUST_RTL)/,$(notdir $(RTL_FILES)))) > $(TRUST_DIR)/list.log 2>&1; list_rc=$$?; \
	cat $(TRUST_DIR)/list.log; \
	if [ $$list_rc -ne 0 ]; then \
	  verdict="FAILED (exit 2): the register record was not read"; rc=2; \
	elif [ ! -f $(TRUST_DIR)/trust.sby ]; then \
	  if grep -q "^trust: no twin and no constant" $(TRUST_DIR)/list.log; then \
	    verdict="PASSED (exit 0): no twin and no constant in the register record, nothing on trust"; rc=0; \
	  else \
	    verdict="FAILED (exit 2): no task was written"; rc=2; \
	  fi; \
	else \
	  (cd $(TRUST_DIR) && TMPDIR=/tmp timeout $(TRUST_WALL_S) $(SBY) -f trust.sby > sby.log 2>&1); sby_rc=$$?; \
	  prove=$$(cut -d' ' -f1 $(TRUST_DIR)/trust_prove/status 2>/dev/null); \
	  cover=$$(cut -d' ' -f1 $(TRUST_DIR)/trust_cover/status 2>/dev/null); \
	  if [ $$sby_rc -eq 0 ] && [ "$$prove" = PASS ] && [ "$$cover" = PASS ]; then \
	    verdict="PROVED (exit 0): $$(grep -c . $(TRUST_DIR)/trust.txt | awk '{print $$1 - 2}') bits"; rc=0; \
	  elif [ "$$prove" = PASS ] && [ "$$cover" = FAIL ]; then \
	    verdict="FAILED (exit 2): the start assumptions cannot hold, so the proof is empty"; rc=2; \
	  elif [ "$$prove" = FAIL ]; then \
	    verdict="FAILED (exit 1): $$(grep -h "failed assertion" $(TRUST_DIR)/sby.log | head -n 1 | sed 's/^.*failed/failed/')"; rc=1; \
	  else \
	    verdict="UNDECIDED (exit 2): sby exit $$sby_rc, proof $${prove:-none}, start cover $${cover:-none}"; rc=2; \
	  fi; \
	fi; \
	echo "Verdict: $$verdict, trust proof on the RTL, $$(( $$(date +%s) - start )) s" | tee $(TRUST_DIR)/verdict.txt; \
	echo $$rc > $(TRUST_DIR)/rc; exit $$rc

# ------------------------------------------------------------------------------
# Gate-level runs of the reduced netlist, outside CI
# ------------------------------------------------------------------------------
# Cells run without timing, from unknown values. The top checker binds to the
# ports alone, so it stays; the unit checkers need the RTL hierarchy.
GATE_CELLS  := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*RVT*.v)) \
               $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_NETLIST ?= $(PNR_SYNTH)/dmd_top.v
GATE_FILES   = rtl/dmd_pkg.sv rtl/dmd_qrd_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) \
               $(MACRO_MODELS) dv/chk/dmd_top_chk.sv dv/tb/dmd_tb_if.sv dv/tb/dmd_tb_pkg.sv
GATE_CASE   ?= reduced_qpsk_2ss
GATE_SIM     = $(SIM_RUN) -nospecify $(TB_SMALL_DEFINES)

pnr-gates: pnr-gates-reset pnr-gates-test

pnr-gates-test: $(TB_CASE_OUT)/$(GATE_CASE)/config.txt
	@for file in $(GATE_NETLIST); do test -f $$file || { echo "gates: no netlist $$file, run make pnr-synth"; exit 1; }; done
	@mkdir -p $(PNR_GATES)
	$(GATE_SIM) $(GATE_FILES) dv/tb/tb_top.sv --top tb +case=$(TB_CASE_OUT)/$(GATE_CASE) \
	  +seed=$(TB_SEED) > $(PNR_GATES)/$(GATE_CASE).log 2>&1; rc=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(PNR_GATES)/$(GATE_CASE).log | tail -n 1); \
	echo "gates $(GATE_CASE): $${summary:-no summary}, exit $$rc"; \
	[ $$rc -eq 0 ] && echo "$$summary" | grep -qE '^[0-9]+ passed, 0 failed$$'

pnr-gates-reset:
	@for file in $(GATE_NETLIST); do test -f $$file || { echo "gates: no netlist $$file, run make pnr-synth"; exit 1; }; done
	@mkdir -p $(PNR_GATES)
	$(GATE_SIM) $(GATE_FILES) dv/gate/dmd_gate_reset_tb.sv --top dmd_gate_reset_tb \
	  > $(PNR_GATES)/reset.log 2>&1; rc=$$?; \
	grep -E "^reset:" $(PNR_GATES)/reset.log; \
	[ $$rc -eq 0 ] && grep -q "^reset: every control output known" $(PNR_GATES)/reset.log
