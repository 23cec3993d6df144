// APB and command assertions, bound into every pdl_regs instance
module pdl_regs_checker
  import pdl_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     psel,
    input logic     penable,
    input logic     pwrite,
    input apb_rsp_t response,
    input cmd_t     command
);
  timeunit 1ns;
  timeprecision 1ps;

  // Checks start one cycle after reset, so that no property reads rst_ni as data
  logic checking_q;
  logic access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  assign access = psel && penable;

  a_pready_high :
  assert property (@(posedge clk_i) disable iff (!checking_q) response.pready);

  a_prdata_known :
  assert property (@(posedge clk_i) disable iff (!checking_q) access && !pwrite |-> !$isunknown(
      response.prdata
  ));

  a_pslverr_known :
  assert property (@(posedge clk_i) disable iff (!checking_q) access |-> !$isunknown(
      response.pslverr
  ));

  a_pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!checking_q) !access |-> !response.pslverr);

  // A transfer takes two cycles, so a command is never high in two cycles running
  a_command_pulse :
  assert property (@(posedge clk_i) disable iff (!checking_q) command != '0 |=> command == '0);

  a_command_after_access :
  assert property (@(posedge clk_i) disable iff (!checking_q) command != '0 |-> $past(
      access && pwrite
  ));

endmodule

bind pdl_regs pdl_regs_checker u_pdl_regs_checker (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .psel    (apb_regs_req_i.psel),
    .penable (apb_regs_req_i.penable),
    .pwrite  (apb_regs_req_i.pwrite),
    .response(regs_apb_rsp_o),
    .command (regs_cmd_o)
);
