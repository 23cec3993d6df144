rtl/pdl_pkg.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
rtl/pdl_comparator.sv
rtl/pdl_compare_matrix.sv
-f rtl/pdl_vote.f
formal/pdl_vote_harness.sv
formal/sva/pdl_vote_sva.sv
formal/sim/tb_formal_pkg.sv
formal/sim/tb_formal_clock.sv
formal/sim/tb_vote.sv
