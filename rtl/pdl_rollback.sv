// Checkpoint and rollback unit of one port, between a lockstep checker's port and the
// interconnect
module pdl_rollback
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES,
    parameter int unsigned BUFFER_LINES   = RB_BUFFER_LINES,
    parameter int unsigned BUFFER_WAYS    = RB_BUFFER_WAYS
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Group side
    input  axi_req_t   frame_rb_req_i,
    output axi_rsp_t   rb_frame_rsp_o,
    // Interconnect side
    output axi_req_t   rb_port_req_o,
    input  axi_rsp_t   port_rb_rsp_i,
    // Checker pins
    input  logic [1:0] frame_rb_lock_i,
    input  logic [1:0] frame_rb_phase_i,
    input  logic [1:0] frame_rb_event_i,
    output logic [1:0] rb_frame_arm_o,
    output logic [1:0] rb_frame_empty_o,
    output axi_addr_t  rb_frame_vector_o,
    // Platform interrupt
    output logic       rb_plat_irq_o,
    // Safety-manager pins
    output logic [1:0] rb_sm_integrity_o,
    output logic [1:0] rb_sm_phase_o,
    // APB
    input  apb_req_t   apb_rb_req_i,
    output apb_rsp_t   rb_apb_rsp_o
);

  // Configuration and register state
  rb_cfg_t regs_cfg;
  rb_status_t regs_front_status;
  logic regs_epoch_err_active;

  // Epoch controller
  rb_epoch_ctrl_t epoch_front_ctrl;
  rb_epoch_stat_t epoch_regs_stat;
  rb_drain_cmd_t epoch_drain_cmd;
  logic epoch_buffer_discard;

  // Front
  rb_front_stat_t front_epoch_stat;
  rb_store_req_t front_buffer_store;
  rb_read_issue_t front_merge_issue;
  logic front_merge_r_ready;
  rb_port_drain_t front_drain_port;

  // Epoch buffer
  logic buffer_front_store_ready;
  rb_store_done_t buffer_front_store_done;
  rb_lookup_rsp_t buffer_merge_lookup;
  logic buffer_drain_ready;
  rb_drain_line_t buffer_drain_line;
  rb_buffer_stat_t buffer_epoch_stat;

  // Merge
  rb_merge_stat_t merge_front_stat;
  rb_r_beat_t merge_front_r;
  rb_lookup_req_t merge_buffer_lookup;
  rb_gen_stat_t merge_gen;

  // Drain
  rb_drain_stat_t drain_epoch_stat;
  rb_drain_req_t drain_buffer_req;
  rb_pass_t drain_merge_pass;
  rb_drain_port_t drain_front_port;
  rb_bus_err_t drain_regs_bus_err;

  // Own errors
  rb_err_vec_t front_regs_err;
  rb_err_vec_t buffer_regs_err;
  rb_err_vec_t merge_regs_err;
  rb_err_vec_t drain_regs_err;
  rb_err_vec_t epoch_regs_err;

  pdl_rb_front #(
      .CONFIRM_CYCLES(CONFIRM_CYCLES)
  ) u_front (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .frame_front_req_i         (frame_rb_req_i),
      .front_frame_rsp_o         (rb_frame_rsp_o),
      .front_port_req_o          (rb_port_req_o),
      .port_front_rsp_i          (port_rb_rsp_i),
      .regs_front_cfg_i          (regs_cfg),
      .regs_front_status_i       (regs_front_status),
      .epoch_front_ctrl_i        (epoch_front_ctrl),
      .front_epoch_stat_o        (front_epoch_stat),
      .front_buffer_store_o      (front_buffer_store),
      .buffer_front_store_ready_i(buffer_front_store_ready),
      .buffer_front_store_done_i (buffer_front_store_done),
      .front_merge_issue_o       (front_merge_issue),
      .merge_front_stat_i        (merge_front_stat),
      .merge_front_r_i           (merge_front_r),
      .front_merge_r_ready_o     (front_merge_r_ready),
      .drain_front_port_i        (drain_front_port),
      .front_drain_port_o        (front_drain_port),
      .front_regs_err_o          (front_regs_err)
  );

  pdl_rb_buffer #(
      .BUFFER_LINES(BUFFER_LINES),
      .BUFFER_WAYS (BUFFER_WAYS)
  ) u_buffer (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .front_buffer_store_i      (front_buffer_store),
      .buffer_front_store_ready_o(buffer_front_store_ready),
      .buffer_front_store_done_o (buffer_front_store_done),
      .merge_buffer_lookup_i     (merge_buffer_lookup),
      .buffer_merge_lookup_o     (buffer_merge_lookup),
      .merge_buffer_gen_i        (merge_gen),
      .drain_buffer_req_i        (drain_buffer_req),
      .buffer_drain_ready_o      (buffer_drain_ready),
      .buffer_drain_line_o       (buffer_drain_line),
      .epoch_buffer_discard_i    (epoch_buffer_discard),
      .buffer_epoch_stat_o       (buffer_epoch_stat),
      .buffer_regs_err_o         (buffer_regs_err)
  );

  pdl_rb_merge u_merge (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .port_merge_r_valid_i (port_rb_rsp_i.r_valid),
      .port_merge_r_i       (port_rb_rsp_i.r),
      .front_merge_issue_i  (front_merge_issue),
      .merge_front_stat_o   (merge_front_stat),
      .merge_front_r_o      (merge_front_r),
      .front_merge_r_ready_i(front_merge_r_ready),
      .merge_buffer_lookup_o(merge_buffer_lookup),
      .buffer_merge_lookup_i(buffer_merge_lookup),
      .merge_gen_o          (merge_gen),
      .drain_merge_pass_i   (drain_merge_pass),
      .merge_regs_err_o     (merge_regs_err)
  );

  pdl_rb_drain u_drain (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .epoch_drain_cmd_i   (epoch_drain_cmd),
      .drain_epoch_stat_o  (drain_epoch_stat),
      .drain_buffer_req_o  (drain_buffer_req),
      .buffer_drain_ready_i(buffer_drain_ready),
      .buffer_drain_line_i (buffer_drain_line),
      .buffer_drain_dirty_i(buffer_epoch_stat.dirty),
      .merge_drain_gen_i   (merge_gen),
      .drain_merge_pass_o  (drain_merge_pass),
      .drain_front_port_o  (drain_front_port),
      .front_drain_port_i  (front_drain_port),
      .port_drain_b_valid_i(port_rb_rsp_i.b_valid),
      .port_drain_b_i      (port_rb_rsp_i.b),
      .regs_drain_cfg_i    (regs_cfg),
      .drain_regs_bus_err_o(drain_regs_bus_err),
      .drain_regs_err_o    (drain_regs_err)
  );

  pdl_rb_epoch #(
      .CONFIRM_CYCLES(CONFIRM_CYCLES)
  ) u_epoch (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .frame_epoch_lock_i     (frame_rb_lock_i),
      .frame_epoch_phase_i    (frame_rb_phase_i),
      .frame_epoch_event_i    (frame_rb_event_i),
      .epoch_frame_arm_o      (rb_frame_arm_o),
      .epoch_frame_empty_o    (rb_frame_empty_o),
      .epoch_sm_integrity_o   (rb_sm_integrity_o),
      .epoch_sm_phase_o       (rb_sm_phase_o),
      .regs_epoch_cfg_i       (regs_cfg),
      .regs_epoch_err_active_i(regs_epoch_err_active),
      .epoch_regs_stat_o      (epoch_regs_stat),
      .epoch_front_ctrl_o     (epoch_front_ctrl),
      .front_epoch_stat_i     (front_epoch_stat),
      .epoch_buffer_discard_o (epoch_buffer_discard),
      .buffer_epoch_stat_i    (buffer_epoch_stat),
      .epoch_drain_cmd_o      (epoch_drain_cmd),
      .drain_epoch_stat_i     (drain_epoch_stat),
      .epoch_regs_err_o       (epoch_regs_err)
  );

  pdl_rb_regs u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_regs_req_i         (apb_rb_req_i),
      .regs_apb_rsp_o         (rb_apb_rsp_o),
      .regs_cfg_o             (regs_cfg),
      .regs_front_status_o    (regs_front_status),
      .regs_epoch_err_active_o(regs_epoch_err_active),
      .regs_plat_irq_o        (rb_plat_irq_o),
      .epoch_regs_stat_i      (epoch_regs_stat),
      .drain_regs_bus_err_i   (drain_regs_bus_err),
      .front_regs_err_i       (front_regs_err),
      .buffer_regs_err_i      (buffer_regs_err),
      .merge_regs_err_i       (merge_regs_err),
      .drain_regs_err_i       (drain_regs_err),
      .epoch_regs_err_i       (epoch_regs_err)
  );

  assign rb_frame_vector_o = regs_cfg.vector;

endmodule
