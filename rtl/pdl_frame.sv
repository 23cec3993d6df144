// Porpoise-DCLS lockstep frame, top level
//
// The frame sits between four cores and their four AXI4 ports and runs the cores alone, as
// lockstep pairs or as a voted triple. This module only wires the units together and holds the
// platform line synchronizers.
module pdl_frame
  import pdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core side
    input  axi_req_t   [NUM_CORES-1:0]       core_frame_req_i,
    output axi_rsp_t   [NUM_CORES-1:0]       frame_core_rsp_o,
    input  core_mask_t                       core_frame_halted_i,
    input  core_mask_t                       core_frame_wfi_i,
    output core_mask_t                       frame_core_reset_o,
    output core_mask_t                       frame_core_halt_req_o,
    output core_mask_t                       frame_core_meip_o,
    output core_mask_t                       frame_core_mtip_o,
    output core_mask_t                       frame_core_msip_o,
    output axi_addr_t  [NUM_CORES-1:0]       frame_core_reset_vector_o,
    output logic       [NUM_CORES-1:0][63:0] frame_core_hart_id_o,

    // Port side
    output axi_req_t [NUM_CORES-1:0] frame_port_req_o,
    input  axi_rsp_t [NUM_CORES-1:0] port_frame_rsp_i,

    // Platform
    input core_mask_t                       plat_frame_meip_i,
    input core_mask_t                       plat_frame_mtip_i,
    input core_mask_t                       plat_frame_msip_i,
    input core_mask_t                       plat_frame_halt_req_i,
    input core_mask_t                       plat_frame_reset_req_i,
    input axi_addr_t  [NUM_CORES-1:0]       plat_frame_reset_vector_i,
    input logic       [NUM_CORES-1:0][63:0] plat_frame_hart_id_i,
    input logic                             plat_frame_join_trigger_i,

    // Safety manager
    output logic [NUM_CORES-1:0][1:0] frame_sm_integrity_o,
    output logic [NUM_CORES-1:0][1:0] frame_sm_availability_o,
    output logic [NUM_CORES-1:0][1:0] frame_sm_lock_o,
    output logic [          1:0]      frame_sm_phase_o,

    // Configuration
    input  apb_req_t apb_frame_req_i,
    output apb_rsp_t frame_apb_rsp_o
);

  // Platform line synchronizers
  core_mask_t sync_meip;
  core_mask_t sync_mtip;
  core_mask_t sync_msip;
  logic sync_seq_trigger;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_irq_sync
    pdl_sync u_sync_meip (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(plat_frame_meip_i[core]),
        .sync_o (sync_meip[core])
    );

    pdl_sync u_sync_mtip (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(plat_frame_mtip_i[core]),
        .sync_o (sync_mtip[core])
    );

    pdl_sync u_sync_msip (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(plat_frame_msip_i[core]),
        .sync_o (sync_msip[core])
    );
  end

  pdl_sync u_sync_trigger (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(plat_frame_join_trigger_i),
      .sync_o (sync_seq_trigger)
  );

  // Warm reset request stage
  // The request fans out through the sequencer's window answers into every port, so we
  // register it here before any logic sees it, which adds a cycle to every warm reset.
  core_mask_t plat_seq_reset_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plat_seq_reset_req_q <= '0;
    end else begin
      plat_seq_reset_req_q <= plat_frame_reset_req_i;
    end
  end

  // Unit interconnect
  cfg_t regs_cfg;
  cmd_t regs_cmd;
  seq_stat_t seq_stat;
  group_table_t seq_err_table_n;
  err_stat_t err_stat;
  fw_stat_t fw_stat;

  core_out_t [NUM_CORES-1:0] core_out;
  core_sig_t [NUM_CORES-1:0] plat_repl_sig;
  req_par_t [NUM_CORES-1:0] desk_port_par;
  core_cmp_t [NUM_CORES-1:0] desk_cmp;

  axi_rsp_t [NUM_CORES-1:0] port_core_rsp;
  win_req_t [NUM_CORES-1:0] port_ctrl_win;
  logic [NUM_CORES-1:0] port_ctrl_win_par;
  port_stat_t [NUM_CORES-1:0] port_ctrl_stat;
  core_mask_t port_err_parity;
  core_mask_t port_err_fw_copy;
  core_mask_t port_err_fw_parity;
  core_mask_t port_err_ctrl_copy;
  core_mask_t port_repl_win_ready;
  core_mask_t repl_seq_win_ready;

  port_ctrl_t [NUM_CORES-1:0] seq_port_ctrl;
  core_ctrl_t [NUM_CORES-1:0] seq_core_ctrl;
  vote_ctrl_t seq_vote_ctrl;
  vote_ctrl_t seq_vote_ctrl_n;
  core_mask_t seq_port_ctrl_par;
  entry_mask_t seq_cmp_enable;
  logic [NUM_CORES-1:0][1:0] seq_port_lock;
  win_status_t [NUM_CORES-1:0] seq_port_status;
  win_rsp_t [NUM_CORES-1:0] seq_port_win;
  err_flags_t seq_err;

  win_rsp_t [NUM_CORES-1:0] err_port_win;
  core_mask_t err_port_hold;
  core_mask_t err_port_hold_n;
  err_seq_t err_seq;
  core_mask_t err_seq_hold_n;
  logic err_cmp_test_active;
  logic [2:0] err_cmp_test_entry;
  cmp_vec_t err_cmp_test_pattern;

  core_mask_t repl_err_parity;
  core_mask_t repl_err_rail;

  logic [NUM_ENTRIES-1:0][1:0] cmp_pair_comb;
  entry_mask_t cmp_enable_comb;
  logic cmp_expect_comb;
  logic [NUM_ENTRIES-1:0][1:0] cmp_pair_q;
  entry_mask_t cmp_enable_q;
  logic cmp_expect_q;

  logic voter_path_push;
  slot_t voter_path_select;
  err_flags_t voter_err;
  core_mask_t voter_seq_named;
  core_mask_t voter_err_live;
  logic voter_path_push_n;
  slot_t voter_path_select_n;
  voter_rail_t voter_err_n;

  axi_req_t vote_port_req;
  req_par_t vote_port_par;
  logic vote_port_ar_win;
  logic vote_port_aw_win;
  logic [2:0] vote_repl_ready;
  axi_rsp_t [MAX_SLOTS-1:0] vote_repl_view;
  logic vote_seq_busy;
  err_flags_t vote_err;

  fw_set_t fw_active;
  logic fw_refuse_all;
  err_flags_t fw_err;

  logic err_phase;

  obs_seq_t obs_seq;
  err_flags_t obs_err;

  err_flags_t repl_err;
  err_flags_t port_err;

  // Core bundles and the views each core sees of its own handshakes
  core_mask_t core_seq_exit;
  core_mask_t core_seq_rfire;

  // Window base of the last two cycles
  // A member in slot k hands its copy of a group access over k cycles after slot 0, and every
  // copy is decoded with the base of slot 0's handover, so slot k takes the base of k cycles
  // ago. Free cores are in slot 0 and take the current base.
  granule_t [2:1] regs_core_win_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_core_win_base_q <= '{default: WIN_BASE_RESET};
    end else begin
      regs_core_win_base_q <= {regs_core_win_base_q[1], regs_cfg.win_base};
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    assign core_out[core].req = core_frame_req_i[core];
    assign core_out[core].halted = core_frame_halted_i[core];
    assign core_out[core].wfi = core_frame_wfi_i[core];

    assign plat_repl_sig[core].meip = sync_meip[core];
    assign plat_repl_sig[core].mtip = sync_mtip[core];
    assign plat_repl_sig[core].msip = sync_msip[core] | seq_stat.call[core];
    assign plat_repl_sig[core].halt_req = plat_frame_halt_req_i[core];

    // An EXIT read is counted by the AR ready without the port's own address decode, with the
    // window decode repeated on the core's own request at the base of the group's handover
    granule_t handover_base;

    always_comb begin
      case (seq_core_ctrl[core].slot)
        2'd1: handover_base = regs_core_win_base_q[1];
        2'd2: handover_base = regs_core_win_base_q[2];
        default: handover_base = regs_cfg.win_base;
      endcase
    end

    assign core_seq_exit[core] = core_frame_req_i[core].ar_valid
        & repl_seq_win_ready[core]
        & window_hit(
        core_frame_req_i[core].ar.addr, handover_base
    ) & (win_decode(
        core_frame_req_i[core].ar.addr[11:3],
        core_frame_req_i[core].ar.len,
        core_frame_req_i[core].ar.size,
        1'b0
    ) == WIN_EXIT);
    assign core_seq_rfire[core] = frame_core_rsp_o[core].r_valid & core_frame_req_i[core].r_ready;

    assign frame_core_reset_o[core] = seq_core_ctrl[core].warm_reset;
  end

  // Error flags of units that report per core
  always_comb begin
    repl_err = '0;
    repl_err[ERR_PAR_DELAY] = repl_err_parity;
    repl_err[ERR_RAIL] = repl_err_rail;
    port_err = '0;
    port_err[ERR_PAR_PORT] = port_err_parity;
    port_err[ERR_FW_COPY] = port_err_fw_copy;
    port_err[ERR_FW_PARITY] = port_err_fw_parity;
    port_err[ERR_CTRL_COPY] = port_err_ctrl_copy;
  end

  // Output deskew and parity
  pdl_deskew u_deskew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_desk_out_i(core_out),
      .seq_desk_ctrl_i(seq_core_ctrl),
      .desk_port_par_o(desk_port_par),
      .desk_cmp_o     (desk_cmp)
  );

  // Port units
  for (genvar port = 0; port < NUM_CORES; port++) begin : gen_port
    pdl_port #(
        .PORT_INDEX(port),
        .VOTED_EN  (port < 2)
    ) u_port (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .core_port_req_i     (core_frame_req_i[port]),
        .desk_port_par_i     (desk_port_par[port]),
        .port_core_rsp_o     (port_core_rsp[port]),
        .vote_port_req_i     (vote_port_req),
        .vote_port_par_i     (vote_port_par),
        .vote_port_ar_win_i  (vote_port_ar_win),
        .vote_port_aw_win_i  (vote_port_aw_win),
        .port_noc_req_o      (frame_port_req_o[port]),
        .noc_port_rsp_i      (port_frame_rsp_i[port]),
        .seq_port_ctrl_i     (seq_port_ctrl[port]),
        .seq_port_ctrl_par_i (seq_port_ctrl_par[port]),
        .seq_port_lock_i     (seq_port_lock[port]),
        .regs_port_win_base_i(regs_cfg.win_base),
        .fw_port_active_i    (fw_active),
        .fw_port_refuse_all_i(fw_refuse_all),
        .seq_port_status_i   (seq_port_status[port]),
        .port_ctrl_win_o     (port_ctrl_win[port]),
        .port_ctrl_win_par_o (port_ctrl_win_par[port]),
        .seq_port_win_i      (seq_port_win[port]),
        .err_port_win_i      (err_port_win[port]),
        .err_port_hold_i     (err_port_hold[port]),
        .err_port_hold_n_i   (err_port_hold_n[port]),
        .port_ctrl_stat_o    (port_ctrl_stat[port]),
        .port_err_parity_o   (port_err_parity[port]),
        .port_err_fw_copy_o  (port_err_fw_copy[port]),
        .port_err_fw_parity_o(port_err_fw_parity[port]),
        .port_err_ctrl_copy_o(port_err_ctrl_copy[port]),
        .port_win_ready_o    (port_repl_win_ready[port])
    );
  end

  // Input replication
  core_sig_t [NUM_CORES-1:0] repl_core_sig;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_sig_out
    assign frame_core_meip_o[core] = repl_core_sig[core].meip;
    assign frame_core_mtip_o[core] = repl_core_sig[core].mtip;
    assign frame_core_msip_o[core] = repl_core_sig[core].msip;
    assign frame_core_halt_req_o[core] = repl_core_sig[core].halt_req;
  end

  pdl_replicate u_replicate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .port_repl_rsp_i    (port_core_rsp),
      .plat_repl_sig_i    (plat_repl_sig),
      .vote_repl_ready_i  (vote_repl_ready),
      .vote_repl_view_i   (vote_repl_view),
      .seq_repl_ctrl_i    (seq_core_ctrl),
      .seq_repl_reset_i   (frame_core_reset_o),
      .plat_repl_vector_i (plat_frame_reset_vector_i),
      .regs_repl_restore_i(regs_cfg.restore_vector),
      .plat_repl_hart_id_i(plat_frame_hart_id_i),
      .repl_core_rsp_o    (frame_core_rsp_o),
      .repl_core_sig_o    (repl_core_sig),
      .repl_core_vector_o (frame_core_reset_vector_o),
      .repl_core_hart_id_o(frame_core_hart_id_o),
      .repl_err_parity_o  (repl_err_parity),
      .repl_err_rail_o    (repl_err_rail),
      .port_win_ready_i   (port_repl_win_ready),
      .repl_win_ready_o   (repl_seq_win_ready)
  );

  // Compare matrix
  pdl_compare_matrix u_compare_matrix (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .desk_cmp_i            (desk_cmp),
      .seq_cmp_enable_i      (seq_cmp_enable),
      .err_cmp_test_active_i (err_cmp_test_active),
      .err_cmp_test_entry_i  (err_cmp_test_entry),
      .err_cmp_test_pattern_i(err_cmp_test_pattern),
      .cmp_pair_comb_o       (cmp_pair_comb),
      .cmp_enable_comb_o     (cmp_enable_comb),
      .cmp_expect_comb_o     (cmp_expect_comb),
      .cmp_pair_q_o          (cmp_pair_q),
      .cmp_enable_q_o        (cmp_enable_q),
      .cmp_expect_q_o        (cmp_expect_q)
  );

  // Voter and voted path
  pdl_voter u_voter (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_vote_ctrl_i      (seq_vote_ctrl),
      .seq_vote_ctrl_n_i    (seq_vote_ctrl_n),
      .cmp_vote_pair_i      (cmp_pair_q),
      .cmp_vote_enable_i    (cmp_enable_q),
      .cmp_vote_expect_i    (cmp_expect_q),
      .voter_path_push_o    (voter_path_push),
      .voter_path_select_o  (voter_path_select),
      .voter_path_push_n_o  (voter_path_push_n),
      .voter_path_select_n_o(voter_path_select_n),
      .voter_err_o          (voter_err),
      .voter_err_live_o     (voter_err_live),
      .voter_seq_named_o    (voter_seq_named),
      .voter_err_n_o        (voter_err_n)
  );

  pdl_vote_path u_vote_path (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_vote_ctrl_i      (seq_vote_ctrl),
      .desk_vote_cmp_i      (desk_cmp),
      .voter_path_push_i    (voter_path_push),
      .voter_path_select_i  (voter_path_select),
      .voter_path_push_n_i  (voter_path_push_n),
      .voter_path_select_n_i(voter_path_select_n),
      .core_vote_req_i      (core_frame_req_i),
      .regs_vote_win_base_i (regs_cfg.win_base),
      .vote_port_req_o      (vote_port_req),
      .vote_port_par_o      (vote_port_par),
      .vote_port_ar_win_o   (vote_port_ar_win),
      .vote_port_aw_win_o   (vote_port_aw_win),
      .port_vote_rsp_i      (port_core_rsp[1:0]),
      .port_vote_stat_i     (port_ctrl_stat[1:0]),
      .vote_repl_ready_o    (vote_repl_ready),
      .vote_repl_view_o     (vote_repl_view),
      .vote_seq_busy_o      (vote_seq_busy),
      .vote_err_o           (vote_err)
  );

  // Group sequencer
  pdl_sequencer u_sequencer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_seq_win_i      (port_ctrl_win),
      .port_seq_win_par_i  (port_ctrl_win_par),
      .seq_port_win_o      (seq_port_win),
      .port_seq_stat_i     (port_ctrl_stat),
      .vote_seq_busy_i     (vote_seq_busy),
      .core_seq_exit_i     (core_seq_exit),
      .core_seq_rfire_i    (core_seq_rfire),
      .plat_seq_reset_req_i(plat_seq_reset_req_q),
      .sync_seq_trigger_i  (sync_seq_trigger),
      .regs_seq_cfg_i      (regs_cfg),
      .regs_seq_cmd_i      (regs_cmd),
      .obs_seq_i           (obs_seq),
      .err_seq_i           (err_seq),
      .err_seq_hold_n_i    (err_seq_hold_n),
      .seq_port_ctrl_o     (seq_port_ctrl),
      .seq_core_ctrl_o     (seq_core_ctrl),
      .seq_vote_ctrl_o     (seq_vote_ctrl),
      .seq_vote_ctrl_n_o   (seq_vote_ctrl_n),
      .seq_port_ctrl_par_o (seq_port_ctrl_par),
      .seq_cmp_enable_o    (seq_cmp_enable),
      .seq_port_lock_o     (seq_port_lock),
      .seq_port_status_o   (seq_port_status),
      .seq_stat_o          (seq_stat),
      .seq_err_table_n_o   (seq_err_table_n),
      .seq_err_o           (seq_err)
  );

  logic seq_group_exists;

  assign seq_group_exists = (seq_stat.table_q.group[0].state != GROUP_NONE)
      | (seq_stat.table_q.group[1].state != GROUP_NONE);

  // Firewall region sets
  pdl_firewall u_firewall (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .regs_fw_cfg_i        (regs_cfg),
      .regs_fw_commit_i     (regs_cmd.fw_commit),
      .seq_fw_boundary_i    (seq_stat.boundary),
      .seq_fw_group_exists_i(seq_group_exists),
      .fw_active_o          (fw_active),
      .fw_refuse_all_o      (fw_refuse_all),
      .fw_stat_o            (fw_stat),
      .fw_err_o             (fw_err)
  );

  // Observer
  pdl_observer u_observer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_obs_cfg_i(regs_cfg),
      .seq_obs_stat_i(seq_stat),
      .obs_seq_o     (obs_seq),
      .obs_err_o     (obs_err)
  );

  // Error reaction and safety-manager pins
  pdl_error u_error (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmp_err_pair_i        (cmp_pair_comb),
      .cmp_err_enable_i      (cmp_enable_comb),
      .cmp_err_expect_i      (cmp_expect_comb),
      .cmp_err_pair_q_i      (cmp_pair_q),
      .cmp_err_enable_q_i    (cmp_enable_q),
      .cmp_err_expect_q_i    (cmp_expect_q),
      .repl_err_i            (repl_err),
      .port_err_i            (port_err),
      .voter_err_i           (voter_err),
      .vote_err_i            (vote_err),
      .seq_err_i             (seq_err),
      .obs_err_i             (obs_err),
      .fw_err_i              (fw_err),
      .voter_err_named_i     (voter_seq_named),
      .voter_err_live_i      (voter_err_live),
      .voter_err_n_i         (voter_err_n),
      .seq_err_stat_i        (seq_stat),
      .seq_err_table_n_i     (seq_err_table_n),
      .regs_err_cfg_i        (regs_cfg),
      .regs_err_cmd_i        (regs_cmd),
      .port_err_win_i        (port_ctrl_win),
      .err_port_win_o        (err_port_win),
      .err_port_hold_o       (err_port_hold),
      .err_port_hold_n_o     (err_port_hold_n),
      .err_seq_o             (err_seq),
      .err_seq_hold_n_o      (err_seq_hold_n),
      .err_cmp_test_active_o (err_cmp_test_active),
      .err_cmp_test_entry_o  (err_cmp_test_entry),
      .err_cmp_test_pattern_o(err_cmp_test_pattern),
      .err_sm_integrity_o    (frame_sm_integrity_o),
      .err_sm_availability_o (frame_sm_availability_o),
      .err_sm_phase_o        (frame_sm_phase_o),
      .err_phase_o           (err_phase),
      .err_stat_o            (err_stat)
  );

  // Lock pins, one rail from each table copy
  pdl_lock_pins u_lock_pins (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .err_lock_phase_i(err_phase),
      .seq_lock_rail_i (seq_port_lock),
      .lock_sm_pair_o  (frame_sm_lock_o)
  );

  // Register block
  pdl_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_regs_req_i (apb_frame_req_i),
      .regs_apb_rsp_o (frame_apb_rsp_o),
      .regs_cfg_o     (regs_cfg),
      .regs_cmd_o     (regs_cmd),
      .seq_regs_stat_i(seq_stat),
      .err_regs_stat_i(err_stat),
      .fw_regs_stat_i (fw_stat)
  );

endmodule
