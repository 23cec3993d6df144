rtl/pdl_pkg.sv
-f rtl/pdl_control.f
dv/checkers/pdl_error_checker.sv
dv/checkers/pdl_regs_checker.sv
