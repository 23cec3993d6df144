// One copy of the sequencer state with its own next-state logic and registered decodes
//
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
    output seq_event_t                 event_o
);

  localparam seq_state_t STATE_RESET = '0;
  localparam seq_ctrl_t CTRL_RESET = seq_decode(STATE_RESET);
  localparam seq_state_t STATE_FLIP = COMPLEMENT ? '1 : '0;
  localparam seq_ctrl_t CTRL_FLIP = COMPLEMENT ? '1 : '0;

  seq_state_t stored_state_q;
  seq_ctrl_t  stored_ctrl_q;
  seq_state_t state;
  seq_state_t state_d;
  seq_late_t  late_d;

  assign state = stored_state_q ^ STATE_FLIP;

  pdl_seq_next u_next (
      .state_i             (state),
      .port_seq_win_i      (port_seq_win_i),
      .port_seq_stat_i     (port_seq_stat_i),
      .vote_seq_busy_i     (vote_seq_busy_i),
      .core_seq_exit_i     (core_seq_exit_i),
      .core_seq_rfire_i    (core_seq_rfire_i),
      .plat_seq_reset_req_i(plat_seq_reset_req_i),
      .sync_seq_trigger_i  (sync_seq_trigger_i),
      .regs_seq_cfg_i      (regs_seq_cfg_i),
      .regs_seq_cmd_i      (regs_seq_cmd_i),
      .err_seq_i           (err_seq_i),
      .obs_seq_i           (obs_seq_i),
      .state_o             (state_d),
      .event_o             (event_o),
      .late_o              (late_d),
      // verilator lint_off PINCONNECTEMPTY
      .carried_o           ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // The same step without this cycle's EXIT and R handshakes of the cores, once for each
  // value of the voted path's busy flag. All three arrive late from the pins, so the decode
  // starts from early signals only and the busy flag picks one of two patched decodes.
  seq_state_t [1:0] early_d;
  carried_t   [1:0] early_carried;
  seq_ctrl_t  [1:0] early_ctrl;

  for (genvar busy = 0; busy < 2; busy++) begin : gen_early
    pdl_seq_next u_next_early (
        .state_i             (state),
        .port_seq_win_i      (port_seq_win_i),
        .port_seq_stat_i     (port_seq_stat_i),
        .vote_seq_busy_i     (1'(busy)),
        .core_seq_exit_i     ('0),
        .core_seq_rfire_i    ('0),
        .plat_seq_reset_req_i(plat_seq_reset_req_i),
        .sync_seq_trigger_i  (sync_seq_trigger_i),
        .regs_seq_cfg_i      (regs_seq_cfg_i),
        .regs_seq_cmd_i      (regs_seq_cmd_i),
        .err_seq_i           (err_seq_i),
        .obs_seq_i           (obs_seq_i),
        // verilator lint_off PINCONNECTEMPTY
        .state_o             (early_d[busy]),
        .event_o             (),
        .late_o              (),
        // verilator lint_on PINCONNECTEMPTY
        .carried_o           (early_carried[busy])
    );

    assign early_ctrl[busy] = seq_patch(
        seq_decode_carried(
            early_d[busy], early_carried[busy]
        ),
        early_d[busy],
        early_carried[busy],
        late_d,
        1'(busy)
    );
  end

  seq_ctrl_t ctrl_d;

  assign ctrl_d = vote_seq_busy_i ? early_ctrl[1] : early_ctrl[0];

  // Controls are decoded from the next state, so they change together with the table. The
  // patch adds what this cycle's handshakes change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_state_q <= STATE_RESET ^ STATE_FLIP;
      stored_ctrl_q  <= CTRL_RESET ^ CTRL_FLIP;
    end else begin
      stored_state_q <= state_d ^ STATE_FLIP;
      stored_ctrl_q  <= ctrl_d ^ CTRL_FLIP;
    end
  end

  assign state_o = state;
  assign stored_state_o = stored_state_q;
  assign ctrl_o = stored_ctrl_q ^ CTRL_FLIP;
  assign stored_ctrl_o = stored_ctrl_q;

endmodule
