-f rtl/pdl_rollback.f
-f dv/macros/macros.f
-f dv/rollback/checkers/checkers.f
+incdir+dv/rollback/tb
+incdir+dv/rollback/model
+incdir+dv/rollback/tests
dv/rollback/tb/pdl_rb_tb_pkg.sv
dv/rollback/tb/pdl_rb_tb.sv
