# ============================================================================
# config.mk : ASAP7 layout of the default build
# ============================================================================

export PLATFORM          = asap7
export DESIGN_NAME       = chg_tiadc

export SDC_FILE          = $(dir $(DESIGN_CONFIG))chg_tiadc.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Timing repair and report hook
# ----------------------------------------------------------------------------

# hold repair aims at 10 ps over zero
export HOLD_SLACK_MARGIN  ?= 10
export SETUP_SLACK_MARGIN ?= 0
export NUM_CORES          ?= 4

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
