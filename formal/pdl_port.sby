# No AXI transaction is lost, duplicated or withdrawn by the port unit
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DPORT_INVARIANTS pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
cover: read_slang -DFORMAL pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
prep -top pdl_port_harness

[files]
../rtl/pdl_pkg.sv
../rtl/pdl_fifo.sv
../rtl/pdl_port_fw_decision.sv
../rtl/pdl_fw_stage.sv
../rtl/pdl_port_local.sv
../rtl/pdl_port.sv
pdl_port_props.sv
pdl_port_harness.sv
