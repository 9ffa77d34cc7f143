# ==============================================================================
# cover.mk : line, branch and cover point coverage of the top level
# ==============================================================================

COVER_OUT        := $(BUILD)/cover
COVER_DAT        := $(COVER_OUT)/dat
COVER_BIN        := $(COVER_OUT)/top/Vtb
COVER_SEED       ?= 1
COVER_JOBS       ?= $(shell nproc)
COVER_LINE_MIN   ?= 90
COVER_BRANCH_MIN ?= 90
VERILATOR        ?= verilator
VERILATOR_COV    ?= verilator_coverage

# Every cover statement of dmd_cover at the default build: modulation by
# position (24), NSS (4), K (2), slot order (2), M (3), status (5), arrival
# state (4), commits (2), credits (1), LLR limits (2), NRX values (8), NRX
# changes (2), refused NRX (3), the prior stream (20), records by bin (4),
# slot counts by bin (8) and a metric at each threshold (3)
COVER_POINTS     ?= 97

# ------------------------------------------------------------------------------
# Runs
# ------------------------------------------------------------------------------
# The coverage build runs about fifty cycles a second, so only the cases that
# add coverage run. Every other default-build case, stress run and reset run
# added no line, branch or cover point hit when all were measured together,
# and malformed_writes needs more than six minutes of CPU in this build.
COVER_CASES      ?= qpsk_1ss_smoke paper_4ss_16qam_k6_m3 qpsk_2ss_k16 mixed_mod_2ss_swap \
                    m_full_depth m_zero m_odd_1ss equal_peds fullscale_4096qam \
                    nss_below_max_unused_cols hiqam_4ss_positions drain_commit_cross_ctx \
                    stale_and_hold empty_ctx_hold missing_tlast_next_gen arm_gen_mismatch \
                    apb_errors nrx_invalid_commit nrx_drain_change prior_beat_timing \
                    prior_tuser_mismatch prior_stall_owed_beats prior_reset_mid_traffic \
                    prior_repeat_two_tones prior_extra_beat_clear_vector prior_lost_beat_then_expiry \
                    prior_lost_beat_then_expiries prior_lost_beats_four_apart \
                    adapt_threshold_edges \
                    adapt_bin_extremes adapt_invalid_commit adapt_registers adapt_prior_mismatch
COVER_STRESS     ?= ctx_rewrite_drain stale_and_hold
COVER_RESETS     ?=
COVER_STRESS_ARGS ?= +sink_ready_pct=60 +src_gap_pct=20

COVER_RUNS       := $(addprefix cover-case-,$(COVER_CASES)) \
                    $(addprefix cover-stress-,$(COVER_STRESS)) \
                    $(addprefix cover-reset-,$(COVER_RESETS))

# ------------------------------------------------------------------------------
# Build: the top-level testbench with the cover points bound in
# ------------------------------------------------------------------------------
# The front end and the C++ compile run apart, so that the front end's memory
# is free before the compile starts. The generated C++ is large and is
# compiled without optimization, which takes a fraction of the time and keeps
# the runs short. The testbench, checkers and macro models carry no coverage.
# Verilator joins its C++ files into as many groups as it has jobs unless told
# otherwise, which leaves a few files of tens or hundreds of megabytes, each
# taking minutes and gigabytes to compile. A fixed count of up to 32 groups
# each of fast and slow code (5 to 17 MB a file) keeps every compile job busy
# and the build the same on any core count.
COVER_FILES      := dv/cover/cover.vlt -f rtl/dmd_top.f -f dv/tb/files.f $(TB_CHK_EXTRA) \
                    dv/cover/dmd_cover.sv
COVER_CC_GROUPS  ?= 32
COVER_VFLAGS     ?= --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                    --timescale 1ns/1ps --coverage-line --coverage-user -j $(COVER_JOBS) \
                    --output-groups $(COVER_CC_GROUPS)
COVER_CC_JOBS    ?= $(COVER_JOBS)
COVER_CC_OPT     ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: coverage cover-build cover-runs cover-report $(COVER_RUNS)

$(COVER_BIN): $(TB_SOURCES) dv/cover/dmd_cover.sv dv/cover/cover.vlt
	@mkdir -p $(COVER_OUT)/top
	@echo "cover: building the top level with coverage"
	@start=$$(date +%s); \
	if $(VERILATOR) $(COVER_VFLAGS) $(COVER_FILES) --top-module tb -Mdir $(COVER_OUT)/top \
	    > $(COVER_OUT)/top/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(COVER_OUT)/top -f Vtb.mk -j $(COVER_CC_JOBS) \
	    $(COVER_CC_OPT) >> $(COVER_OUT)/top/build.log 2>&1; then \
	  echo "cover: built in $$(( $$(date +%s) - start )) s"; \
	else \
	  tail -n 40 $(COVER_OUT)/top/build.log | cut -c 1-300; echo "cover: build failed"; exit 1; \
	fi

cover-build: $(COVER_BIN)

# ------------------------------------------------------------------------------
# Case folders: the top-level tests' own, written by tb-cases
# ------------------------------------------------------------------------------
tb-case-files: $(call tb_case_files,$(COVER_CASES) $(COVER_STRESS) \
    $(call tb_reset_cases,$(COVER_RESETS)))

# ------------------------------------------------------------------------------
# One run: its own database, passed only with every record matched and no error
# ------------------------------------------------------------------------------
# $(1) run name, $(2) case, $(3) plusargs
define cover_run
	@mkdir -p $(COVER_OUT)/logs $(COVER_DAT)
	@rm -f $(COVER_DAT)/$(1).dat
	@start=$$(date +%s); \
	$(COVER_BIN) +case=$(TB_CASE_OUT)/$(2) +seed=$(COVER_SEED) $(3) \
	  +verilator+error+limit+1000000 +verilator+coverage+file+$(COVER_DAT)/$(1).dat \
	  > $(COVER_OUT)/logs/$(1).log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COVER_OUT)/logs/$(1).log | tail -n 1); \
	errors=$$(grep -c '%Error' $(COVER_OUT)/logs/$(1).log); \
	if [ $$rc -eq 0 ] && [ $$errors -eq 0 ] && [ -s $(COVER_DAT)/$(1).dat ] && \
	    echo "$$summary" | grep -qE '^[0-9]+ passed, 0 failed$$'; then \
	  echo "PASS $(1): $$summary ($$seconds s)"; \
	else \
	  grep -m 5 '%Error' $(COVER_OUT)/logs/$(1).log | cut -c 1-200; \
	  echo "FAIL $(1): $${summary:-no summary}, exit $$rc, $$errors errors ($$seconds s)," \
	    "log $(COVER_OUT)/logs/$(1).log"; \
	  exit 1; \
	fi
endef

$(addprefix cover-case-,$(COVER_CASES)): cover-case-%: $(COVER_BIN) $(TB_CASE_OUT)/%/config.txt
	$(call cover_run,case-$*,$*,)

$(addprefix cover-stress-,$(COVER_STRESS)): cover-stress-%: $(COVER_BIN) \
    $(TB_CASE_OUT)/%/config.txt
	$(call cover_run,stress-$*,$*,$(COVER_STRESS_ARGS))

# $(1) CASE@CYCLE
define cover_reset_rule
cover-reset-$(1): $(COVER_BIN) $(TB_CASE_OUT)/$(word 1,$(subst @, ,$(1)))/config.txt
	$$(call cover_run,reset-$(subst @,-,$(1)),$(word 1,$(subst @, ,$(1))),+reset_at=$(word 2,$(subst @, ,$(1))))
endef
$(foreach r,$(COVER_RESETS),$(eval $(call cover_reset_rule,$(r))))

cover-runs: $(COVER_RUNS)

# ------------------------------------------------------------------------------
# Merge and report
# ------------------------------------------------------------------------------
cover-report: SHELL := /bin/bash
cover-report:
	@rm -f $(COVER_OUT)/merged.dat
	@$(VERILATOR_COV) --write $(COVER_OUT)/merged.dat $(wildcard $(COVER_DAT)/*.dat)
	@rm -rf $(COVER_OUT)/annotate
	@$(VERILATOR_COV) --annotate $(COVER_OUT)/annotate --annotate-min 1 \
	  $(COVER_OUT)/merged.dat > /dev/null
	@$(PYTHON) dv/cover/cover_report.py $(COVER_OUT)/merged.dat \
	  --exclusions dv/cover/exclusions.txt --skip rtl/dmd_pkg.sv --skip rtl/dmd_qrd_pkg.sv \
	  --line-min $(COVER_LINE_MIN) --branch-min $(COVER_BRANCH_MIN) \
	  --cover-expect $(COVER_POINTS) --uncovered $(COVER_OUT)/uncovered.txt \
	  --known-unhit dv/cover/known_unhit.txt \
	  | tee $(COVER_OUT)/report.txt; exit $${PIPESTATUS[0]}

# The report is written even when a run failed, and the target fails then too
coverage: SHELL := /bin/bash
coverage: tb-cases
	@start=$$(date +%s); rm -rf $(COVER_DAT); \
	$(MAKE) --no-print-directory -k -j $(COVER_JOBS) cover-runs TB_CASES_MADE=1; runs=$$?; \
	$(MAKE) --no-print-directory cover-report; report=$$?; \
	echo "cover: $$(( $$(date +%s) - start )) s in all"; \
	if [ $$runs -ne 0 ]; then echo "FAIL coverage: a run failed"; fi; \
	[ $$runs -eq 0 ] && [ $$report -eq 0 ]
