# Team tool commands for the project's make targets

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Simulator: takes the simulator's own words, exits non-zero on $error or a failed assertion
SIM := $(TOOLS_DIR)sim.sh

# Simulator of the fault simulation's many short runs, keeping its builds in FAULTSIM_CACHE
FAULTSIM_SIM := $(TOOLS_DIR)faultsim_sim.sh

# Simulator options for a random initial state of the design
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module pdl_frame

# Verilator in place of the simulator, for line and branch coverage of the same tests
VERILATOR_SIM := $(TOOLS_DIR)verilator_sim.sh

# Elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top pdl_frame --rules chip --no-latches -f $(RTL_F)

# The same check of the rollback unit. Its register-file macro is a black box, declared by
# the macro's simulation model, which is read as trusted and not judged.
RB_ELAB_CMD = gatesyn lint --top pdl_rollback --rules chip --no-latches \
  --blackbox fakeregfile_128x64 $(addprefix --ours ,$(shell cat $(RB_MACROS_F))) -f $(RB_RTL_F)

# The rollback unit's check with its top-level parameters set, given as NAME=VALUE words
RB_ELAB_PARAMS_CMD = $(RB_ELAB_CMD) $(addprefix -G ,$(1))

# Synthesis and timing of the whole frame
SYNTH_CMD = $(TOOLS_DIR)synth.sh
