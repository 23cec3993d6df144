# Unit tests of the error unit and the observer; run from anywhere with make -C
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/error
JOBS ?= $(shell nproc)
SEED ?= 1
TESTS := tb_pdl_error tb_pdl_observer

include $(ROOT)/tools/tools.mk

FILES := +incdir+$(ROOT)/dv/unit/common \
	$(ROOT)/rtl/pdl_pkg.sv $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/pdl_control.f)) \
	$(ROOT)/dv/checkers/pdl_error_checker.sv $(ROOT)/dv/checkers/pdl_regs_checker.sv

.PHONY: all sim verilator $(addprefix sim-,$(TESTS)) $(addprefix verilator-,$(TESTS))

all: sim verilator

sim: $(addprefix sim-,$(TESTS))

verilator: $(addprefix verilator-,$(TESTS))

$(addprefix sim-,$(TESTS)): sim-%:
	cd $(ROOT) && $(SIM) $(FILES) dv/unit/error/$*.sv --top $* --seed $(SEED)

$(addprefix verilator-,$(TESTS)): verilator-%:
	mkdir -p $(BUILD)/$*
	verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
		-j $(JOBS) -Mdir $(BUILD)/$* -o $* --top-module $* $(FILES) $(ROOT)/dv/unit/error/$*.sv >$(BUILD)/$*/build.log
	$(BUILD)/$*/$* +verilator+seed+$(SEED)
