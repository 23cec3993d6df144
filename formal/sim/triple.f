rtl/pdl_pkg.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
rtl/pdl_comparator.sv
rtl/pdl_compare_matrix.sv
rtl/pdl_deskew.sv
rtl/pdl_vote_rail.sv
rtl/pdl_vote_select.sv
rtl/pdl_vote_select_n.sv
rtl/pdl_voter.sv
rtl/pdl_error_pin_true.sv
rtl/pdl_error_pin_comp.sv
rtl/pdl_error_first.sv
rtl/pdl_error_react.sv
rtl/pdl_error_gate_comp.sv
rtl/pdl_error_gate.sv
rtl/pdl_error_cst.sv
rtl/pdl_error.sv
formal/pdl_triple_harness.sv
formal/sva/pdl_triple_sva.sv
formal/sim/tb_formal_pkg.sv
formal/sim/tb_formal_clock.sv
formal/sim/tb_triple.sv
