// Types and helpers shared by the voted path testbench
package vote_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  // Traffic of one member; all members of a run get the same settings and seed
  typedef struct packed {
    logic [15:0] reads;
    logic [15:0] writes;
    logic [6:0]  ar_percent;
    logic [6:0]  aw_percent;
    logic [6:0]  valid_percent;
    logic [6:0]  r_ready_percent;
    logic [6:0]  b_ready_percent;
    logic [3:0]  aw_delay;
    logic [2:0]  max_len;
  } member_cfg_t;

  typedef enum logic [1:0] {
    FAULT_NONE    = 2'd0,
    FAULT_CORRUPT = 2'd1,
    FAULT_STRAY   = 2'd2
  } fault_kind_e;

  // Output fault of one member, in the member's own cycles
  typedef struct packed {
    fault_kind_e kind;
    logic [15:0] cycle;
    logic [7:0]  length;
    logic [1:0]  flip;
  } fault_t;

  typedef enum logic [1:0] {
    PORT_READY_ALWAYS = 2'd0,
    PORT_READY_RANDOM = 2'd1,
    PORT_READY_STALL  = 2'd2
  } port_ready_e;

  typedef struct packed {
    port_ready_e mode;
    logic [6:0]  ready_percent;
    logic [7:0]  stall_cycles;
    logic [3:0]  delay_max;
  } port_cfg_t;

  function automatic logic [31:0] xorshift(logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic percent_hit(logic [31:0] draw, logic [6:0] percent);
    return (draw % 100) < 32'(percent);
  endfunction

endpackage
