rtl/pdl_pkg.sv
rtl/pdl_rb_pkg.sv
rtl/pdl_rb_control_copy.sv
rtl/pdl_rb_front_input.sv
rtl/pdl_rb_front_read.sv
rtl/pdl_rb_front_write.sv
rtl/pdl_rb_front_hold.sv
rtl/pdl_rb_front_store.sv
rtl/pdl_rb_front_answer.sv
rtl/pdl_rb_front.sv
rtl/pdl_rb_merge.sv
