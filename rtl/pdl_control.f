rtl/pdl_error_pin_true.sv
rtl/pdl_error_pin_comp.sv
rtl/pdl_error_first.sv
rtl/pdl_error_react.sv
rtl/pdl_error_gate_comp.sv
rtl/pdl_error_gate.sv
rtl/pdl_error_cst.sv
rtl/pdl_error.sv
rtl/pdl_observer.sv
rtl/pdl_firewall.sv
rtl/pdl_regs.sv
