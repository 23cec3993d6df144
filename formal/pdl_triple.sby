# Every divergence of a voting member of a triple reaches the pins in time, also (task flushed,
# bounded) with the voted path flushed in every cycle
[tasks]
prove
cover
flushed

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: vcd off
cover: depth 10
flushed: mode bmc
flushed: depth 10
flushed: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
flushed: read_slang -DFORMAL -DTRIPLE_FLUSHED pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_comparator.sv pdl_compare_matrix.sv pdl_deskew.sv pdl_vote_rail.sv pdl_vote_select.sv pdl_vote_select_n.sv pdl_voter.sv pdl_error_pin_true.sv pdl_error_pin_comp.sv pdl_error_first.sv pdl_error_react.sv pdl_error_gate_comp.sv pdl_error_gate.sv pdl_error_cst.sv pdl_error.sv pdl_triple_props.sv pdl_triple_harness.sv --top pdl_triple_harness
~flushed: read_slang -DFORMAL pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_comparator.sv pdl_compare_matrix.sv pdl_deskew.sv pdl_vote_rail.sv pdl_vote_select.sv pdl_vote_select_n.sv pdl_voter.sv pdl_error_pin_true.sv pdl_error_pin_comp.sv pdl_error_first.sv pdl_error_react.sv pdl_error_gate_comp.sv pdl_error_gate.sv pdl_error_cst.sv pdl_error.sv pdl_triple_props.sv pdl_triple_harness.sv --top pdl_triple_harness
prep -top pdl_triple_harness

[files]
../rtl/pdl_pkg.sv
../rtl/pdl_two_rail_cell.sv
../rtl/pdl_two_rail_tree.sv
../rtl/pdl_comparator.sv
../rtl/pdl_compare_matrix.sv
../rtl/pdl_deskew.sv
../rtl/pdl_vote_rail.sv
../rtl/pdl_vote_select.sv
../rtl/pdl_vote_select_n.sv
../rtl/pdl_voter.sv
../rtl/pdl_error_pin_true.sv
../rtl/pdl_error_pin_comp.sv
../rtl/pdl_error_first.sv
../rtl/pdl_error_react.sv
../rtl/pdl_error_gate_comp.sv
../rtl/pdl_error_gate.sv
../rtl/pdl_error_cst.sv
../rtl/pdl_error.sv
pdl_triple_props.sv
pdl_triple_harness.sv
