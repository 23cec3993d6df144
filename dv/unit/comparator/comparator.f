rtl/pdl_pkg.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
rtl/pdl_comparator.sv
rtl/pdl_compare_matrix.sv
dv/checkers/pdl_compare_checker.sv
dv/unit/comparator/comparator_harness.sv
dv/unit/comparator/matrix_harness.sv
