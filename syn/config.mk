# ============================================================================
# config.mk : OpenROAD flow settings for the lockstep checker on ASAP7
# ============================================================================

PROJECT_ROOT          := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The layout is run once per unit, with DESIGN_NAME set to the unit's module
# and the synthesized netlist given as SYNTH_NETLIST_FILES.
export PLATFORM        = asap7
export DESIGN_NAME     ?= bya_dcls
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES   = $(addprefix $(PROJECT_ROOT)/, \
                           $(shell grep -v -E '^[[:space:]]*(\#|//|-|$$)' $(PROJECT_ROOT)/rtl/bya_dcls.f))
export SDC_FILE        = $(PROJECT_ROOT)/syn/bya_dcls.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Slow (SS) and fast (FF) RVT corners, each timed for setup and hold
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Replay log RAM
# ----------------------------------------------------------------------------
# The macro has timing views but no layout, so the GDS merge must accept it
# empty.
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Hold is repaired to 10 ps above zero, because detailed routing moves hold
# slack by a few picoseconds after the last repair (the state checkpoint
# lost 0.6 ps at the fast corner without it).
export HOLD_SLACK_MARGIN = 10

# The macro is 84 um tall, more than the side of a square core around the
# replay log's own cells at 45 %, so that unit gets a sparser core.
ifeq ($(DESIGN_NAME),bya_replay_log)
export CORE_UTILIZATION  = 15
endif

# ----------------------------------------------------------------------------
# Units laid out
# ----------------------------------------------------------------------------
# The whole block is about 112,000 cells, so each unit is laid out as its own
# top with the same settings and constraints, largest first.
PNR_UNITS = state_ckpt store_fifo signature stagger recovery replay_log sync_ctrl
