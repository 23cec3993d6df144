rtl/pdl_sync.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
rtl/pdl_comparator.sv
rtl/pdl_compare_matrix.sv
rtl/pdl_deskew.sv
rtl/pdl_replicate.sv
