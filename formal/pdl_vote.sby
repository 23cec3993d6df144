# A voted request leaves only with a majority behind it
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: vcd off
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_comparator.sv pdl_compare_matrix.sv pdl_vote_rail.sv pdl_vote_select.sv pdl_vote_select_n.sv pdl_voter.sv pdl_vote_credit.sv pdl_vote_request_buffer.sv pdl_vote_response_buffer.sv pdl_vote_path.sv pdl_vote_props.sv pdl_vote_buffer_props.sv pdl_vote_harness.sv --top pdl_vote_harness
prep -top pdl_vote_harness

[files]
../rtl/pdl_pkg.sv
../rtl/pdl_two_rail_cell.sv
../rtl/pdl_two_rail_tree.sv
../rtl/pdl_comparator.sv
../rtl/pdl_compare_matrix.sv
../rtl/pdl_vote_rail.sv
../rtl/pdl_vote_select.sv
../rtl/pdl_vote_select_n.sv
../rtl/pdl_voter.sv
../rtl/pdl_vote_credit.sv
../rtl/pdl_vote_request_buffer.sv
../rtl/pdl_vote_response_buffer.sv
../rtl/pdl_vote_path.sv
pdl_vote_props.sv
pdl_vote_buffer_props.sv
pdl_vote_harness.sv
