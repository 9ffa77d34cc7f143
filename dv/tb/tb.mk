# ==============================================================================
# tb.mk : top-level testbench builds and cases
# ==============================================================================

TB_OUT       := $(BUILD)/tb
TB_CASE_OUT  := $(abspath $(BUILD))/cases
TB_FILES     := -f rtl/dmd_top.f -f dv/tb/files.f

# A checker that is not yet in the file list is still compiled in
TB_CHK_EXTRA := $(filter-out $(shell cat dv/tb/files.f),$(wildcard dv/chk/*.sv))
TB_FILES     += $(TB_CHK_EXTRA)
TB_SOURCES    = $(RTL_FILES) $(shell cat dv/tb/files.f) $(TB_CHK_EXTRA) rtl/dmd_top.f dv/tb/files.f
TB_MODEL_SRC := $(wildcard dv/model/dmd_model/*.py dv/tests/cases/*.py) dv/model/loop_sweep.py
TB_SEED      ?= 1
TB_PLUSARGS  ?=

# Random sink stalls and source gaps for the stress runs
TB_STRESS    ?= +sink_ready_pct=60 +src_gap_pct=20

# Default-build cases that require the checkers' antecedents to fire. Their
# tones span NRX below and above each QR element column's rows, and a
# four-stream build loads a column in the fire cycle but never holds a
# complete tone.
TB_FIRES_CASES ?= nrx_ignored_lanes
TB_FIRES_ARGS  := +dmd_require_fires +dmd_require_nrx_mix +dmd_require_fire_loads

# ------------------------------------------------------------------------------
# Cases
# ------------------------------------------------------------------------------
TB_CASES_RATE    ?= four_ctx_throughput two_slot_throughput latency_every_mode \
                    latency_mixed_slots credit_stall_recovery reset_credits_holds
# Antenna cases that measure rate or port cycles, or reset at a barrier
TB_CASES_NRX_TIMED ?= nrx_four_ctx_throughput nrx_two_slot_throughput nrx_chan_full_store_rate \
                    nrx_reset_mid_traffic
# Datapath cases of the default build alone. Their stimulus order does not
# depend on timing, so stalls and gaps would add nothing to the four-antenna
# stress runs.
TB_CASES_NRX_DATAPATH ?= nrx_two_slot_throughput nrx_fullscale_4096qam nrx_rank_deficient \
                    nrx_full_coverage
# Cases that place two operations in chosen cycles, so no random gap may move them
TB_CASES_ALIGNED ?= arm_commit_race vec_in_commit_cycle commit_offset_sweep \
                    gen_edges_ready_drain_write drain_end_commit_sweep
# Cases that check the cycles of channel port events, also free of stalls and gaps
TB_CASES_CHAN    ?= chan_full_store_rate chan_four_ctx_back_to_back chan_rewrite_qr_wait \
                    chan_store_edges chan_reset_mid_write chan_error_cycles \
                    chan_first_beat_not_tone0 chan_cut_by_first_beat_not_tone0
# Cases of the receive antenna count, run on the default and reduced builds
TB_CASES_NRX     ?= nrx_four_ctx_throughput nrx_ignored_lanes nrx_unknown_lanes nrx_drain_change \
                    nrx_invalid_commit nrx_legacy_mode nrx_chan_full_store_rate \
                    nrx_reset_mid_traffic
# Seeded random soak of the antenna counts, run on the default, reduced, 4/5
# and 1/8 builds. A long seed runs by hand, with WORD in DMD_NRX_SOAK_SEEDS
# and this list set to nrx_soak_long_seed_WORD.
TB_CASES_NRX_SOAK ?= nrx_soak_seed_amber nrx_soak_seed_birch
# Seeded random soak of priors, adaptive bins, antenna counts and rewrites, run
# on the default and reduced builds. A long seed runs by hand, with WORD in
# DMD_MIX_SOAK_SEEDS and this list set to mix_soak_long_seed_WORD
# (dv/tb/README.rst, section 8).
TB_CASES_MIX_SOAK ?= mix_soak_seed_heath mix_soak_seed_iris
# Register rules: strobes, refused reads, irq, store ranges and ARM generations
TB_CASES_REGS    ?= apb_strobes_and_holes irq_raise_mask_clear store_overlap_states arm_gen_reuse
# Register events placed in the cycle of an APB write, so free of stalls and gaps
TB_CASES_REGS_ALIGNED ?= status_w1c_same_cycle cnt_clear_same_cycle commit_defer_by_apb \
                    arm_write_error_same_cycle inflight_edges hold_limit_write_edges n0_write_commit_copy \
                    hold_expiry_write_error_race hold_expiry_commit_race cnt_records_cycle cnt_wrap_deposit \
                    llr_write_commit_copy
# A priori input: rate cases with every or half the vectors taking a beat, then
# the pairing, late drop, expiry, datapath, mode and reset cases
TB_CASES_PRIOR_RATE ?= prior_four_ctx_every prior_four_ctx_mixed prior_two_slot_every \
                    prior_two_slot_mixed
# Beats placed in chosen cycles relative to their vectors, so free of gaps
TB_CASES_PRIOR_ALIGNED ?= prior_beat_timing
TB_CASES_PRIOR   ?= prior_random_gaps prior_tuser_mismatch prior_repeated_beat prior_lost_beat_mid \
                    prior_lost_beat_end prior_lost_tlast_beat prior_repeated_tlast_beat \
                    prior_lost_beat_no_hold prior_interleaved_lost_beat prior_stall_owed_beats \
                    prior_two_extra_beats prior_wrong_tag_next prior_repeat_two_tones \
                    prior_repeat_two_contexts prior_repeat_half_prior prior_repeat_two_orders \
                    prior_extra_beat_clear_vector prior_lost_beat_then_expiry \
                    prior_lost_beat_then_expiries prior_lost_beats_four_apart \
                    prior_lost_beats_four_apart_k4 prior_lost_beats_eight_apart prior_lost_beat_then_wrong_tag \
                    prior_wrong_tag_ends_alternation prior_error_records prior_zero_equals_clear \
                    prior_ext_and_app prior_zf_contrary prior_saturation prior_exhaustive \
                    prior_ext_drain_rewrite prior_reset_mid_traffic prior_closed_loop_pass2
# Prior cases without a reduced run: the closed loop needs four streams at K 8
TB_CASES_PRIOR_DEFAULT_ONLY ?= prior_closed_loop_pass2
# Per-tone adaptive K and M: the rate cases count every cycle against the slots
# taken, adapt_slot_first_ready gives the wait of every vector from them, and
# adapt_cnt_bin_cycle places reads and CNT_CLEAR in chosen cycles, so they have
# no stress run
TB_CASES_ADAPT_RATE ?= adapt_rate_mixed_bins adapt_rate_mixed_bins_prior adapt_slot_first_ready \
                    adapt_cnt_bin_cycle
TB_CASES_ADAPT   ?= adapt_threshold_edges adapt_unordered_thresholds adapt_bin_extremes \
                    adapt_near_singular adapt_drain_rewrite adapt_error_records adapt_prior_mismatch \
                    adapt_reset_mid_traffic adapt_invalid_commit adapt_registers \
                    adapt_reset_every_register adapt_floor_metric adapt_full_scale_metric
TB_CASES_DEFAULT ?= qpsk_1ss_smoke paper_4ss_16qam_k6_m3 full_coverage_1ss qpsk_2ss_k16 \
                    mixed_mod_2ss_swap m_full_depth m_zero m_odd_1ss equal_peds \
                    fullscale_4096qam near_singular_floor_n0 rank_deficient \
                    nss_below_max_unused_cols hiqam_4ss_positions zf_4096qam_outer_levels \
                    ctx_rewrite_drain drain_commit_cross_ctx source_rule_cross_ctx \
                    source_rule_tlast_before_write source_rule_prior_before_write \
                    stale_and_hold empty_ctx_hold missing_tlast_next_gen malformed_writes \
                    arm_gen_mismatch arm_late_and_pending apb_errors reset_mid_traffic \
                    $(TB_CASES_ALIGNED) $(TB_CASES_RATE) $(TB_CASES_CHAN) $(TB_CASES_NRX) \
                    $(TB_CASES_NRX_DATAPATH) $(TB_CASES_NRX_SOAK) $(TB_CASES_REGS) \
                    $(TB_CASES_REGS_ALIGNED) $(TB_CASES_PRIOR_RATE) $(TB_CASES_PRIOR_ALIGNED) \
                    $(TB_CASES_PRIOR) $(TB_CASES_ADAPT_RATE) $(TB_CASES_ADAPT) $(TB_CASES_MIX_SOAK)
TB_CASES_STRESS  ?= $(filter-out $(TB_CASES_RATE) $(TB_CASES_ALIGNED) $(TB_CASES_CHAN) \
                    $(TB_CASES_NRX_TIMED) $(TB_CASES_NRX_DATAPATH) $(TB_CASES_REGS_ALIGNED) \
                    $(TB_CASES_PRIOR_RATE) $(TB_CASES_PRIOR_ALIGNED) $(TB_CASES_ADAPT_RATE), \
                    $(TB_CASES_DEFAULT))
TB_CASES_SMALL   ?= reduced_qpsk_2ss reduced_16qam_k4_m1 reduced_throughput \
                    reduced_arm_gen_mismatch reduced_arm_late_and_pending reduced_arm_commit_race \
                    reduced_vec_in_commit_cycle reduced_source_rule_cross_ctx \
                    reduced_drain_commit_cross_ctx reduced_stale_and_hold reduced_empty_ctx_hold \
                    reduced_commit_offset_sweep reduced_latency_mixed_slots \
                    reduced_credit_stall_recovery reduced_reset_credits_holds \
                    reduced_gen_edges_ready_drain_write reduced_drain_end_commit_sweep \
                    $(addprefix reduced_,$(TB_CASES_CHAN)) $(addprefix reduced_,$(TB_CASES_NRX)) \
                    $(addprefix reduced_,$(TB_CASES_NRX_SOAK)) \
                    $(addprefix reduced_,$(TB_CASES_REGS) $(TB_CASES_REGS_ALIGNED)) \
                    $(addprefix reduced_,prior_four_ctx_every prior_four_ctx_mixed \
                    $(TB_CASES_PRIOR_ALIGNED) $(filter-out $(TB_CASES_PRIOR_DEFAULT_ONLY),$(TB_CASES_PRIOR))) \
                    $(addprefix reduced_,$(TB_CASES_ADAPT_RATE) $(TB_CASES_ADAPT)) \
                    $(addprefix reduced_,$(TB_CASES_MIX_SOAK))

# Mid-traffic resets, as CASE@CYCLE
# (commit_offset_sweep@2000 falls in a drain, with a commit pending and vectors in flight,
# nrx_four_ctx_throughput@3000 at full rate over contexts of NRX 8, 4, 2 and 1, and the
# adaptive cases among one- and two-slot vectors of every bin)
TB_RESETS        ?= four_ctx_throughput@3000 stale_and_hold@700 reset_mid_traffic@620 \
                    commit_offset_sweep@2000 nrx_four_ctx_throughput@3000 prior_four_ctx_mixed@3000 \
                    adapt_rate_mixed_bins@3000 adapt_reset_mid_traffic@1200

TB_SMALL_DEFINES := $(addprefix +define+,$(BUILD_reduced))

# Stream and antenna builds, and the K_MAX 8 corner with no slot table, a few
# cases each, named BUILD_CASE
TB_ANTENNA_BUILDS ?= $(ANTENNA_BUILDS) k8
TB_CASES_ss1_rx1 ?= nrx_four_ctx_throughput nrx_invalid_commit nrx_legacy_mode \
                    nrx_chan_full_store_rate \
                    prior_four_ctx_mixed
TB_CASES_ss2_rx3 ?= nrx_four_ctx_throughput nrx_invalid_commit nrx_drain_change nrx_ignored_lanes \
                    prior_four_ctx_mixed
TB_CASES_ss4_rx5 ?= nrx_four_ctx_throughput nrx_invalid_commit nrx_drain_change \
                    nrx_chan_full_store_rate $(TB_CASES_NRX_SOAK) \
                    prior_four_ctx_mixed
TB_CASES_ss4_rx4 ?= nrx_four_ctx_throughput nrx_invalid_commit nrx_legacy_mode nrx_rank_deficient \
                    prior_four_ctx_mixed
TB_CASES_ss1_rx8 ?= nrx_four_ctx_throughput nrx_ignored_lanes nrx_drain_change \
                    nrx_fullscale_4096qam $(TB_CASES_NRX_SOAK) \
                    prior_four_ctx_mixed
TB_CASES_k8      ?= adapt_rate_mixed_bins adapt_threshold_edges adapt_bin_extremes adapt_invalid_commit
tb_antenna_cases  = $(addprefix $1_,$(TB_CASES_$1))

TB_RUNS_DEFAULT  := $(addprefix top-case-,$(TB_CASES_DEFAULT)) \
                    $(addprefix top-stress-,$(TB_CASES_STRESS)) \
                    $(addprefix top-reset-,$(TB_RESETS))
TB_RUNS_SMALL    := $(addprefix top-small-,$(TB_CASES_SMALL))
TB_RUNS_ANTENNA  := $(addprefix top-antenna-,$(foreach b,$(TB_ANTENNA_BUILDS),$(call tb_antenna_cases,$b)))

TOP_TESTS += top-test-default top-test-small top-test-antenna

.PHONY: top-test-default top-test-small top-test-antenna tb-runs-default tb-runs-small \
        tb-runs-antenna tb-build-default tb-build-small \
        tb-verilator top-test-verilator $(TB_RUNS_DEFAULT) $(TB_RUNS_SMALL) $(TB_RUNS_ANTENNA)

# The runs are independent, so they go in parallel even when make was called
# without -j. Each run set is a make of its own, so the case folders are all
# written first by tb-cases, and the run sets only read them.
TB_JOBS ?= $(shell nproc)

top-test-default top-test-small top-test-antenna: tb-cases

top-test-default:
	@test -n "$(TB_CASES_DEFAULT)" || { echo "tb: no default-build case is listed"; exit 1; }
	@$(MAKE) --no-print-directory -j $(TB_JOBS) tb-runs-default TB_CASES_MADE=1

top-test-small:
	@test -n "$(TB_CASES_SMALL)" || { echo "tb: no reduced-build case is listed"; exit 1; }
	@$(MAKE) --no-print-directory -j $(TB_JOBS) tb-runs-small TB_CASES_MADE=1

top-test-antenna:
	@test -n "$(TB_RUNS_ANTENNA)" || { echo "tb: no antenna-build case is listed"; exit 1; }
	@$(MAKE) --no-print-directory -j $(TB_JOBS) tb-runs-antenna TB_CASES_MADE=1

tb-runs-default: $(TB_RUNS_DEFAULT)

tb-runs-small: $(TB_RUNS_SMALL)

tb-runs-antenna: $(TB_RUNS_ANTENNA)

# ------------------------------------------------------------------------------
# Case folders from the model
# ------------------------------------------------------------------------------
# tb-cases writes every folder that the run sets and coverage read, in one
# make. Makes started with TB_CASES_MADE set only read the folders, and one
# that finds a folder missing or older than the model fails.
TB_CASES_MADE ?=
tb_case_files  = $(foreach case,$(sort $(1)),$(TB_CASE_OUT)/$(case)/config.txt)
tb_reset_cases = $(foreach reset,$(1),$(word 1,$(subst @, ,$(reset))))

.PHONY: tb-cases tb-case-files

tb-cases:
	@$(MAKE) --no-print-directory -k -j $(TB_JOBS) tb-case-files

tb-case-files: $(call tb_case_files,$(TB_CASES_DEFAULT) $(TB_CASES_STRESS) \
    $(call tb_reset_cases,$(TB_RESETS)) $(TB_CASES_SMALL) \
    $(foreach b,$(TB_ANTENNA_BUILDS),$(call tb_antenna_cases,$(b))))
	@echo "tb: $(words $^) case folders in $(TB_CASE_OUT)"

# A folder is written under a temporary name and renamed into place, so a
# reader never sees one half written. An older folder is renamed aside first
# and then removed.
$(TB_CASE_OUT)/%/config.txt: $(TB_MODEL_SRC)
ifeq ($(TB_CASES_MADE),)
	@mkdir -p $(TB_CASE_OUT)
	@new=$(TB_CASE_OUT)/.$*.$$$$; rm -rf $$new $$new.old; mkdir $$new || exit 1; \
	if ! (cd dv/model && $(PYTHON) -m dmd_model.make_case --case $* --out $$new) \
	    || [ ! -f $$new/config.txt ]; then \
	  rm -rf $$new; echo "tb: case $* was not written"; exit 1; \
	fi; \
	if [ -e $(TB_CASE_OUT)/$* ]; then mv -T $(TB_CASE_OUT)/$* $$new.old || exit 1; fi; \
	mv -T $$new $(TB_CASE_OUT)/$* || exit 1; \
	rm -rf $$new.old
else
	@echo "tb: case $* is missing or out of date, and only make tb-cases writes it"; exit 1
endif

.PRECIOUS: $(TB_CASE_OUT)/%/config.txt

# The closed-loop case takes its K, M and SNR from the test plan
$(TB_CASE_OUT)/prior_closed_loop_pass2/config.txt: doc/test_plan.rst

# ------------------------------------------------------------------------------
# Builds: compiled once into the simulator's cache, then run once per case
# ------------------------------------------------------------------------------
# $(1) build name, $(2) defines
define tb_build
	@mkdir -p $(TB_OUT)/$(1)
	@echo "tb: building $(1)"
	@start=$$(date +%s); \
	if $(SIM_RUN) $(SIM_CACHE) $(abspath $(TB_OUT))/$(1)/cache $(TB_FILES) $(2) --top tb \
	    +build_only > $(TB_OUT)/$(1)/build.log 2>&1; then \
	  echo "tb: $(1) built in $$(( $$(date +%s) - start )) s"; \
	else \
	  tail -n 40 $(TB_OUT)/$(1)/build.log; echo "tb: $(1) build failed"; exit 1; \
	fi
	@touch $(TB_OUT)/$(1)/built
endef

# $(1) build name, $(2) defines, $(3) case, $(4) plusargs, $(5) run name
define tb_run
	@mkdir -p $(TB_OUT)/logs
	@start=$$(date +%s); \
	$(SIM_RUN) $(SIM_CACHE) $(abspath $(TB_OUT))/$(1)/cache $(TB_FILES) $(2) --top tb \
	  +case=$(TB_CASE_OUT)/$(3) +seed=$(TB_SEED) $(4) $(TB_PLUSARGS) \
	  > $(TB_OUT)/logs/$(5).log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_OUT)/logs/$(5).log | tail -n 1); \
	if [ $$rc -eq 0 ] && echo "$$summary" | grep -qE '^[0-9]+ passed, 0 failed$$'; then \
	  echo "PASS $(5): $$summary ($$seconds s)"; \
	else \
	  grep -i -m 20 -A 2 'error\|fatal' $(TB_OUT)/logs/$(5).log | cut -c 1-300; \
	  echo "FAIL $(5): $${summary:-no summary}, exit $$rc ($$seconds s), log $(TB_OUT)/logs/$(5).log"; \
	  exit 1; \
	fi
endef

$(TB_OUT)/default/built: $(TB_SOURCES)
	$(call tb_build,default,)

$(TB_OUT)/small/built: $(TB_SOURCES)
	$(call tb_build,small,$(TB_SMALL_DEFINES))

tb-build-default: $(TB_OUT)/default/built

tb-build-small: $(TB_OUT)/small/built

$(addprefix top-case-,$(TB_CASES_DEFAULT)): top-case-%: $(TB_OUT)/default/built \
    $(TB_CASE_OUT)/%/config.txt
	$(call tb_run,default,,$*,$(if $(filter $*,$(TB_FIRES_CASES)),$(TB_FIRES_ARGS)),$@)

$(addprefix top-stress-,$(TB_CASES_STRESS)): top-stress-%: $(TB_OUT)/default/built \
    $(TB_CASE_OUT)/%/config.txt
	$(call tb_run,default,,$*,$(TB_STRESS),$@)

$(addprefix top-small-,$(TB_CASES_SMALL)): top-small-%: $(TB_OUT)/small/built \
    $(TB_CASE_OUT)/%/config.txt
	$(call tb_run,small,$(TB_SMALL_DEFINES),$*,,$@)

# $(1) build name: its testbench build and its cases
define tb_antenna_rules
$(TB_OUT)/$(1)/built: $(TB_SOURCES)
	$$(call tb_build,$(1),$(addprefix +define+,$(BUILD_$(1))))

$(addprefix top-antenna-,$(call tb_antenna_cases,$(1))): top-antenna-%: $(TB_OUT)/$(1)/built \
    $(TB_CASE_OUT)/%/config.txt
	$$(call tb_run,$(1),$(addprefix +define+,$(BUILD_$(1))),$$*,,$$@)
endef
$(foreach b,$(TB_ANTENNA_BUILDS),$(eval $(call tb_antenna_rules,$(b))))

# $(1) CASE@CYCLE
define tb_reset_rule
top-reset-$(1): $(TB_OUT)/default/built $(TB_CASE_OUT)/$(word 1,$(subst @, ,$(1)))/config.txt
	$$(call tb_run,default,,$(word 1,$(subst @, ,$(1))),+reset_at=$(word 2,$(subst @, ,$(1))),top-reset-$(1))
endef
$(foreach r,$(TB_RESETS),$(eval $(call tb_reset_rule,$(r))))

# ------------------------------------------------------------------------------
# Random initial state: every register and memory of the design starts at a
# random value, and the case resets it as usual
# ------------------------------------------------------------------------------
TB_RANDOM_CASE  ?= reset_mid_traffic
TB_RANDOM_SEEDS ?= 1 2 3 4 5 6
TB_RUNS_RANDOM  := $(addprefix top-random-,$(TB_RANDOM_SEEDS))

TOP_TESTS += top-test-random

.PHONY: top-test-random tb-runs-random $(TB_RUNS_RANDOM)

top-test-random: tb-cases
	@test -n "$(TB_RANDOM_SEEDS)" || { echo "tb: no random-start seed is listed"; exit 1; }
	@$(MAKE) --no-print-directory -j $(TB_JOBS) tb-runs-random TB_CASES_MADE=1

tb-runs-random: $(TB_RUNS_RANDOM)

tb-case-files: $(call tb_case_files,$(TB_RANDOM_CASE))

$(TB_RUNS_RANDOM): top-random-%: $(TB_CASE_OUT)/$(TB_RANDOM_CASE)/config.txt
	$(call tb_run,random-$*,$(call SIM_RANDOM_START,$*,dmd_top),$(TB_RANDOM_CASE),,$@)

# ------------------------------------------------------------------------------
# Verilator build, for coverage
# ------------------------------------------------------------------------------
TB_VERILATOR_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                      --timescale 1ns/1ps -j 0
TB_COVERAGE        ?=
# Errors do not stop the run, so its log is searched for them as well: a failed
# assertion alone leaves the exit status at zero
TB_VERILATOR_ARGS  ?= +verilator+error+limit+1000000

$(TB_OUT)/verilator/Vtb: $(TB_SOURCES)
	@mkdir -p $(TB_OUT)/verilator
	verilator $(TB_VERILATOR_FLAGS) $(TB_COVERAGE) $(TB_FILES) --top-module tb \
	  -Mdir $(TB_OUT)/verilator > $(TB_OUT)/verilator/build.log 2>&1 \
	  || { tail -n 40 $(TB_OUT)/verilator/build.log; exit 1; }

tb-verilator: $(TB_OUT)/verilator/Vtb

top-test-verilator: $(TB_OUT)/verilator/Vtb $(foreach c,$(TB_CASES_DEFAULT),$(TB_CASE_OUT)/$(c)/config.txt)
	@mkdir -p $(TB_OUT)/logs
	@failed=0; for c in $(TB_CASES_DEFAULT); do \
	  $(TB_OUT)/verilator/Vtb +case=$(TB_CASE_OUT)/$$c +seed=$(TB_SEED) $(TB_VERILATOR_ARGS) \
	    $(TB_PLUSARGS) > $(TB_OUT)/logs/verilator-$$c.log 2>&1; rc=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_OUT)/logs/verilator-$$c.log | tail -n 1); \
	  errors=$$(grep -c '%Error' $(TB_OUT)/logs/verilator-$$c.log); \
	  if [ $$rc -eq 0 ] && [ $$errors -eq 0 ] && \
	      echo "$$summary" | grep -qE '^[0-9]+ passed, 0 failed$$'; then \
	    echo "PASS verilator-$$c: $$summary"; \
	  else \
	    grep -m 10 '%Error' $(TB_OUT)/logs/verilator-$$c.log | cut -c 1-300; \
	    echo "FAIL verilator-$$c: $${summary:-no summary}, exit $$rc, $$errors errors"; failed=1; \
	  fi; \
	done; exit $$failed
