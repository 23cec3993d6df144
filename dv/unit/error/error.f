rtl/pdl_pkg.sv
+incdir+dv/unit/common
-f rtl/pdl_control.f
dv/checkers/pdl_error_checker.sv
dv/checkers/pdl_regs_checker.sv
