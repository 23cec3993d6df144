// Nets inside the unit that the fault tests force, named in this one place after the
// specification's design section
//   PDL_RB_RAM_RDATA   rdata_out of the data macro of way 0 and column bank 0 for sets 0 to
//                      127, which holds bytes 0 to 3 of a line, byte k's code in bits 13k+12:13k
//   PDL_RB_EPOCH_COPY  the irrevocable flag of the epoch controller's complement copy, stored
//                      inverted
`define PDL_RB_RAM_RDATA u_dut.u_buffer.u_data.gen_way[0].gen_block[0].gen_column[0].u_ram.u_macro.rdata_out
`define PDL_RB_EPOCH_COPY u_dut.u_epoch.u_copy_b.stored_q.irrevocable_seen
