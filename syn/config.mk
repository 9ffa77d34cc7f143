# ==============================================================================
# config.mk : layout of the reduced build in ASAP7
# ==============================================================================

export DESIGN_NAME     ?= dmd_top
export DESIGN_NICKNAME ?= dmd_top_reduced
export PLATFORM         = asap7

# ------------------------------------------------------------------------------
# Sources: two streams, K_MAX of 4, a 128-tone store and 8-bit LLRs
# ------------------------------------------------------------------------------
SYN_DIR                := $(dir $(DESIGN_CONFIG))
export VERILOG_FILES   ?= $(addprefix $(SYN_DIR)../,$(shell cat $(SYN_DIR)../rtl/dmd_top.f))
export VERILOG_DEFINES  = -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DDMD_LLR_W=8
export SDC_FILE         = $(SYN_DIR)dmd_top.sdc

# ------------------------------------------------------------------------------
# Register file macros
# ------------------------------------------------------------------------------
MACRO_NAMES             = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Register files in rows with their pin edges on a channel, and hold repair
# with no buffer limit for their data pins
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl
export POST_CTS_TCL        = $(SYN_DIR)cts_post.tcl

# ------------------------------------------------------------------------------
# Corners: slow for setup, fast for hold
# ------------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    = 0.6
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# A unit laid out alone has its whole bus interface on the die edge, about
# 2,000 pins on a core of 3,000 cells, so its core is drawn at half the
# utilization to give the pins enough perimeter. Its ports, rst_n among them,
# are timed against registers in the neighbouring units, except those wired to
# ports of the top, which keep the top's budget (the SDC reads PORT_BUDGET).
ifneq ($(DESIGN_NAME),dmd_top)
export CORE_UTILIZATION = 20
export PORT_BUDGET      = unit
endif
