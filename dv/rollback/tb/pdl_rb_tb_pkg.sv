// Classes of the rollback unit testbench: BFMs, reference model, scoreboard and targets
package pdl_rb_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_rb_pkg::*;

  `include "pdl_rb_base.svh"
  `include "pdl_rb_manager.svh"
  `include "pdl_rb_memory.svh"
  `include "pdl_rb_pins.svh"
  `include "pdl_rb_targets.svh"
  `include "pdl_rb_model.svh"
  `include "pdl_rb_scoreboard.svh"

endpackage
