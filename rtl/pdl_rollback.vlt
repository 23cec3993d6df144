`verilator_config
// Lint waivers of the rollback unit, each with its reason

// The unit's package constants are shared by its units, the testbench and the register
// header, so a single elaborated build reads only a subset of them
lint_off -rule UNUSEDPARAM -file "*/pdl_rb_pkg.sv"

// rb_line takes a byte address and drops its offset within the line
lint_off -rule UNUSEDSIGNAL -file "*/pdl_rb_pkg.sv" -match "*'addr'[3:0]*"
