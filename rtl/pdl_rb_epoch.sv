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
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Frame pins
    input  logic            [1:0] frame_epoch_lock_i,
    input  logic            [1:0] frame_epoch_phase_i,
    input  logic            [1:0] frame_epoch_event_i,
    output logic            [1:0] epoch_frame_arm_o,
    output logic            [1:0] epoch_frame_empty_o,
    // Safety-manager pins
    output logic            [1:0] epoch_sm_integrity_o,
    output logic            [1:0] epoch_sm_phase_o,
    // Registers
    input  rb_cfg_t               regs_epoch_cfg_i,
    input  logic                  regs_epoch_err_active_i,
    output rb_epoch_stat_t        epoch_regs_stat_o,
    // Front
    output rb_epoch_ctrl_t        epoch_front_ctrl_o,
    input  rb_front_stat_t        front_epoch_stat_i,
    // Epoch buffer
    output logic                  epoch_buffer_discard_o,
    input  rb_buffer_stat_t       buffer_epoch_stat_i,
    // Drain
    output rb_drain_cmd_t         epoch_drain_cmd_o,
    input  rb_drain_stat_t        drain_epoch_stat_i,
    // Own errors
    output rb_err_vec_t           epoch_regs_err_o
);

  // Copies
  // Each copy is kept a module of its own, so that synthesis cannot join a register of one
  // copy with its complement in the other and leave the compare with a single flop
  rb_epoch_copy_t   stored_a;
  rb_epoch_copy_t   stored_b;
  rb_epoch_pins_t   pins_a;
  rb_epoch_pins_t   pins_b;
  rb_epoch_report_t report_a;
  rb_epoch_report_t report_b;

  (* keep_hierarchy = "yes" *)
  pdl_rb_epoch_copy #(
      .COMPLEMENT    (1'b0),
      .CONFIRM_CYCLES(CONFIRM_CYCLES)
  ) u_copy_a (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .frame_epoch_lock_i     (frame_epoch_lock_i),
      .frame_epoch_phase_i    (frame_epoch_phase_i),
      .frame_epoch_event_i    (frame_epoch_event_i),
      .regs_epoch_cfg_i       (regs_epoch_cfg_i),
      .regs_epoch_err_active_i(regs_epoch_err_active_i),
      .front_epoch_stat_i     (front_epoch_stat_i),
      .buffer_epoch_stat_i    (buffer_epoch_stat_i),
      .drain_epoch_stat_i     (drain_epoch_stat_i),
      .stored_o               (stored_a),
      .stored_pins_o          (pins_a),
      .report_o               (report_a)
  );

  (* keep_hierarchy = "yes" *)
  pdl_rb_epoch_copy #(
      .COMPLEMENT    (1'b1),
      .CONFIRM_CYCLES(CONFIRM_CYCLES)
  ) u_copy_b (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .frame_epoch_lock_i     (frame_epoch_lock_i),
      .frame_epoch_phase_i    (frame_epoch_phase_i),
      .frame_epoch_event_i    (frame_epoch_event_i),
      .regs_epoch_cfg_i       (regs_epoch_cfg_i),
      .regs_epoch_err_active_i(regs_epoch_err_active_i),
      .front_epoch_stat_i     (front_epoch_stat_i),
      .buffer_epoch_stat_i    (buffer_epoch_stat_i),
      .drain_epoch_stat_i     (drain_epoch_stat_i),
      .stored_o               (stored_b),
      .stored_pins_o          (pins_b),
      .report_o               (report_b)
  );

  // Copy compare: every flop of A against its complement in B, and the reports of A against
  // the inverted ones of B
  localparam int unsigned STATE_W = $bits(rb_epoch_copy_t);
  localparam int unsigned COMPARE_W = STATE_W + $bits(rb_epoch_pins_t) + $bits(rb_epoch_report_t);

  logic [COMPARE_W-1:0] compare_a;
  logic [COMPARE_W-1:0] compare_b;
  logic [COMPARE_W-1:0][1:0] compare_pairs;
  logic [1:0] compare_pair;
  logic copy_error_q;

  assign compare_a = {stored_a, pins_a, report_a};
  assign compare_b = {stored_b, pins_b, ~report_b};

  for (genvar i = 0; i < COMPARE_W; i++) begin : gen_compare_pair
    assign compare_pairs[i] = {compare_a[i], compare_b[i]};
  end

  pdl_two_rail_tree #(
      .NUM_PAIRS(COMPARE_W)
  ) u_compare (
      .pairs_i(compare_pairs),
      .pair_o (compare_pair)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_error_q <= 1'b0;
    end else begin
      copy_error_q <= compare_pair[1] == compare_pair[0];
    end
  end

  // Integrity pair: the phase pair of the next cycle while ERR_STATUS is zero, else 00
  logic [1:0] integrity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrity_q <= 2'b01;
    end else begin
      integrity_q <= {!stored_a.phase, !stored_b.phase} & {2{!regs_epoch_err_active_i}};
    end
  end

  // Pins, one rail from each copy
  assign epoch_frame_arm_o = {stored_a.arm, stored_b.arm};
  assign epoch_frame_empty_o = {stored_a.empty, stored_b.empty};
  assign epoch_sm_phase_o = {stored_a.phase, stored_b.phase};
  assign epoch_sm_integrity_o = integrity_q;

  // Controls, commands and state from the true copy
  assign epoch_front_ctrl_o = stored_a.ctrl;
  assign epoch_buffer_discard_o = stored_a.ctrl.discard;
  assign epoch_drain_cmd_o = stored_a.drain;

  assign epoch_regs_stat_o = '{
          state: stored_a.ctrl.state,
          armed: stored_a.arm,
          revocable: stored_a.ctrl.state == RB_EPOCH_REVOCABLE,
          empty: stored_a.empty,
          count: stored_a.count,
          overflow_seen: stored_a.overflow_seen,
          irrevocable_seen: stored_a.irrevocable_seen,
          commit_done: stored_a.commit_done,
          rollback: stored_a.rollback,
          overflow: report_a.overflow
      };

  // Own errors
  always_comb begin
    epoch_regs_err_o = '0;
    epoch_regs_err_o[RB_ERR_CTRL_EPOCH] = copy_error_q;
    epoch_regs_err_o[RB_ERR_LOCK_CODE] = report_a.lock_code;
    epoch_regs_err_o[RB_ERR_EVENT_CODE] = report_a.event_code;
    epoch_regs_err_o[RB_ERR_PHASE] = report_a.phase;
  end

endmodule
