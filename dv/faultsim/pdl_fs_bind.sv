// Boundary recorders of the fault-simulated units, port order as in their netlists

bind pdl_compare_matrix pdl_fs_probe #(
    .IN_W($bits(
        {
          rst_ni,
          desk_cmp_i,
          seq_cmp_enable_i,
          err_cmp_test_active_i,
          err_cmp_test_entry_i,
          err_cmp_test_pattern_i
        }
    )),
    .OUT_W($bits(
        {
          cmp_pair_comb_o,
          cmp_enable_comb_o,
          cmp_expect_comb_o,
          cmp_pair_q_o,
          cmp_enable_q_o,
          cmp_expect_q_o
        }
    ))
) u_fs_probe (
    .clk_i(clk_i),
    .in_i({
      rst_ni,
      desk_cmp_i,
      seq_cmp_enable_i,
      err_cmp_test_active_i,
      err_cmp_test_entry_i,
      err_cmp_test_pattern_i
    }),
    .out_i({
      cmp_pair_comb_o,
      cmp_enable_comb_o,
      cmp_expect_comb_o,
      cmp_pair_q_o,
      cmp_enable_q_o,
      cmp_expect_q_o
    })
);

bind pdl_voter pdl_fs_probe #(
    .IN_W ($bits({rst_ni, seq_vote_ctrl_i, cmp_vote_pair_i, cmp_vote_enable_i, cmp_vote_expect_i})),
    .OUT_W($bits({voter_path_push_o, voter_path_select_o, voter_err_o, voter_seq_named_o}))
) u_fs_probe (
    .clk_i(clk_i),
    .in_i ({rst_ni, seq_vote_ctrl_i, cmp_vote_pair_i, cmp_vote_enable_i, cmp_vote_expect_i}),
    .out_i({voter_path_push_o, voter_path_select_o, voter_err_o, voter_seq_named_o})
);

bind pdl_sequencer pdl_fs_probe #(
    .IN_W($bits(
        {
          rst_ni,
          port_seq_win_i,
          port_seq_win_par_i,
          port_seq_stat_i,
          vote_seq_busy_i,
          core_seq_exit_i,
          core_seq_rfire_i,
          plat_seq_reset_req_i,
          sync_seq_trigger_i,
          regs_seq_cfg_i,
          regs_seq_cmd_i,
          obs_seq_i,
          err_seq_i
        }
    )),
    .OUT_W($bits(
        {
          seq_port_win_o,
          seq_port_ctrl_o,
          seq_core_ctrl_o,
          seq_vote_ctrl_o,
          seq_cmp_enable_o,
          seq_port_lock_o,
          seq_port_status_o,
          seq_stat_o,
          seq_err_o
        }
    ))
) u_fs_probe (
    .clk_i(clk_i),
    .in_i({
      rst_ni,
      port_seq_win_i,
      port_seq_win_par_i,
      port_seq_stat_i,
      vote_seq_busy_i,
      core_seq_exit_i,
      core_seq_rfire_i,
      plat_seq_reset_req_i,
      sync_seq_trigger_i,
      regs_seq_cfg_i,
      regs_seq_cmd_i,
      obs_seq_i,
      err_seq_i
    }),
    .out_i({
      seq_port_win_o,
      seq_port_ctrl_o,
      seq_core_ctrl_o,
      seq_vote_ctrl_o,
      seq_cmp_enable_o,
      seq_port_lock_o,
      seq_port_status_o,
      seq_stat_o,
      seq_err_o
    })
);

bind pdl_firewall pdl_fs_probe #(
    .IN_W($bits(
        {rst_ni, regs_fw_cfg_i, regs_fw_commit_i, seq_fw_boundary_i, seq_fw_group_exists_i}
    )),
    .OUT_W($bits({fw_active_o, fw_refuse_all_o, fw_stat_o, fw_err_o}))
) u_fs_probe (
    .clk_i(clk_i),
    .in_i ({rst_ni, regs_fw_cfg_i, regs_fw_commit_i, seq_fw_boundary_i, seq_fw_group_exists_i}),
    .out_i({fw_active_o, fw_refuse_all_o, fw_stat_o, fw_err_o})
);

bind pdl_fw_stage pdl_fs_probe #(
    .IN_W($bits(
        {
          rst_ni,
          flush_i,
          in_valid_i,
          in_ax_i,
          in_par_i,
          in_window_i,
          out_ready_i,
          fw_active_i,
          fw_refuse_all_i
        }
    )),
    .OUT_W($bits(
        {
          in_ready_o,
          out_valid_o,
          out_ax_o,
          out_par_o,
          out_window_o,
          allow_t_o,
          allow_c_o,
          busy_o,
          err_copy_o
        }
    ))
) u_fs_probe (
    .clk_i(clk_i),
    .in_i({
      rst_ni,
      flush_i,
      in_valid_i,
      in_ax_i,
      in_par_i,
      in_window_i,
      out_ready_i,
      fw_active_i,
      fw_refuse_all_i
    }),
    .out_i({
      in_ready_o,
      out_valid_o,
      out_ax_o,
      out_par_o,
      out_window_o,
      allow_t_o,
      allow_c_o,
      busy_o,
      err_copy_o
    })
);

// Frame ports that show the effect of a fault and its detection
bind pdl_frame pdl_fs_probe #(
    .IN_W (1),
    .PORTS(1'b1),
    .OUT_W($bits(frame_port_req_o))
) u_fs_port_req (
    .clk_i(clk_i),
    .in_i (rst_ni),
    .out_i(frame_port_req_o)
);

bind pdl_frame pdl_fs_probe #(
    .IN_W (1),
    .PORTS(1'b1),
    .OUT_W($bits(frame_core_rsp_o))
) u_fs_core_rsp (
    .clk_i(clk_i),
    .in_i (rst_ni),
    .out_i(frame_core_rsp_o)
);

bind pdl_frame pdl_fs_probe #(
    .IN_W(1),
    .PORTS(1'b1),
    .OUT_W($bits(
        {frame_sm_phase_o, frame_sm_lock_o, frame_sm_integrity_o, frame_sm_availability_o}
    ))
) u_fs_sm_pins (
    .clk_i(clk_i),
    .in_i (rst_ni),
    .out_i({frame_sm_phase_o, frame_sm_lock_o, frame_sm_integrity_o, frame_sm_availability_o})
);
