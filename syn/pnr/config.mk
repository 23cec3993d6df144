# Stock-flow settings shared by every layout unit; the unit's top comes in DESIGN_NAME

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(PNR_DIR)pdl_unit.sdc

# Two corners, signed off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hold is repaired against the fast corner with a small margin
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

export POST_FINAL_REPORT_TCL = $(PNR_DIR)unit_report.tcl

# Units carry wide buses for their size, so pins take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Resets are a false path until placement has buffered them
export PRE_CTS_TCL = $(PNR_DIR)reset_timing.tcl
