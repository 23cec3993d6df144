# The lock indicators change only when the join, exit and reaction protocol says so
[tasks]
copies
join
exit
cover

[options]
copies: mode prove
copies: depth 2
join: mode prove
join: depth 2
exit: mode prove
exit: depth 3
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
copies: smtbmc bitwuzla
join: smtbmc bitwuzla
exit: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
copies: read_slang -DFORMAL -DLOCK_COPIES pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_seq_pkg.sv pdl_lock_table_pkg.sv pdl_seq_next.sv pdl_seq_copy.sv pdl_sequencer.sv pdl_lock_props.sv pdl_lock_harness.sv --top pdl_lock_harness
join: read_slang -DFORMAL -DLOCK_JOIN_ONLY pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_seq_pkg.sv pdl_lock_table_pkg.sv pdl_seq_next.sv pdl_seq_copy.sv pdl_sequencer.sv pdl_lock_props.sv pdl_lock_harness.sv --top pdl_lock_harness
exit: read_slang -DFORMAL -DLOCK_EXIT_ONLY pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_seq_pkg.sv pdl_lock_table_pkg.sv pdl_seq_next.sv pdl_seq_copy.sv pdl_sequencer.sv pdl_lock_props.sv pdl_lock_harness.sv --top pdl_lock_harness
cover: read_slang -DFORMAL pdl_pkg.sv pdl_two_rail_cell.sv pdl_two_rail_tree.sv pdl_seq_pkg.sv pdl_lock_table_pkg.sv pdl_seq_next.sv pdl_seq_copy.sv pdl_sequencer.sv pdl_lock_props.sv pdl_lock_harness.sv --top pdl_lock_harness
prep -top pdl_lock_harness

[files]
../rtl/pdl_pkg.sv
../rtl/pdl_two_rail_cell.sv
../rtl/pdl_two_rail_tree.sv
../rtl/pdl_seq_pkg.sv
../rtl/pdl_seq_next.sv
../rtl/pdl_seq_copy.sv
../rtl/pdl_sequencer.sv
pdl_lock_table_pkg.sv
pdl_lock_props.sv
pdl_lock_harness.sv
