# Team tool commands for the layout and gate-level targets

PNR_TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Synthesis, flat layout under the stock flow and equivalence of the frame: build folder, steps
PNR_CMD = $(PNR_TOOLS_DIR)pnr.sh

# Top-level tests on the frame netlist from unknown values: netlist, build folder, test filter
GATESIM_CMD = $(PNR_TOOLS_DIR)gatesim.sh
