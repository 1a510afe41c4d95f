# =============================================================================
# config.mk : layout of chv_top on ASAP7
# =============================================================================

CHV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# =============================================================================
# Design
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = chv_top
export DESIGN_NICKNAME     = chv_top

export SDC_FILE            = $(CHV_ROOT)/syn/chv_top.sdc
export SYNTH_NETLIST_FILES ?= $(CHV_ROOT)/build/syn/chv_top.v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)

# =============================================================================
# Corners
# =============================================================================

# Setup is closed at the slow corner and hold at both
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.62

export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# =============================================================================
# Repair and routing
# =============================================================================

export TNS_END_PERCENT     = 100
export HOLD_SLACK_MARGIN   = 5
export SETUP_SLACK_MARGIN  = 0

export NUM_CORES           = 6
