// Subordinate side of the rollback unit. A free port passes through a registered 2:1
// select with a gated ready. A locked port's requests are registered, sorted into
// buffered writes, passed reads, irrevocable accesses and window accesses, and answered
// in the order the local-answer rule gives; irrevocable accesses wait in a confirmation
// delay line until the epoch controller releases them.
module pdl_rb_front
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Group side
    input  axi_req_t       frame_front_req_i,
    output axi_rsp_t       front_frame_rsp_o,
    // Manager port
    output axi_req_t       front_port_req_o,
    input  axi_rsp_t       port_front_rsp_i,
    // Configuration and STATUS word
    input  rb_cfg_t        regs_front_cfg_i,
    input  rb_status_t     regs_front_status_i,
    // Epoch controller
    input  rb_epoch_ctrl_t epoch_front_ctrl_i,
    output rb_front_stat_t front_epoch_stat_o,
    // Epoch buffer stores
    output rb_store_req_t  front_buffer_store_o,
    input  logic           buffer_front_store_ready_i,
    input  rb_store_done_t buffer_front_store_done_i,
    // Read tracker and merged R beats
    output rb_read_issue_t front_merge_issue_o,
    input  rb_merge_stat_t merge_front_stat_i,
    input  rb_r_beat_t     merge_front_r_i,
    output logic           front_merge_r_ready_o,
    // Drain writes
    input  rb_drain_port_t drain_front_port_i,
    output rb_port_drain_t front_drain_port_o,
    // Own errors
    output rb_err_vec_t    front_regs_err_o
);

endmodule
