`verilator_config
// Lint waivers, each with its reason

// The package's constants are shared by every unit, the testbench and the register header,
// so a single elaborated build reads only a subset of them
lint_off -rule UNUSEDPARAM -file "*/pdl_pkg.sv"
