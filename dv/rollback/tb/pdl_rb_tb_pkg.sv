// Classes of the rollback unit testbench: BFMs, reference model, scoreboard and targets
package pdl_rb_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_rb_pkg::*;

  // A run may set the buffer geometry with defines, as it does the detection bound
`ifndef RB_TB_BUFFER_LINES
`define RB_TB_BUFFER_LINES RB_BUFFER_LINES
`endif
`ifndef RB_TB_BUFFER_WAYS
`define RB_TB_BUFFER_WAYS RB_BUFFER_WAYS
`endif
  localparam int unsigned TB_BUFFER_LINES = `RB_TB_BUFFER_LINES;
  localparam int unsigned TB_BUFFER_WAYS = `RB_TB_BUFFER_WAYS;
  localparam int unsigned TB_BUFFER_SETS = TB_BUFFER_LINES / TB_BUFFER_WAYS;

  `include "pdl_rb_base.svh"
  `include "pdl_rb_manager.svh"
  `include "pdl_rb_memory.svh"
  `include "pdl_rb_pins.svh"
  `include "pdl_rb_targets.svh"
  `include "pdl_rb_model.svh"
  `include "pdl_rb_scoreboard.svh"

endpackage
