// Group sequencer with every input left free
module pdl_lock_harness
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  win_req_t   [NUM_CORES-1:0]      port_win_i,
    input  port_stat_t [NUM_CORES-1:0]      port_stat_i,
    input  logic                            vote_busy_i,
    input  core_mask_t                      core_exit_i,
    input  core_mask_t                      core_rfire_i,
    input  core_mask_t                      reset_req_i,
    input  logic                            trigger_i,
    input  cfg_t                            cfg_i,
    input  cmd_t                            cmd_i,
    input  obs_seq_t                        obs_i,
    input  err_seq_t                        err_i,
    output win_rsp_t   [NUM_CORES-1:0]      win_o,
    output logic       [NUM_CORES-1:0][1:0] lock_o,
    output seq_stat_t                       stat_o
);

  // Requests arrive with their parity, as the ports form it
  logic [NUM_CORES-1:0] port_win_par;

  for (genvar p = 0; p < NUM_CORES; p++) begin : gen_request_parity
    assign port_win_par[p] = win_parity(port_win_i[p]);
  end

  pdl_sequencer u_sequencer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_seq_win_i      (port_win_i),
      .port_seq_win_par_i  (port_win_par),
      .seq_port_win_o      (win_o),
      .port_seq_stat_i     (port_stat_i),
      .vote_seq_busy_i     (vote_busy_i),
      .core_seq_exit_i     (core_exit_i),
      .core_seq_rfire_i    (core_rfire_i),
      .plat_seq_reset_req_i(reset_req_i),
      .sync_seq_trigger_i  (trigger_i),
      .regs_seq_cfg_i      (cfg_i),
      .regs_seq_cmd_i      (cmd_i),
      .obs_seq_i           (obs_i),
      .err_seq_i           (err_i),
      .err_seq_hold_n_i    (~err_i.hold),
      .seq_port_ctrl_o     (),
      .seq_core_ctrl_o     (),
      .seq_vote_ctrl_o     (),
      .seq_vote_ctrl_n_o   (),
      .seq_port_ctrl_par_o (),
      .seq_cmp_enable_o    (),
      .seq_port_lock_o     (lock_o),
      .seq_port_status_o   (),
      .seq_stat_o          (stat_o),
      .seq_err_table_n_o   (),
      .seq_err_o           ()
  );

`ifdef FORMAL
  // Reset in the first step only
  logic formal_started_q = 1'b0;

  always_ff @(posedge clk_i) formal_started_q <= 1'b1;

  always_comb assume (rst_ni == formal_started_q);

  pdl_lock_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lock_i         (lock_o),
      .win_i          (port_win_i),
      .answer_i       (win_o),
      .exit_i         (core_exit_i),
      .isolate_i      (err_i.isolate),
      .release_i      (err_i.safe_release),
      .stat_i         (stat_o),
      .state_a_i      (u_sequencer.state_a),
      .stored_a_i     (u_sequencer.stored_a),
      .stored_b_i     (u_sequencer.stored_b),
      .stored_ctrl_a_i(u_sequencer.stored_ctrl_a),
      .stored_ctrl_b_i(u_sequencer.stored_ctrl_b),
      .ctrl_a_i       (u_sequencer.ctrl_a),
      .stored_hint_a_i(u_sequencer.stored_hint_a),
      .stored_hint_b_i(u_sequencer.stored_hint_b),
      .stored_shake_a_i(u_sequencer.stored_shake_a),
      .stored_shake_b_i(u_sequencer.stored_shake_b)
  );
`endif

endmodule
