// Assertions of the epoch controller, bound into pdl_rb_epoch: the two copies, the pin
// encodings and the consistency of its controls
// The checker takes whole structs and reads the fields its properties need, and it samples
// the unit's reset on the clock to check what the unit drives during reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module pdl_rb_epoch_checker
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input rb_epoch_copy_t        stored_a,
    input rb_epoch_copy_t        stored_b,
    input rb_epoch_pins_t        pins_a,
    input rb_epoch_pins_t        pins_b,
    input logic            [1:0] arm,
    input logic            [1:0] empty,
    input logic            [1:0] integrity,
    input logic            [1:0] phase,
    input rb_cfg_t               cfg,
    input logic                  err_active,
    input rb_epoch_ctrl_t        ctrl,
    input rb_front_stat_t        front_stat,
    input rb_buffer_stat_t       buffer_stat,
    input rb_drain_cmd_t         drain_cmd,
    input rb_err_vec_t           errors
);
  timeunit 1ns; timeprecision 1ps;

  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  // Copies
  a_copies_complement :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      stored_a == ~stored_b && pins_a == ~pins_b);

  a_no_copy_error :
  assert property (@(posedge clk_i) disable iff (!checking_q) !errors[RB_ERR_CTRL_EPOCH]);

  // Pins in reset, from the first edge under reset, which resets a register whose reset
  // was low from time zero
  logic reset_edge_q;

  always_ff @(posedge clk_i) reset_edge_q <= !rst_ni;

  a_pins_in_reset :
  assert property (@(posedge clk_i) !rst_ni && reset_edge_q
      |-> arm == 2'b01 && empty == 2'b10 && integrity == 2'b01 && phase == 2'b01);

  // Pin encodings: static pairs, the alternating phase pair, and the integrity pair equal
  // to the phase pair while ERR_STATUS was zero in the cycle before, else 00
  a_arm_code :
  assert property (@(posedge clk_i) disable iff (!checking_q) arm == 2'b10 || arm == 2'b01);

  a_empty_code :
  assert property (@(posedge clk_i) disable iff (!checking_q) empty == 2'b10 || empty == 2'b01);

  a_phase_code :
  assert property (@(posedge clk_i) disable iff (!checking_q) phase[1] != phase[0]);

  a_phase_alternates :
  assert property (@(posedge clk_i) disable iff (!checking_q) checking_q |=> phase != $past(phase));

  a_integrity_code :
  assert property (@(posedge clk_i) disable iff (!checking_q) integrity == ($past(
      err_active
  ) ? 2'b00 : phase));

  // Arming: only in REVOCABLE or COMMIT, with ARM_EN set, no own error and the count below
  // the limit, one cycle before
  a_armed_state :
  assert property (@(posedge clk_i) disable iff (!checking_q) arm == 2'b10 |-> $past(
      ctrl.state == RB_EPOCH_REVOCABLE || ctrl.state == RB_EPOCH_COMMIT
  ));

  a_armed_allowed :
  assert property (@(posedge clk_i) disable iff (!checking_q) arm == 2'b10 |-> $past(
      cfg.arm_enable && !err_active && stored_a.count < cfg.limit
  ));

  // Controls
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.state inside {RB_EPOCH_FREE, RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE, RB_EPOCH_COMMIT,
                         RB_EPOCH_FORCE, RB_EPOCH_DISCARD, RB_EPOCH_UNLOCK});

  a_path_follows_state :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.locked_path == (ctrl.state != RB_EPOCH_FREE));

  a_sink_states :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.sink |-> ctrl.state == RB_EPOCH_DISCARD || ctrl.state == RB_EPOCH_UNLOCK);

  a_discard_sinks :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.state == RB_EPOCH_DISCARD |-> ctrl.sink);

  a_writes_held :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.state == RB_EPOCH_COMMIT || ctrl.state == RB_EPOCH_FORCE |-> ctrl.hold_write);

  a_unlock_holds :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.state == RB_EPOCH_UNLOCK |-> ctrl.hold);

  a_stable_states :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.stable |-> ctrl.state == RB_EPOCH_FIXED || ctrl.state == RB_EPOCH_REVOCABLE
      || ctrl.state == RB_EPOCH_UNLOCK);

  a_release_states :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.release_read || ctrl.release_write
      |-> ctrl.state != RB_EPOCH_REVOCABLE && ctrl.state != RB_EPOCH_DISCARD
      && ctrl.state != RB_EPOCH_FREE);

  // An irrevocable write follows every older write's beats into memory, and a forced drain
  // waits for them unless an overflow holds them back
  logic older_stored_q;
  logic older_handed_q;
  logic release_write_q;

  always_ff @(posedge clk_i) begin
    older_stored_q <= !front_stat.older_owed && !front_stat.store_pending && !buffer_stat.dirty &&
        !buffer_stat.wait_clean;
    older_handed_q <= !front_stat.older_owed || buffer_stat.overflow;
    release_write_q <= ctrl.release_write;
  end

  a_release_write_behind_older :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.release_write && !release_write_q |-> older_stored_q);

  a_release_not_armed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.release_read || ctrl.release_write |-> arm != 2'b10);

  a_discard_pulse :
  assert property (@(posedge clk_i) disable iff (!checking_q) ctrl.discard |=> !ctrl.discard);

  a_discard_states :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.discard |-> ctrl.state == RB_EPOCH_DISCARD || ctrl.state == RB_EPOCH_UNLOCK);

  a_answer_pulse :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.commit_answer |=> !ctrl.commit_answer);

  a_answer_error_with_answer :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.commit_error |-> ctrl.commit_answer);

  // Drains: one pass at a time, from the states that drain
  a_start_states :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      drain_cmd.start |-> ctrl.state == RB_EPOCH_COMMIT || ctrl.state == RB_EPOCH_FORCE
      || ctrl.state == RB_EPOCH_UNLOCK);

  a_start_kind :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      drain_cmd.start |-> (drain_cmd.kind == RB_DRAIN_COMMIT) == (ctrl.state == RB_EPOCH_COMMIT)
      && (drain_cmd.kind == RB_DRAIN_FORCE) == (ctrl.state == RB_EPOCH_FORCE));

  a_force_start_behind_older :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      drain_cmd.start && drain_cmd.kind == RB_DRAIN_FORCE |-> older_handed_q);

  a_start_alone :
  assert property (@(posedge clk_i) disable iff (!checking_q) drain_cmd.start |=> !drain_cmd.start);

  a_no_discard_in_pass :
  assert property (@(posedge clk_i) disable iff (!checking_q) ctrl.discard |-> !stored_a.pass);

  // The count and the limit
  a_count_free :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ctrl.state == RB_EPOCH_FREE |-> stored_a.count == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind pdl_rb_epoch pdl_rb_epoch_checker u_rb_epoch_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .stored_a   (stored_a),
    .stored_b   (stored_b),
    .pins_a     (pins_a),
    .pins_b     (pins_b),
    .arm        (epoch_frame_arm_o),
    .empty      (epoch_frame_empty_o),
    .integrity  (epoch_sm_integrity_o),
    .phase      (epoch_sm_phase_o),
    .cfg        (regs_epoch_cfg_i),
    .err_active (regs_epoch_err_active_i),
    .ctrl       (epoch_front_ctrl_o),
    .front_stat (front_epoch_stat_i),
    .buffer_stat(buffer_epoch_stat_i),
    .drain_cmd  (epoch_drain_cmd_o),
    .errors     (epoch_regs_err_o)
);
