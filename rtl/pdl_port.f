rtl/pdl_fifo.sv
rtl/pdl_port_fw_decision.sv
rtl/pdl_fw_stage.sv
rtl/pdl_port_local.sv
rtl/pdl_port.sv
