# Every divergence of an enabled entry reaches the integrity pins in time, (task idle) a healthy
# entry that is not in use never reports, and (task code) a comparator that compares a
# parity-closed bundle with itself shows the healthy code, which the idle task takes as given
[tasks]
prove pairs
cover pairs
idle
code

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: vcd off
cover: depth 8
idle: mode prove
idle: depth 2
code: mode prove
code: depth 3

[engines]
smtbmc bitwuzla

[script]
idle: read_slang -DFORMAL -DDETECT_IDLE pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_comparator.sv pdl_compare_matrix.sv pdl_deskew.sv pdl_error_pin_true.sv pdl_error_pin_comp.sv pdl_error_first.sv pdl_error_react.sv pdl_error_gate_comp.sv pdl_error_gate.sv pdl_error_cst.sv pdl_error.sv pdl_code_props.sv pdl_detect_props.sv pdl_detect_harness.sv --top pdl_detect_harness
code: read_slang -DFORMAL pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_comparator.sv pdl_code_props.sv pdl_code_harness.sv --top pdl_code_harness
pairs: read_slang -DFORMAL pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_comparator.sv pdl_compare_matrix.sv pdl_deskew.sv pdl_error_pin_true.sv pdl_error_pin_comp.sv pdl_error_first.sv pdl_error_react.sv pdl_error_gate_comp.sv pdl_error_gate.sv pdl_error_cst.sv pdl_error.sv pdl_detect_props.sv pdl_detect_harness.sv --top pdl_detect_harness
code: prep -top pdl_code_harness
~code: prep -top pdl_detect_harness

[files]
../rtl/pdl_pkg.sv
../rtl/pdl_two_rail_cell.sv
../rtl/pdl_two_rail_tree.sv
../rtl/pdl_comparator.sv
../rtl/pdl_compare_matrix.sv
../rtl/pdl_deskew.sv
../rtl/pdl_error_pin_true.sv
../rtl/pdl_error_pin_comp.sv
../rtl/pdl_error_first.sv
../rtl/pdl_error_react.sv
../rtl/pdl_error_gate_comp.sv
../rtl/pdl_error_gate.sv
../rtl/pdl_error_cst.sv
../rtl/pdl_error.sv
pdl_detect_props.sv
pdl_code_props.sv
pdl_code_harness.sv
pdl_detect_harness.sv
