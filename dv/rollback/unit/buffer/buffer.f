+incdir+dv/unit/common
-f rtl/pdl_rollback.f
-f dv/macros/macros.f
dv/rollback/unit/buffer/pdl_rb_buffer_pipe_checker.sv
dv/rollback/unit/buffer/pdl_rb_drain_pipe_checker.sv
