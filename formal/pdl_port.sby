# No AXI transaction is lost, duplicated or withdrawn by the port unit
[tasks]
prove
accounting
routing
beats
cover

[options]
prove: mode prove
prove: depth 8
accounting: mode prove
accounting: depth 2
routing: mode prove
routing: depth 2
beats: mode bmc
beats: depth 16
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
accounting: read_slang -DFORMAL -DPORT_BYPASS_HELD -DPORT_ACCOUNTING -DPORT_INVARIANTS pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
routing: read_slang -DFORMAL -DPORT_BYPASS_HELD -DPORT_BURSTS_ONLY -DPORT_INVARIANTS pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
beats: read_slang -DFORMAL -DPORT_BYPASS_HELD pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
cover: read_slang -DFORMAL -DPORT_BYPASS_HELD pdl_pkg.sv pdl_fifo.sv pdl_port_fw_decision.sv pdl_fw_stage.sv pdl_port_local.sv pdl_port.sv pdl_port_props.sv pdl_port_harness.sv --top pdl_port_harness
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
