rtl/pdl_pkg.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
+incdir+dv/unit/common
-f rtl/pdl_sequencer.f
dv/checkers/pdl_sequencer_checker.sv
