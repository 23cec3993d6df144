# Unit tests of the register block and the firewall; run from anywhere with make -C
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/regs
JOBS ?= $(shell nproc)
SEED ?= 1
TESTS := tb_pdl_regs tb_pdl_firewall

include $(ROOT)/tools/tools.mk

FILES := +incdir+$(ROOT)/dv/unit/common \
	$(ROOT)/rtl/pdl_pkg.sv $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/pdl_control.f)) \
	$(ROOT)/rtl/pdl_port_fw_decision.sv $(ROOT)/rtl/pdl_fw_stage.sv \
	$(ROOT)/dv/checkers/pdl_error_checker.sv $(ROOT)/dv/checkers/pdl_regs_checker.sv

.PHONY: all sim verilator $(addprefix sim-,$(TESTS)) $(addprefix verilator-,$(TESTS))

all: header sim verilator

sim: $(addprefix sim-,$(TESTS))

verilator: $(addprefix verilator-,$(TESTS))

$(addprefix sim-,$(TESTS)): sim-%:
	cd $(ROOT) && $(SIM) $(FILES) dv/unit/regs/$*.sv --top $* --seed $(SEED)

$(addprefix verilator-,$(TESTS)): verilator-%:
	mkdir -p $(BUILD)/$*
	verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
		-j $(JOBS) -Mdir $(BUILD)/$* -o $* --top-module $* $(FILES) $(ROOT)/dv/unit/regs/$*.sv >$(BUILD)/$*/build.log
	$(BUILD)/$*/$* +verilator+seed+$(SEED)

# Register header against the register block and the package
.PHONY: header
header:
	python3 $(ROOT)/dv/unit/regs/check_header.py
