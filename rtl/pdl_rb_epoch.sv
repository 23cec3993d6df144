// Epoch controller of the rollback unit. It decodes the lock and error-event pairs, keeps
// the epoch state, the confirmation and arm-settle counts and the rollback count, starts
// the drains and drives the arm, empty, integrity and phase pairs. The state is held twice,
// the second copy in complement form, and the copies are compared in every cycle.
module pdl_rb_epoch
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Frame pins
    input  logic [1:0]      frame_epoch_lock_i,
    input  logic [1:0]      frame_epoch_phase_i,
    input  logic [1:0]      frame_epoch_event_i,
    output logic [1:0]      epoch_frame_arm_o,
    output logic [1:0]      epoch_frame_empty_o,
    // Safety-manager pins
    output logic [1:0]      epoch_sm_integrity_o,
    output logic [1:0]      epoch_sm_phase_o,
    // Registers
    input  rb_cfg_t         regs_epoch_cfg_i,
    input  logic            regs_epoch_err_active_i,
    output rb_epoch_stat_t  epoch_regs_stat_o,
    // Front
    output rb_epoch_ctrl_t  epoch_front_ctrl_o,
    input  rb_front_stat_t  front_epoch_stat_i,
    // Epoch buffer
    output logic            epoch_buffer_discard_o,
    input  rb_buffer_stat_t buffer_epoch_stat_i,
    // Drain
    output rb_drain_cmd_t   epoch_drain_cmd_o,
    input  rb_drain_stat_t  drain_epoch_stat_i,
    // Own errors
    output rb_err_vec_t     epoch_regs_err_o
);

endmodule
