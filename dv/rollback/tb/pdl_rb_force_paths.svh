// Nets inside the unit that the fault tests force, named in one place. The specification
// gives the data macros' pins but not the instance path of each macro or of a control copy,
// so these names wait for the design's hierarchy; until then the tests that use them fail.

`ifdef PDL_RB_FORCE_PATHS
`define PDL_RB_RAM_RDATA u_dut.u_buffer.gen_way[0].gen_column[0].u_ram.u_macro.rdata_out
`define PDL_RB_EPOCH_COPY u_dut.u_epoch.state_n_q
`endif
