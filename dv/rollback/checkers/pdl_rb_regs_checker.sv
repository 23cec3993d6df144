// APB and record assertions of the rollback unit's register block, bound into pdl_rb_regs
// The checker takes whole structs and reads the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module pdl_rb_regs_checker
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input apb_req_t          request,
    input apb_rsp_t          response,
    input rb_err_vec_t       err_status,
    input logic              err_active,
    input logic              first_valid,
    input rb_err_src_e       first_source,
    input logic        [2:0] irq_status,
    input logic        [2:0] irq_enable,
    input logic              irq,
    input rb_status_t        status
);
  timeunit 1ns; timeprecision 1ps;

  logic checking_q;
  logic access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  assign access = request.psel && request.penable;

  // Zero wait states, an error only in the access phase, read data only for a read
  a_pready_high :
  assert property (@(posedge clk_i) disable iff (!checking_q) response.pready);

  a_pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!checking_q) !access |-> !response.pslverr);

  a_prdata_idle_zero :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      !(access && !request.pwrite) |-> response.prdata == '0);

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!checking_q) access |-> !$isunknown(
      {response.prdata, response.pslverr}
  ));

  a_error_zero_data :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      access && response.pslverr |-> response.prdata == '0);

  // Records
  a_err_status_bit0 :
  assert property (@(posedge clk_i) disable iff (!checking_q) !err_status[0]);

  a_err_active :
  assert property (@(posedge clk_i) disable iff (!checking_q) err_active == (err_status != '0));

  a_first_source :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      first_valid |-> first_source != RB_ERR_NONE);

  a_first_after_error :
  assert property (@(posedge clk_i) disable iff (!checking_q) $rose(
      first_valid
  ) |-> err_status[first_source]);

  a_irq_registered :
  assert property (@(posedge clk_i) disable iff (!checking_q) checking_q |=> irq == ($past(
      irq_status & irq_enable
  ) != '0));

  a_status_reserved :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      status.reserved_high == '0 && status.reserved_low == '0);

  a_status_own_error :
  assert property (@(posedge clk_i) disable iff (!checking_q) status.own_error == err_active);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pdl_rb_regs pdl_rb_regs_checker u_rb_regs_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .request     (apb_regs_req_i),
    .response    (regs_apb_rsp_o),
    .err_status  (err_status_q),
    .err_active  (regs_epoch_err_active_o),
    .first_valid (first_valid_q),
    .first_source(first_source_q),
    .irq_status  (irq_status_q),
    .irq_enable  (irq_enable_q),
    .irq         (regs_plat_irq_o),
    .status      (regs_front_status_o)
);
