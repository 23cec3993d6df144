# Unit test of the voted path and the voter; run from anywhere with make -C
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/vote_path
SEED ?= 1
ROUNDS ?= 6

include $(ROOT)/tools/tools.mk

VERILATOR_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	-f dv/unit/vote_path/vote_path.f --top-module tb

.PHONY: all sim verilator coverage

all: sim verilator

sim:
	cd $(ROOT) && $(SIM) -f dv/unit/vote_path/vote_path.f --top tb --seed $(SEED) +rounds=$(ROUNDS)

verilator:
	mkdir -p $(BUILD)/verilator
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/verilator -o tb \
		>$(BUILD)/verilator/build.log
	$(BUILD)/verilator/tb +verilator+seed+$(SEED) +rounds=$(ROUNDS)

# Line and branch coverage of the units under test
coverage:
	mkdir -p $(BUILD)/coverage
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) --coverage-line -Mdir $(BUILD)/coverage -o tb \
		>$(BUILD)/coverage/build.log
	cd $(BUILD)/coverage && ./tb +verilator+seed+$(SEED) +rounds=$(ROUNDS)
	cd $(ROOT) && verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/coverage.dat
