// One copy of the sequencer state with its own next-state logic and registered decodes
//
// The cores' EXIT and R handshakes are registered here and applied in the next cycle, to the
// state and controls registered without them, so that the next-state logic starts from flops.
// The complement copy stores every state and control bit inverted, so a stuck flop in either
// copy shows as a pair of equal rails at the two-rail compare in the sequencer top.
module pdl_seq_copy
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
#(
    parameter bit COMPLEMENT = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  win_req_t   [NUM_CORES-1:0] port_seq_win_i,
    input  port_stat_t [NUM_CORES-1:0] port_seq_stat_i,
    input  logic                       vote_seq_busy_i,
    input  core_mask_t                 core_seq_exit_i,
    input  core_mask_t                 core_seq_rfire_i,
    input  core_mask_t                 plat_seq_reset_req_i,
    input  logic                       sync_seq_trigger_i,
    input  cfg_t                       regs_seq_cfg_i,
    input  cmd_t                       regs_seq_cmd_i,
    input  obs_seq_t                   obs_seq_i,
    input  err_seq_t                   err_seq_i,
    output seq_state_t                 state_o,
    output seq_state_t                 stored_state_o,
    output seq_ctrl_t                  ctrl_o,
    output seq_ctrl_t                  stored_ctrl_o,
    output seq_hint_t                  stored_hint_o,
    output core_mask_t [1:0]           stored_shake_o,
    output seq_event_t                 event_o,
    output logic                       dissolved_o,
    output core_mask_t                 warm_reset_d_o,
    output core_mask_t                 tail_hold_d_o
);

  localparam seq_state_t STATE_RESET = '0;
  localparam seq_ctrl_t CTRL_RESET = seq_decode(STATE_RESET);
  localparam seq_state_t STATE_FLIP = COMPLEMENT ? '1 : '0;
  localparam seq_ctrl_t CTRL_FLIP = COMPLEMENT ? '1 : '0;
  localparam seq_hint_t HINT_FLIP = COMPLEMENT ? '1 : '0;
  localparam core_mask_t MASK_FLIP = COMPLEMENT ? '1 : '0;

  seq_state_t stored_state_q;
  seq_ctrl_t  stored_ctrl_q;
  seq_hint_t  stored_hint_q;
  core_mask_t stored_exit_q;
  core_mask_t stored_rfire_q;

  // Last cycle's handshakes on the registered state
  seq_state_t early;
  seq_hint_t  hint;
  core_mask_t exits;
  core_mask_t rfires;
  seq_late_t  late;
  seq_state_t state;

  assign early  = stored_state_q ^ STATE_FLIP;
  assign hint   = stored_hint_q ^ HINT_FLIP;
  assign exits  = stored_exit_q ^ MASK_FLIP;
  assign rfires = stored_rfire_q ^ MASK_FLIP;
  assign late   = seq_late_of(early, hint, exits, rfires);
  assign state  = seq_apply(early, hint, late, exits);

  // This cycle
  seq_state_t state_d;
  seq_hint_t  hint_d;
  carried_t   carried_d;

  pdl_seq_next u_next (
      .state_i             (state),
      .port_seq_win_i      (port_seq_win_i),
      .port_seq_stat_i     (port_seq_stat_i),
      .vote_seq_busy_i     (vote_seq_busy_i),
      .core_seq_exit_i     (core_seq_exit_i),
      .plat_seq_reset_req_i(plat_seq_reset_req_i),
      .sync_seq_trigger_i  (sync_seq_trigger_i),
      .regs_seq_cfg_i      (regs_seq_cfg_i),
      .regs_seq_cmd_i      (regs_seq_cmd_i),
      .err_seq_i           (err_seq_i),
      .obs_seq_i           (obs_seq_i),
      .state_o             (state_d),
      .event_o             (event_o),
      .hint_o              (hint_d),
      .carried_o           (carried_d)
  );

  // Controls are decoded from the next state without the handshakes, and patched with what
  // they change once they come out of the registers
  seq_ctrl_t ctrl_d;

  assign ctrl_d = seq_decode_carried(state_d, carried_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_state_q <= STATE_RESET ^ STATE_FLIP;
      stored_ctrl_q  <= CTRL_RESET ^ CTRL_FLIP;
      stored_hint_q  <= HINT_FLIP;
      stored_exit_q  <= MASK_FLIP;
      stored_rfire_q <= MASK_FLIP;
    end else begin
      stored_state_q <= state_d ^ STATE_FLIP;
      stored_ctrl_q  <= ctrl_d ^ CTRL_FLIP;
      stored_hint_q  <= hint_d ^ HINT_FLIP;
      stored_exit_q  <= core_seq_exit_i ^ MASK_FLIP;
      stored_rfire_q <= core_seq_rfire_i ^ MASK_FLIP;
    end
  end

  // Core warm reset and tail hold of the next cycle, for the top's output flops. They take
  // this cycle's R handshakes as the patch will take them from the registers, so the flops
  // keep the patched controls' timing. A member due in the exit tail is decoded as out of
  // reset, so a release only adds the platform's hold, after the decode, and clears the tail
  // hold.
  core_mask_t leaving_d;

  always_comb begin
    leaving_d = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (hint_d.tail[g]) leaving_d = leaving_d | (hint_d.due[g] & core_seq_rfire_i);
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      warm_reset_d_o[c] = ctrl_d.core[c].warm_reset || (leaving_d[c] && state_d.held[c]);
      tail_hold_d_o[c] = ctrl_d.core[c].tail_hold && !leaving_d[c];
    end
  end

  assign state_o = state;
  assign stored_state_o = stored_state_q;
  assign ctrl_o = seq_patch(stored_ctrl_q ^ CTRL_FLIP, early, carried_of(early), late);
  assign stored_ctrl_o = stored_ctrl_q;
  assign stored_hint_o = stored_hint_q;
  assign stored_shake_o = {stored_exit_q, stored_rfire_q};
  assign dissolved_o = late.dissolving != '0;

endmodule
