// Forced faults inside the unit: a single and a double bit error in the data array, and a
// control copy that disagrees. The nets are named in pdl_rb_force_paths.svh.

task automatic force_path_missing(string what);
  tb_error($sformatf("the hierarchical name of %s is not known to the testbench", what));
endtask

task automatic test_ecc_single();
  start_unit();
  do_write(make_store(MEM_BASE, 4, 128'h0F0E_0D0C_0B0A_0908_0706_0504_0302_0100));
`ifdef PDL_RB_RAM_RDATA
  // Byte 0 of the line is 00, so its code is all zero and one set bit is a single error
  force `PDL_RB_RAM_RDATA[0] = 1'b1;
  do_read(make_read(MEM_BASE, 0, 4));
  commit_expect();
  release `PDL_RB_RAM_RDATA[0];
`else
  force_path_missing("a data macro's read data");
`endif
endtask

task automatic test_ecc_double();
  start_unit();
  do_write(make_store(MEM_BASE, 4, 128'h0F0E_0D0C_0B0A_0908_0706_0504_0302_0100));
`ifdef PDL_RB_RAM_RDATA
  // Two set bits in the all-zero code of byte 0 are a double error
  force `PDL_RB_RAM_RDATA[1:0] = 2'b11;
  scoreboard.ecc_error_planted = 1;
  do_read(make_read(MEM_BASE, 0, 4));
  release `PDL_RB_RAM_RDATA[1:0];
  cycles(10);
  reg_expect(RB_REG_ERR_STATUS, 1 << RB_ERR_ECC, 1 << RB_ERR_ECC);
`else
  force_path_missing("a data macro's read data");
`endif
endtask

task automatic test_ctrl_copy();
  start_unit();
`ifdef PDL_RB_EPOCH_COPY
  // The epoch checker's copy assertions would stop the run on the planted disagreement
  $assertoff(0, u_dut.u_epoch.u_rb_epoch_checker.a_copies_complement);
  $assertoff(0, u_dut.u_epoch.u_rb_epoch_checker.a_no_copy_error);
  @(negedge clk);
  force `PDL_RB_EPOCH_COPY = 1'b0;
  model.own_error(RB_ERR_CTRL_EPOCH);
  cycles(2);
  release `PDL_RB_EPOCH_COPY;
  cycles(10);
  reg_expect(RB_REG_ERR_STATUS, 1 << RB_ERR_CTRL_EPOCH, 1 << RB_ERR_CTRL_EPOCH);
`else
  force_path_missing("a copy of the epoch controller's state");
`endif
endtask
