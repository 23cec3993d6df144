// Reference model, scoreboard and target measurement of the frame
package pdl_ref_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_tb_pkg::*;

  `include "pdl_expect.svh"
  `include "pdl_targets.svh"
  `include "pdl_ref_model.svh"
  `include "pdl_scoreboard.svh"

endpackage
