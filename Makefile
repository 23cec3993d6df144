# Porpoise-DCLS build and check targets

RTL_F := rtl/pdl_frame.f
BUILD := build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

.PHONY: mutants-equiv coverage formal faultsim
.PHONY: all lint lint-verilator lint-slang test test-unit test-top elab mutants model synth clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Wno-MULTITOP --top-module pdl_frame rtl/lint.vlt -f $(RTL_F)

lint-slang:
	slang --top pdl_frame -f $(RTL_F)

test: test-unit test-top

test-unit:
	python3 dv/run_units.py --sim $(SIM) --build $(BUILD)/unit --jobs $(JOBS)

test-top:
	python3 dv/run_tests.py --sim $(SIM) --build $(BUILD)/test --jobs $(JOBS)

elab:
	$(ELAB_CMD)

mutants:
	python3 dv/mutants/run_mutants.py --sim $(SIM) --build $(BUILD)/mutants --jobs $(JOBS)

formal:
	$(MAKE) -C formal -j$(JOBS) -k BUILD=$(abspath $(BUILD))/formal detect vote port lock sim

coverage:
	python3 dv/coverage.py --sim $(VERILATOR_SIM) --build $(BUILD)/coverage --jobs $(JOBS)

mutants-equiv:
	for id in $$(grep -o '^M[0-9]*' dv/mutants/equivalent.txt); do \
	  python3 dv/mutants/prove_equivalent.py $$id --build $(BUILD)/equivalence || exit 1; \
	done

model:
	model/run.sh $(BUILD)/model

# Stuck-at fault simulation of the safety units, outside CI
FAULTSIM_PYTHON := $(BUILD)/faultsim/venv/bin/python

faultsim:
	test -x $(FAULTSIM_PYTHON) || python3 -m venv $(BUILD)/faultsim/venv
	$(FAULTSIM_PYTHON) -m pip install --quiet kyupy==0.0.5 numba==0.68.1
	$(TOOLS_DIR)faultsim_synth.sh $(BUILD)/faultsim/netlist
	$(FAULTSIM_PYTHON) dv/faultsim/run_faultsim.py --sim $(SIM) --build $(BUILD)/faultsim --jobs 2

synth:
	$(SYNTH_CMD) $(BUILD)/synth

clean:
	rm -rf $(BUILD)
