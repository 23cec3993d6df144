rtl/pdl_pkg.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
-f rtl/pdl_sequencer.f
formal/pdl_lock_table_pkg.sv
formal/pdl_lock_harness.sv
formal/sva/pdl_lock_sva.sv
formal/sim/tb_formal_pkg.sv
formal/sim/tb_formal_clock.sv
formal/sim/tb_lock.sv
