# ==============================================================================
# tools.mk : commands of the team's simulator, synthesis and layout tools
# ==============================================================================

# Simulator: compile and run in one call, exits non-zero on $error or a failed assertion
SIM          ?= poppy
SIM_RUN      ?= $(SIM) sim --timescale 1ns/1ps -Wno-fatal $(SIM_STATUS)
# With SIM_STATUS_DIR set, every run writes a status file of its own there,
# which SIM_VERDICT reads: errors reported, a refused compile, how the run ended
SIM_STATUS_DIR ?=
SIM_STATUS    = $(if $(SIM_STATUS_DIR),--status $$(mktemp -p $(SIM_STATUS_DIR) run.XXXXXX) --status-ended)
SIM_VERDICT  ?= $(PYTHON) tools/sim_verdict.py
SIM_THREADS  ?= 1
# Build cache folder: a later run of the same sources and options reuses the compiled image
SIM_CACHE    ?= --cache
# Random two-state start of every instance of one module: $(call SIM_RANDOM_START,SEED,MODULE)
SIM_RANDOM_START ?= --two-state=random:$(1) --two-state-module $(2)

# Synthesis, router and equivalence
SYNTH        ?= gatesyn
ROUTER       ?= laypnr
EQUIV        ?= eqcheck
