`verilator_config
// The testbench forces comparator registers to plant stuck rails
lint_off -rule MULTIDRIVEN -file "*/pdl_comparator.sv" -match "*group_pair_q*"
lint_off -rule MULTIDRIVEN -file "*/pdl_comparator.sv" -match "*pair_q_o*"
