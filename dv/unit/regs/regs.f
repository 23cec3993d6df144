rtl/pdl_pkg.sv
+incdir+dv/unit/common
-f rtl/pdl_control.f
rtl/pdl_port_fw_decision.sv
rtl/pdl_fw_stage.sv
dv/checkers/pdl_error_checker.sv
dv/checkers/pdl_regs_checker.sv
