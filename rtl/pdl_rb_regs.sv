// APB register block of the rollback unit, zero wait states
module pdl_rb_regs
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  apb_req_t       apb_regs_req_i,
    output apb_rsp_t       regs_apb_rsp_o,
    // Configuration, STATUS word and interrupt
    output rb_cfg_t        regs_cfg_o,
    output rb_status_t     regs_front_status_o,
    output logic           regs_epoch_err_active_o,
    output logic           regs_plat_irq_o,
    // Unit state
    input  rb_epoch_stat_t epoch_regs_stat_i,
    input  rb_bus_err_t    drain_regs_bus_err_i,
    // Own errors of each unit
    input  rb_err_vec_t    front_regs_err_i,
    input  rb_err_vec_t    buffer_regs_err_i,
    input  rb_err_vec_t    merge_regs_err_i,
    input  rb_err_vec_t    drain_regs_err_i,
    input  rb_err_vec_t    epoch_regs_err_i
);

endmodule
