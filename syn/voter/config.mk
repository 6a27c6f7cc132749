# ============================================================================
# config.mk : OpenROAD flow settings for the sensor voter on ASAP7
# ============================================================================

PROJECT_ROOT          := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The whole voter is one layout, with the synthesized netlist given as
# SYNTH_NETLIST_FILES.
export PLATFORM        = asap7
export DESIGN_NAME     ?= bya_voter
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES   = $(addprefix $(PROJECT_ROOT)/, \
                           $(shell grep -v -E '^[[:space:]]*(\#|//|-|$$)' $(PROJECT_ROOT)/rtl/bya_voter.f))
export SDC_FILE        = $(PROJECT_ROOT)/syn/voter/bya_voter.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Slow (SS) and fast (FF) RVT corners, each timed for setup and hold
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Hold is repaired to 10 ps above zero, because detailed routing moves hold
# slack by a few picoseconds after the last repair.
export HOLD_SLACK_MARGIN = 10

# ----------------------------------------------------------------------------
# Units laid out
# ----------------------------------------------------------------------------
PNR_UNITS = voter
