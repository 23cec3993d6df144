# Porpoise-DCLS build and check targets

RTL_F := rtl/pdl_frame.f
RB_RTL_F := rtl/pdl_rollback.f
RB_MACROS_F := dv/macros/macros.f

# Second geometry of the rollback unit, as top-level parameters. Its single way builds the
# padded way slot that the default four ways never build. slang passes over a name that the
# top lacks, but Verilator and the elaboration check refuse one.
RB_SECOND_GEOMETRY := CONFIRM_CYCLES=15 BUFFER_LINES=256 BUFFER_WAYS=1

BUILD := build
SEED ?= 1
JOBS ?= $(shell nproc)

# Simulator builds kept for reuse by every run of the same sources
export SIM_CACHE ?= $(abspath $(BUILD))/sim_cache

include tools/tools.mk
include tools/pnr.mk

.PHONY: mutants-equiv coverage formal formal-ci faultsim pnr gatesim
.PHONY: all lint lint-verilator lint-slang lint-tb lint-units test test-unit test-top test-rollback elab mutants model synth clean

all: lint test elab

lint: lint-verilator lint-slang lint-tb lint-units

lint-verilator:
	verilator --lint-only -Wall -Wno-MULTITOP --top-module pdl_frame rtl/lint.vlt -f $(RTL_F)
	verilator --lint-only -Wall --top-module pdl_rollback rtl/lint.vlt rtl/pdl_rollback.vlt \
	  -f $(RB_RTL_F) -f $(RB_MACROS_F)
	verilator --lint-only -Wall --top-module pdl_rollback $(addprefix -G,$(RB_SECOND_GEOMETRY)) \
	  rtl/lint.vlt rtl/pdl_rollback.vlt -f $(RB_RTL_F) -f $(RB_MACROS_F)

lint-slang:
	slang --top pdl_frame -f $(RTL_F)
	slang --top pdl_rollback -f $(RB_RTL_F) -f $(RB_MACROS_F)
	slang --top pdl_rollback $(addprefix -G ,$(RB_SECOND_GEOMETRY)) -f $(RB_RTL_F) -f $(RB_MACROS_F)

lint-tb:
	verilator --lint-only -Wall --timing --timescale 1ns/1ps -Wno-MULTITOP --top-module pdl_frame_tb rtl/lint.vlt dv/lint_tb.vlt \
	  -f $(RTL_F) -f dv/tb.f

lint-units:
	python3 dv/lint_units.py --jobs $(JOBS)

test: test-unit test-top test-rollback

test-unit:
	python3 dv/run_units.py --sim $(SIM) --build $(BUILD)/unit --jobs $(JOBS)
	python3 dv/unit/regs/check_header.py
	python3 dv/unit/rollback/check_rb_header.py

test-top:
	python3 dv/run_tests.py --sim $(SIM) --build $(BUILD)/test --jobs $(JOBS)

# The rollback unit alone, from its own test list. Its random initial state is the frame's
# option applied to the unit.
test-rollback:
	python3 dv/rollback/run_tests.py --sim $(SIM) --build $(BUILD)/rollback --jobs $(JOBS) \
	  --random-init "$(subst pdl_frame,pdl_rollback,$(call SIM_RANDOM_INIT,{seed}))"

elab:
	$(ELAB_CMD)
	$(RB_ELAB_CMD)
	$(call RB_ELAB_PARAMS_CMD,$(RB_SECOND_GEOMETRY))
	yosys -q -s dv/structure/core_reset_flop.ys

# Each mutant builds its own copy once, so its builds are not kept. MUTANTS_ARGS passes
# further words to the runner, such as --only M49 M50.
MUTANTS_ARGS ?=
mutants:
	SIM_CACHE= python3 dv/mutants/run_mutants.py --sim $(SIM) --build $(BUILD)/mutants --jobs $(JOBS) \
	  --rollback-random-init "$(subst pdl_frame,pdl_rollback,$(call SIM_RANDOM_INIT,{seed}))" \
	  $(MUTANTS_ARGS)

formal:
	$(MAKE) -C formal -j$(JOBS) -k BUILD=$(abspath $(BUILD))/formal detect triple vote port lock sim

formal-ci:
	$(MAKE) -C formal -j$(JOBS) -k BUILD=$(abspath $(BUILD))/formal ci sim

# The frame over the top-level tests, then the rollback unit over its own tests. Either one
# failing fails the target.
coverage:
	status=0; \
	python3 dv/coverage.py --sim $(VERILATOR_SIM) --build $(BUILD)/coverage --jobs $(JOBS) || status=1; \
	python3 dv/coverage.py --unit rollback --sim $(VERILATOR_SIM) --build $(BUILD)/coverage_rollback \
	  --jobs $(JOBS) --random-init "$(subst pdl_frame,pdl_rollback,$(call SIM_RANDOM_INIT,{seed}))" \
	  || status=1; \
	exit $$status

mutants-equiv:
	for id in $$(grep -o '^M[0-9]*' dv/mutants/equivalent.txt); do \
	  python3 dv/mutants/prove_equivalent.py $$id --build $(BUILD)/equivalence || exit 1; \
	done

model:
	model/run.sh $(BUILD)/model

# Stuck-at fault simulation of the safety units, outside CI
FAULTSIM_PYTHON := $(BUILD)/faultsim/venv/bin/python
FAULTSIM_JOBS ?= 2
FAULTSIM_ARGS ?=

faultsim:
	test -x $(FAULTSIM_PYTHON) || python3 -m venv $(BUILD)/faultsim/venv
	$(FAULTSIM_PYTHON) -m pip install --quiet kyupy==0.0.5 numba==0.68.1
	$(TOOLS_DIR)faultsim_synth.sh $(BUILD)/faultsim/netlist
	FAULTSIM_CACHE=$(abspath $(BUILD))/faultsim/sim_cache $(FAULTSIM_PYTHON) dv/faultsim/run_faultsim.py \
	  --sim $(FAULTSIM_SIM) --build $(BUILD)/faultsim --jobs $(FAULTSIM_JOBS) $(FAULTSIM_ARGS)

# Setup must be met in the synthesis report. Hold comes from OpenSTA on the netlist and is
# reported only, because it is repaired after the clock tree.
synth:
	$(SYNTH_CMD) $(BUILD)/synth
	rm -f $(BUILD)/synth/hold_summary.txt
	HOLD_NETLIST=$(BUILD)/synth/pdl_frame_synth.v HOLD_SUMMARY=$(BUILD)/synth/hold_summary.txt \
	  sta -no_init -no_splash -exit syn/hold.tcl > $(BUILD)/synth/hold.log 2>&1
	python3 syn/check_timing.py $(BUILD)/synth/timing_summary.txt \
	  --report $(BUILD)/synth/timing_max.rpt --hold $(BUILD)/synth/hold_summary.txt

# Flat layout of the frame at both corners, its equivalence proof, then the results.
# PNR_THREADS is the number of threads that synthesis and the layout steps use.
export PNR_THREADS ?= 4

pnr:
	status=0; \
	$(PNR_CMD) $(BUILD)/pnr || status=1; \
	python3 syn/pnr/results.py --build $(BUILD)/pnr || status=1; \
	exit $$status

gatesim: synth
	$(GATESIM_CMD) $(BUILD)/synth/pdl_frame_synth.v $(BUILD)/gatesim

clean:
	rm -rf $(BUILD)
