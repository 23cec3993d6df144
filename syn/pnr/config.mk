# Stock-flow settings of the flat frame layout

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export DESIGN_NAME = pdl_frame
export DESIGN_NICKNAME = pdl_frame
export PLATFORM = asap7
export SDC_FILE = $(PNR_DIR)../pdl_frame.sdc

# Two corners, signed off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hold is repaired against the fast corner with a small margin
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# The frame has about 4,600 signal pins, so pins take every track of the upper layers
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Resets are a false path at the register pins until placement has buffered them
export PRE_CTS_TCL = $(PNR_DIR)reset_timing.tcl

export POST_FINAL_REPORT_TCL = $(PNR_DIR)final_report.tcl
