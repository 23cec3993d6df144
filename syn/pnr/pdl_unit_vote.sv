// Layout unit: the voter and the voted path it pushes into
module pdl_unit_vote
  import pdl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  vote_ctrl_t                         seq_vote_ctrl_i,
    input  logic        [NUM_ENTRIES-1:0][1:0] cmp_vote_pair_i,
    input  entry_mask_t                        cmp_vote_enable_i,
    input  logic                               cmp_vote_expect_i,
    output err_flags_t                         voter_err_o,
    output core_mask_t                         voter_err_live_o,
    output core_mask_t                         voter_seq_named_o,
    input  core_cmp_t   [  NUM_CORES-1:0]      desk_vote_cmp_i,
    input  axi_req_t    [  NUM_CORES-1:0]      core_vote_req_i,
    output axi_req_t                           vote_port_req_o,
    output req_par_t                           vote_port_par_o,
    input  axi_rsp_t    [            1:0]      port_vote_rsp_i,
    input  port_stat_t  [            1:0]      port_vote_stat_i,
    output logic        [            2:0]      vote_repl_ready_o,
    output axi_rsp_t    [  MAX_SLOTS-1:0]      vote_repl_view_o,
    output logic                               vote_seq_busy_o,
    output err_flags_t                         vote_err_o
);

  logic  voter_path_push;
  slot_t voter_path_select;

  pdl_voter u_voter (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_vote_ctrl_i    (seq_vote_ctrl_i),
      .cmp_vote_pair_i    (cmp_vote_pair_i),
      .cmp_vote_enable_i  (cmp_vote_enable_i),
      .cmp_vote_expect_i  (cmp_vote_expect_i),
      .voter_path_push_o  (voter_path_push),
      .voter_path_select_o(voter_path_select),
      .voter_err_o        (voter_err_o),
      .voter_err_live_o   (voter_err_live_o),
      .voter_seq_named_o  (voter_seq_named_o)
  );

  pdl_vote_path u_vote_path (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .seq_vote_ctrl_i    (seq_vote_ctrl_i),
      .desk_vote_cmp_i    (desk_vote_cmp_i),
      .voter_path_push_i  (voter_path_push),
      .voter_path_select_i(voter_path_select),
      .core_vote_req_i    (core_vote_req_i),
      .vote_port_req_o    (vote_port_req_o),
      .vote_port_par_o    (vote_port_par_o),
      .port_vote_rsp_i    (port_vote_rsp_i),
      .port_vote_stat_i   (port_vote_stat_i),
      .vote_repl_ready_o  (vote_repl_ready_o),
      .vote_repl_view_o   (vote_repl_view_o),
      .vote_seq_busy_o    (vote_seq_busy_o),
      .vote_err_o         (vote_err_o)
  );

endmodule
