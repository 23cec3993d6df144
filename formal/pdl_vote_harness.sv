// Voting path: compare matrix, voter and voted AXI path, inputs left free
module pdl_vote_harness
  import pdl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  core_cmp_t   [NUM_CORES-1:0] desk_cmp_i,
    input  entry_mask_t                 cmp_enable_i,
    input  logic                        test_active_i,
    input  logic        [          2:0] test_entry_i,
    input  cmp_vec_t                    test_pattern_i,
    input  vote_ctrl_t                  vote_ctrl_i,
    input  axi_req_t    [NUM_CORES-1:0] core_req_i,
    input  axi_rsp_t    [          1:0] port_rsp_i,
    input  port_stat_t  [          1:0] port_stat_i,
    output axi_req_t                    vote_req_o,
    output req_par_t                    vote_par_o
);

  logic [NUM_ENTRIES-1:0][1:0] pair_q;
  entry_mask_t enable_q;
  logic expect_q;
  logic push;
  slot_t select;
  logic push_n;
  slot_t select_n;

  pdl_compare_matrix u_matrix (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .desk_cmp_i            (desk_cmp_i),
      .seq_cmp_enable_i      (cmp_enable_i),
      .err_cmp_test_active_i (test_active_i),
      .err_cmp_test_entry_i  (test_entry_i),
      .err_cmp_test_pattern_i(test_pattern_i),
      .cmp_pair_comb_o       (),
      .cmp_enable_comb_o     (),
      .cmp_expect_comb_o     (),
      .cmp_pair_q_o          (pair_q),
      .cmp_enable_q_o        (enable_q),
      .cmp_expect_q_o        (expect_q)
  );

  pdl_voter u_voter (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_vote_ctrl_i      (vote_ctrl_i),
      .seq_vote_ctrl_n_i    (~vote_ctrl_i),
      .cmp_vote_pair_i      (pair_q),
      .cmp_vote_enable_i    (enable_q),
      .cmp_vote_expect_i    (expect_q),
      .voter_path_push_o    (push),
      .voter_path_select_o  (select),
      .voter_path_push_n_o  (push_n),
      .voter_path_select_n_o(select_n),
      .voter_err_o          (),
      .voter_err_live_o     (),
      .voter_seq_named_o    (),
      .voter_err_n_o        ()
  );

  pdl_vote_path u_vote_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_vote_ctrl_i      (vote_ctrl_i),
      .desk_vote_cmp_i      (desk_cmp_i),
      .voter_path_push_i    (push),
      .voter_path_select_i  (select),
      .voter_path_push_n_i  (push_n),
      .voter_path_select_n_i(select_n),
      .core_vote_req_i      (core_req_i),
      .regs_vote_win_base_i (WIN_BASE_RESET),
      .vote_port_req_o      (vote_req_o),
      .vote_port_par_o      (vote_par_o),
      .vote_port_ar_win_o   (),
      .vote_port_aw_win_o   (),
      .port_vote_rsp_i      (port_rsp_i),
      .port_vote_stat_i     (port_stat_i),
      .vote_repl_ready_o    (),
      .vote_repl_view_o     (),
      .vote_seq_busy_o      (),
      .vote_err_o           ()
  );

`ifdef FORMAL
  // Reset in the first step only
  logic formal_started_q = 1'b0;

  always_ff @(posedge clk_i) formal_started_q <= 1'b1;

  always_comb assume (rst_ni == formal_started_q);

  // Sequencer contract: members fixed and distinct while the path is active, a member only
  // ever leaves, and so does the owner from its port. The self-test never selects an enabled
  // entry.
  vote_ctrl_t ctrl_q;

  always_ff @(posedge clk_i) ctrl_q <= vote_ctrl_i;

  always_comb begin
    if (vote_ctrl_i.active) begin
      assume (vote_ctrl_i.member[0] != vote_ctrl_i.member[1]);
      assume (vote_ctrl_i.member[0] != vote_ctrl_i.member[2]);
      assume (vote_ctrl_i.member[1] != vote_ctrl_i.member[2]);
    end
    if (formal_started_q && vote_ctrl_i.active && ctrl_q.active) begin
      assume (vote_ctrl_i.member == ctrl_q.member);
      assume ((vote_ctrl_i.live & ~ctrl_q.live) == '0);
      assume (!ctrl_q.port_free || vote_ctrl_i.port_free);
    end
    assume (!(test_active_i && test_entry_i < 3'(NUM_ENTRIES) && cmp_enable_i[test_entry_i]));
  end

  logic [2:0] port_ready;

  // The path takes no ready from a port the owner has left
  assign port_ready = {
    port_rsp_i[vote_ctrl_i.port].aw_ready,
    port_rsp_i[vote_ctrl_i.port].w_ready,
    port_rsp_i[vote_ctrl_i.port].ar_ready
  } & {3{!vote_ctrl_i.port_free}};

  pdl_vote_props u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desk_cmp_i   (desk_cmp_i),
      .ctrl_i       (vote_ctrl_i),
      .aw_push_i    (u_vote_path.u_aw_buffer.push_i && !u_vote_path.u_aw_buffer.clear_i),
      .aw_push_ax_i (u_vote_path.u_aw_buffer.push_payload_i),
      .aw_push_par_i(u_vote_path.u_aw_buffer.push_parity_i),
      .w_push_i     (u_vote_path.u_w_buffer.push_i && !u_vote_path.u_w_buffer.clear_i),
      .w_push_w_i   (u_vote_path.u_w_buffer.push_payload_i),
      .w_push_par_i (u_vote_path.u_w_buffer.push_parity_i),
      .ar_push_i    (u_vote_path.u_ar_buffer.push_i && !u_vote_path.u_ar_buffer.clear_i),
      .ar_push_ax_i (u_vote_path.u_ar_buffer.push_payload_i),
      .ar_push_par_i(u_vote_path.u_ar_buffer.push_parity_i)
  );

  pdl_vote_buffer_props #(
      .PAYLOAD_W(AX_BITS),
      .PARITY_W (AX_PAR_W),
      .WINDOW_EN(1'b1)
  ) u_aw_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (u_vote_path.u_aw_buffer.clear_i),
      .push_i           (u_vote_path.u_aw_buffer.push_i),
      .push_payload_i   (u_vote_path.u_aw_buffer.push_payload_i),
      .push_parity_i    (u_vote_path.u_aw_buffer.push_parity_i),
      .push_window_i    (u_vote_path.u_aw_buffer.push_window_i),
      .head_valid_i     (vote_req_o.aw_valid),
      .head_payload_i   (vote_req_o.aw),
      .head_parity_i    (vote_par_o.aw),
      .head_window_i    (u_vote_path.u_aw_buffer.head_window_o),
      .port_ready_i     (port_ready[2]),
      .write_i          (u_vote_path.u_aw_buffer.write_q),
      .read_i           (u_vote_path.u_aw_buffer.read_q),
      .occupancy_i      (u_vote_path.u_aw_buffer.occupancy_q),
      .entries_i        (u_vote_path.u_aw_buffer.entry_q),
      .head_entry_i     (u_vote_path.u_aw_buffer.head_q),
      .credit_stage_i   (u_vote_path.g_credit[2].u_credit.stage_q),
      .credit_inflight_i(u_vote_path.g_credit[2].u_credit.inflight_q)
  );

  pdl_vote_buffer_props #(
      .PAYLOAD_W(W_BITS),
      .PARITY_W (W_PAR_W)
  ) u_w_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (u_vote_path.u_w_buffer.clear_i),
      .push_i           (u_vote_path.u_w_buffer.push_i),
      .push_payload_i   (u_vote_path.u_w_buffer.push_payload_i),
      .push_parity_i    (u_vote_path.u_w_buffer.push_parity_i),
      .push_window_i    (u_vote_path.u_w_buffer.push_window_i),
      .head_valid_i     (vote_req_o.w_valid),
      .head_payload_i   (vote_req_o.w),
      .head_parity_i    (vote_par_o.w),
      .head_window_i    (u_vote_path.u_w_buffer.head_window_o),
      .port_ready_i     (port_ready[1]),
      .write_i          (u_vote_path.u_w_buffer.write_q),
      .read_i           (u_vote_path.u_w_buffer.read_q),
      .occupancy_i      (u_vote_path.u_w_buffer.occupancy_q),
      .entries_i        (u_vote_path.u_w_buffer.entry_q),
      .head_entry_i     (u_vote_path.u_w_buffer.head_q),
      .credit_stage_i   (u_vote_path.g_credit[1].u_credit.stage_q),
      .credit_inflight_i(u_vote_path.g_credit[1].u_credit.inflight_q)
  );

  pdl_vote_buffer_props #(
      .PAYLOAD_W(AX_BITS),
      .PARITY_W (AX_PAR_W),
      .WINDOW_EN(1'b1)
  ) u_ar_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (u_vote_path.u_ar_buffer.clear_i),
      .push_i           (u_vote_path.u_ar_buffer.push_i),
      .push_payload_i   (u_vote_path.u_ar_buffer.push_payload_i),
      .push_parity_i    (u_vote_path.u_ar_buffer.push_parity_i),
      .push_window_i    (u_vote_path.u_ar_buffer.push_window_i),
      .head_valid_i     (vote_req_o.ar_valid),
      .head_payload_i   (vote_req_o.ar),
      .head_parity_i    (vote_par_o.ar),
      .head_window_i    (u_vote_path.u_ar_buffer.head_window_o),
      .port_ready_i     (port_ready[0]),
      .write_i          (u_vote_path.u_ar_buffer.write_q),
      .read_i           (u_vote_path.u_ar_buffer.read_q),
      .occupancy_i      (u_vote_path.u_ar_buffer.occupancy_q),
      .entries_i        (u_vote_path.u_ar_buffer.entry_q),
      .head_entry_i     (u_vote_path.u_ar_buffer.head_q),
      .credit_stage_i   (u_vote_path.g_credit[0].u_credit.stage_q),
      .credit_inflight_i(u_vote_path.g_credit[0].u_credit.inflight_q)
  );
`endif

endmodule
