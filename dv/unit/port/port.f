rtl/pdl_pkg.sv
rtl/pdl_fifo.sv
rtl/pdl_port_fw_decision.sv
rtl/pdl_fw_stage.sv
rtl/pdl_port_local.sv
rtl/pdl_port.sv
dv/checkers/pdl_port_checker.sv
dv/unit/port/pdl_port_tb_pkg.sv
