rtl/pdl_pkg.sv
rtl/pdl_rb_pkg.sv
rtl/pdl_rb_buffer_pkg.sv
rtl/pdl_two_rail_cell.sv
rtl/pdl_two_rail_tree.sv
rtl/pdl_rb_ram.sv
rtl/pdl_rb_control_copy.sv
rtl/pdl_rb_front_input.sv
rtl/pdl_rb_front_read.sv
rtl/pdl_rb_front_write.sv
rtl/pdl_rb_front_hold.sv
rtl/pdl_rb_front_store.sv
rtl/pdl_rb_front_answer.sv
rtl/pdl_rb_front.sv
rtl/pdl_rb_buffer_first.sv
rtl/pdl_rb_buffer_pick.sv
rtl/pdl_rb_buffer_way.sv
rtl/pdl_rb_buffer_data.sv
rtl/pdl_rb_buffer.sv
rtl/pdl_rb_merge.sv
rtl/pdl_rb_drain.sv
rtl/pdl_rb_epoch_copy.sv
rtl/pdl_rb_epoch.sv
rtl/pdl_rb_regs.sv
rtl/pdl_rollback.sv
