# ==============================================================================
# tools.mk : commands of the team's simulator, synthesis and layout tools
# ==============================================================================

# Simulator: compile and run in one call, exits non-zero on $error or a failed assertion
SIM          ?= poppy
SIM_RUN      ?= $(SIM) sim --timescale 1ns/1ps -Wno-fatal
SIM_THREADS  ?= 1
# Build cache folder: a later run of the same sources and options reuses the compiled image
SIM_CACHE    ?= --cache

# Synthesis, router and equivalence
SYNTH        ?= gatesyn
ROUTER       ?= laypnr
EQUIV        ?= eqcheck
