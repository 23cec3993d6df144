// Triple detection path: deskew, compare matrix, voter and error unit, inputs left free
module pdl_triple_harness
  import pdl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  core_out_t   [NUM_CORES-1:0]      core_out_i,
    input  core_ctrl_t  [NUM_CORES-1:0]      core_ctrl_i,
    input  entry_mask_t                      cmp_enable_i,
    input  vote_ctrl_t                       vote_ctrl_i,
    input  err_flags_t  [          5:0]      unit_flags_i,
    input  seq_stat_t                        seq_stat_i,
    input  cfg_t                             cfg_i,
    input  cmd_t                             cmd_i,
    input  win_req_t    [NUM_CORES-1:0]      port_win_i,
    output logic        [NUM_CORES-1:0][1:0] integrity_o,
    output logic        [NUM_CORES-1:0][1:0] availability_o
);

  core_cmp_t [NUM_CORES-1:0] desk_cmp;
  logic test_active;
  logic [2:0] test_entry;
  cmp_vec_t test_pattern;

  logic [NUM_ENTRIES-1:0][1:0] pair_comb;
  entry_mask_t enable_comb;
  logic expect_comb;
  logic [NUM_ENTRIES-1:0][1:0] pair_q;
  entry_mask_t enable_q;
  logic expect_q;

  err_flags_t voter_err;
  core_mask_t voter_live;
  core_mask_t voter_named;
  voter_rail_t voter_rail;

  pdl_deskew u_deskew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_desk_out_i(core_out_i),
      .seq_desk_ctrl_i(core_ctrl_i),
      .desk_port_par_o(),
      .desk_cmp_o     (desk_cmp)
  );

  pdl_compare_matrix u_matrix (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .desk_cmp_i            (desk_cmp),
      .seq_cmp_enable_i      (cmp_enable_i),
      .err_cmp_test_active_i (test_active),
      .err_cmp_test_entry_i  (test_entry),
      .err_cmp_test_pattern_i(test_pattern),
      .cmp_pair_comb_o       (pair_comb),
      .cmp_enable_comb_o     (enable_comb),
      .cmp_expect_comb_o     (expect_comb),
      .cmp_pair_q_o          (pair_q),
      .cmp_enable_q_o        (enable_q),
      .cmp_expect_q_o        (expect_q)
  );

  // Copy B of the sequencer agrees with copy A
  pdl_voter u_voter (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_vote_ctrl_i      (vote_ctrl_i),
      .seq_vote_ctrl_n_i    (~vote_ctrl_i),
      .cmp_vote_pair_i      (pair_q),
      .cmp_vote_enable_i    (enable_q),
      .cmp_vote_expect_i    (expect_q),
      .voter_path_push_o    (),
      .voter_path_select_o  (),
      .voter_path_push_n_o  (),
      .voter_path_select_n_o(),
      .voter_err_o          (voter_err),
      .voter_err_live_o     (voter_live),
      .voter_seq_named_o    (voter_named),
      .voter_err_n_o        (voter_rail)
  );

  pdl_error u_error (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmp_err_pair_i        (pair_comb),
      .cmp_err_enable_i      (enable_comb),
      .cmp_err_expect_i      (expect_comb),
      .cmp_err_pair_q_i      (pair_q),
      .cmp_err_enable_q_i    (enable_q),
      .cmp_err_expect_q_i    (expect_q),
      .repl_err_i            (unit_flags_i[0]),
      .port_err_i            (unit_flags_i[1]),
      .voter_err_i           (voter_err),
      .vote_err_i            (unit_flags_i[2]),
      .seq_err_i             (unit_flags_i[3]),
      .obs_err_i             (unit_flags_i[4]),
      .fw_err_i              (unit_flags_i[5]),
      .voter_err_named_i     (voter_named),
      .voter_err_live_i      (voter_live),
      .voter_err_n_i         (voter_rail),
      .seq_err_stat_i        (seq_stat_i),
      .seq_err_table_n_i     (~seq_stat_i.table_q),
      .regs_err_cfg_i        (cfg_i),
      .regs_err_cmd_i        (cmd_i),
      .port_err_win_i        (port_win_i),
      .err_port_win_o        (),
      .err_port_hold_o       (),
      .err_port_hold_n_o     (),
      .err_seq_o             (),
      .err_seq_hold_n_o      (),
      .err_cmp_test_active_o (test_active),
      .err_cmp_test_entry_o  (test_entry),
      .err_cmp_test_pattern_o(test_pattern),
      .err_sm_integrity_o    (integrity_o),
      .err_sm_availability_o (availability_o),
      .err_sm_phase_o        (),
      .err_phase_o           (),
      .err_stat_o            ()
  );

`ifdef FORMAL
  // Reset in the first step only
  logic formal_started_q = 1'b0;

  always_ff @(posedge clk_i) formal_started_q <= 1'b1;

  always_comb assume (rst_ni == formal_started_q);

  // Sequencer contract: the members of an active voted path are three distinct cores, and the
  // comparator self-test never selects an enabled entry
  always_comb begin
    if (vote_ctrl_i.active) begin
      assume (vote_ctrl_i.member[0] != vote_ctrl_i.member[1]);
      assume (vote_ctrl_i.member[0] != vote_ctrl_i.member[2]);
      assume (vote_ctrl_i.member[1] != vote_ctrl_i.member[2]);
    end
    assume (!(test_active && test_entry < 3'(NUM_ENTRIES) && cmp_enable_i[test_entry]));
  end

`ifdef TRIPLE_FLUSHED
  // The voted path flushed in every cycle, as in a quiesce or safe state
  always_comb assume (vote_ctrl_i.flush);
`endif

  pdl_triple_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_out_i    (core_out_i),
      .core_ctrl_i   (core_ctrl_i),
      .desk_cmp_i    (desk_cmp),
      .enable_i      (cmp_enable_i),
      .vote_ctrl_i   (vote_ctrl_i),
      .table_i       (seq_stat_i.table_q),
      .named_i       (u_voter.u_select.named_o),
      .mask_i        (u_voter.u_select.mask_o),
      .integrity_i   (integrity_o),
      .availability_i(availability_o)
  );
`endif

endmodule
