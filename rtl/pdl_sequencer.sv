// Group sequencer: join barrier, drain, staggered reset, exit, group warm reset and the group
// table, with the reactions to safe state and isolation.
//
// The whole state is held by two copies that each run their own next-state logic, copy B in
// complement form. Both are compared every cycle through a two-rail tree, and so is every
// output as it leaves the unit against the same output formed from copy B alone. Window
// answers, status and most datapath controls come from copy A, while the port mode, hold and
// flush and the core warm reset are formed from both copies so that one fault cannot let a
// request out of a port. The lock rails take one rail from each copy, and the window requests
// are checked against the parity their ports send with them.
module pdl_sequencer
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  win_req_t   [NUM_CORES-1:0] port_seq_win_i,
    input  logic       [NUM_CORES-1:0] port_seq_win_par_i,
    output win_rsp_t   [NUM_CORES-1:0] seq_port_win_o,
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
    input  core_mask_t                 err_seq_hold_n_i,

    output port_ctrl_t  [NUM_CORES-1:0]      seq_port_ctrl_o,
    output core_ctrl_t  [NUM_CORES-1:0]      seq_core_ctrl_o,
    output vote_ctrl_t                       seq_vote_ctrl_o,
    output vote_ctrl_t                       seq_vote_ctrl_n_o,
    output logic        [NUM_CORES-1:0]      seq_port_ctrl_par_o,
    output entry_mask_t                      seq_cmp_enable_o,
    output logic        [NUM_CORES-1:0][1:0] seq_port_lock_o,
    output win_status_t [NUM_CORES-1:0]      seq_port_status_o,
    output seq_stat_t                        seq_stat_o,
    output group_table_t                     seq_err_table_n_o,
    output err_flags_t                       seq_err_o
);

  localparam int unsigned STATE_W = $bits(seq_state_t);
  localparam int unsigned CTRL_W = $bits(seq_ctrl_t);
  localparam int unsigned HINT_W = $bits(seq_hint_t) + 2 * NUM_CORES;

  // Table copies
  // The status shows the table and the join masks, the rest of the state stays inside
  /* verilator lint_off UNUSEDSIGNAL */
  seq_state_t state_a;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_state_t stored_a;
  seq_state_t stored_b;
  seq_ctrl_t  ctrl_a;
  seq_ctrl_t  ctrl_b;
  // Copy B's state feeds only its view of the status
  /* verilator lint_off UNUSEDSIGNAL */
  seq_state_t state_b;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_ctrl_t  stored_ctrl_a;
  seq_ctrl_t  stored_ctrl_b;
  seq_event_t event_a;
  seq_event_t event_b;
  seq_hint_t  stored_hint_a;
  seq_hint_t  stored_hint_b;
  core_mask_t [1:0] stored_shake_a;
  core_mask_t [1:0] stored_shake_b;
  logic dissolved_a;
  logic dissolved_b;
  core_mask_t warm_reset_d_a;
  core_mask_t warm_reset_d_b;
  core_mask_t tail_hold_d_a;
  core_mask_t tail_hold_d_b;

  (* keep_hierarchy = "yes" *)
  pdl_seq_copy #(
      .COMPLEMENT(1'b0)
  ) u_copy_a (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_seq_win_i      (port_seq_win_i),
      .port_seq_stat_i     (port_seq_stat_i),
      .vote_seq_busy_i     (vote_seq_busy_i),
      .core_seq_exit_i     (core_seq_exit_i),
      .core_seq_rfire_i    (core_seq_rfire_i),
      .plat_seq_reset_req_i(plat_seq_reset_req_i),
      .sync_seq_trigger_i  (sync_seq_trigger_i),
      .regs_seq_cfg_i      (regs_seq_cfg_i),
      .regs_seq_cmd_i      (regs_seq_cmd_i),
      .obs_seq_i           (obs_seq_i),
      .err_seq_i           (err_seq_i),
      .state_o             (state_a),
      .stored_state_o      (stored_a),
      .ctrl_o              (ctrl_a),
      .stored_ctrl_o       (stored_ctrl_a),
      .stored_hint_o       (stored_hint_a),
      .stored_shake_o      (stored_shake_a),
      .event_o             (event_a),
      .dissolved_o         (dissolved_a),
      .warm_reset_d_o      (warm_reset_d_a),
      .tail_hold_d_o       (tail_hold_d_a)
  );

  // Copy B takes the isolation hold from the error unit's complement rail, so a stuck rail
  // makes the copies disagree once it matters
  err_seq_t err_seq_b;

  always_comb begin
    err_seq_b = err_seq_i;
    err_seq_b.hold = ~err_seq_hold_n_i;
  end

  (* keep_hierarchy = "yes" *)
  pdl_seq_copy #(
      .COMPLEMENT(1'b1)
  ) u_copy_b (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_seq_win_i      (port_seq_win_i),
      .port_seq_stat_i     (port_seq_stat_i),
      .vote_seq_busy_i     (vote_seq_busy_i),
      .core_seq_exit_i     (core_seq_exit_i),
      .core_seq_rfire_i    (core_seq_rfire_i),
      .plat_seq_reset_req_i(plat_seq_reset_req_i),
      .sync_seq_trigger_i  (sync_seq_trigger_i),
      .regs_seq_cfg_i      (regs_seq_cfg_i),
      .regs_seq_cmd_i      (regs_seq_cmd_i),
      .obs_seq_i           (obs_seq_i),
      .err_seq_i           (err_seq_b),
      .state_o             (state_b),
      .stored_state_o      (stored_b),
      .ctrl_o              (ctrl_b),
      .stored_ctrl_o       (stored_ctrl_b),
      .stored_hint_o       (stored_hint_b),
      .stored_shake_o      (stored_shake_b),
      .event_o             (event_b),
      .dissolved_o         (dissolved_b),
      .warm_reset_d_o      (warm_reset_d_b),
      .tail_hold_d_o       (tail_hold_d_b)
  );

  // Copy compare: every state and control flop of A against its complement in B, this
  // cycle's decisions of A against the inverted decisions of B, and every output as driven
  // against the same output formed from B alone
  // The outputs are compared after their last gate, so a stuck output net shows as well. The
  // window answers and the boundary and regroup pulses follow the cores' handshakes of this
  // cycle, so they join a small tree at the root instead of the bottom of the large one.
  localparam int unsigned ERR_W = $bits(event_a.err);
  localparam int unsigned ANSWER_W = $bits(event_a.answer);
  localparam int unsigned PULSE_W = $bits(event_a.boundary) + $bits(event_a.regroup);
  localparam int unsigned CONTROL_OUT_W = $bits(seq_port_ctrl_o) + $bits(seq_core_ctrl_o);
  localparam int unsigned DATAPATH_OUT_W = $bits(seq_vote_ctrl_o) + $bits(seq_cmp_enable_o);
  localparam int unsigned STATUS_OUT_W = $bits(seq_port_status_o) + $bits(seq_stat_o);
  localparam int unsigned OUT_W = CONTROL_OUT_W + DATAPATH_OUT_W + STATUS_OUT_W;
  localparam int unsigned EARLY_W = STATE_W + CTRL_W + HINT_W + ERR_W + NUM_CORES + 1;
  localparam int unsigned LATE_W = PULSE_W + ANSWER_W + NUM_CORES;
  localparam int unsigned CTRL_AT = STATE_W;
  localparam int unsigned HINT_AT = CTRL_AT + CTRL_W;
  localparam int unsigned ERR_AT = HINT_AT + HINT_W;
  localparam int unsigned REQUEST_AT = ERR_AT + ERR_W;
  localparam int unsigned DISSOLVED_AT = REQUEST_AT + NUM_CORES;
  localparam int unsigned HOLD_AT = PULSE_W + ANSWER_W;
  localparam int unsigned ANSWER_AT = PULSE_W;

  logic [OUT_W-1:0] outputs_a;
  logic [OUT_W-1:0] outputs_b;
  logic [ERR_W-1:0] errors_a;
  logic [ERR_W-1:0] errors_b;
  logic [ANSWER_W-1:0] answers_a;
  logic [NUM_CORES-1:0] request_parity;
  logic [ANSWER_W-1:0] answers_b;
  logic [EARLY_W-1:0][1:0] copy_early_pairs;
  logic [OUT_W-1:0][1:0] copy_output_pairs;
  logic [LATE_W-1:0][1:0] copy_late_pairs;
  logic [1:0] copy_early_pair;
  logic [1:0] copy_output_pair;
  logic [1:0] copy_checked_pair;
  logic [LATE_W:0][1:0] copy_root_pairs;
  logic [1:0] copy_pair;
  logic copy_error;


  assign errors_a  = event_a.err;
  assign errors_b  = event_b.err;
  assign answers_a = seq_port_win_o;
  assign answers_b = event_b.answer;

  for (genvar i = 0; i < STATE_W; i++) begin : gen_state_pair
    assign copy_early_pairs[i] = {stored_a[i], stored_b[i]};
  end

  for (genvar i = 0; i < CTRL_W; i++) begin : gen_ctrl_pair
    assign copy_early_pairs[CTRL_AT+i] = {stored_ctrl_a[i], stored_ctrl_b[i]};
  end

  logic [HINT_W-1:0] hints_a;
  logic [HINT_W-1:0] hints_b;

  assign hints_a = {stored_hint_a, stored_shake_a};
  assign hints_b = {stored_hint_b, stored_shake_b};

  for (genvar i = 0; i < HINT_W; i++) begin : gen_hint_pair
    assign copy_early_pairs[HINT_AT+i] = {hints_a[i], hints_b[i]};
  end

  assign copy_early_pairs[DISSOLVED_AT] = {dissolved_a, ~dissolved_b};

  for (genvar i = 0; i < ERR_W; i++) begin : gen_err_pair
    assign copy_early_pairs[ERR_AT+i] = {errors_a[i], ~errors_b[i]};
  end

  // Both copies read the same window request, so a stuck request bit shows only against the
  // parity its port sends with it
  for (genvar p = 0; p < NUM_CORES; p++) begin : gen_request_pair
    assign request_parity[p] = win_parity(port_seq_win_i[p]);
    assign copy_early_pairs[REQUEST_AT+p] = {request_parity[p], ~port_seq_win_par_i[p]};
  end

  // The isolation hold's two rails must be complementary in every cycle, also while no exit
  // tail reads them. They come from the error unit's judgment of this cycle, so they join the
  // small tree at the root with the late decisions.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_hold_pair
    assign copy_late_pairs[HOLD_AT+c] = {err_seq_i.hold[c], err_seq_hold_n_i[c]};
  end

  for (genvar i = 0; i < OUT_W; i++) begin : gen_output_pair
    assign copy_output_pairs[i] = {outputs_a[i], ~outputs_b[i]};
  end

  assign copy_late_pairs[0] = {event_a.boundary, ~event_b.boundary};
  assign copy_late_pairs[1] = {event_a.regroup, ~event_b.regroup};

  for (genvar i = 0; i < ANSWER_W; i++) begin : gen_answer_pair
    assign copy_late_pairs[ANSWER_AT+i] = {answers_a[i], ~answers_b[i]};
  end

  pdl_two_rail_tree #(
      .NUM_PAIRS(EARLY_W)
  ) u_copy_tree (
      .pairs_i(copy_early_pairs),
      .pair_o (copy_early_pair)
  );

  // Kept apart, so that synthesis cannot drop the output compare as implied by the state and
  // control compare and read the nets before the output gates instead
  (* keep_hierarchy = "yes" *)
  pdl_two_rail_tree #(
      .NUM_PAIRS(OUT_W)
  ) u_output_tree (
      .pairs_i(copy_output_pairs),
      .pair_o (copy_output_pair)
  );

  // The early and output results meet first, so the late decisions pass as few cells as
  // before the output compare was added
  pdl_two_rail_cell u_copy_checked (
      .left_i (copy_early_pair),
      .right_i(copy_output_pair),
      .pair_o (copy_checked_pair)
  );

  assign copy_root_pairs = {copy_late_pairs, copy_checked_pair};

  pdl_two_rail_tree #(
      .NUM_PAIRS(LATE_W + 1)
  ) u_copy_root (
      .pairs_i(copy_root_pairs),
      .pair_o (copy_pair)
  );

  assign copy_error = copy_pair[1] == copy_pair[0];

  // Drain completion holds the members' requests in the cycle it is seen
  core_mask_t drain;
  core_mask_t busy;
  logic drain_idle;
  logic drain_idle_b;

  // A pair port holds its writes while the group's EXIT read waits there. The port's busy
  // counts a handshake only from the next cycle, so without this a write taken in the cycle
  // the exit is granted would still be at the interconnect when the group dissolves. A
  // voted port needs no such hold, the voted path counts a handover as busy at once.
  core_mask_t exit_waits;
  core_mask_t pair_exit;
  core_mask_t pair_exit_b;

  always_comb begin
    drain = ctrl_a.drain | ctrl_b.drain;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      busy[p] = port_seq_stat_i[p].busy;
      exit_waits[p] = port_seq_win_i[p].valid && port_seq_win_i[p].op == WIN_EXIT;
      pair_exit[p] = exit_waits[p] &&
          (ctrl_a.port[p].mode == PORT_PAIR || ctrl_b.port[p].mode == PORT_PAIR);
      pair_exit_b[p] = exit_waits[p] && ctrl_b.port[p].mode == PORT_PAIR;
    end
    drain_idle   = (drain & busy) == '0;
    drain_idle_b = (ctrl_b.drain & busy) == '0;
  end

  // Core warm reset, one flop per core set by either copy. A core may take it as an
  // asynchronous reset, so it leaves straight from the flop.
  core_mask_t core_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_reset_q <= '1;
    end else begin
      core_reset_q <= warm_reset_d_a | warm_reset_d_b;
    end
  end

  // Exit-tail hold, one flop per core set by either copy, so the gate on the core's
  // replicated view starts from a flop
  core_mask_t core_tail_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_tail_hold_q <= '0;
    end else begin
      core_tail_hold_q <= tail_hold_d_a | tail_hold_d_b;
    end
  end

  // Controls that open a port, from both copies
  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      seq_port_ctrl_o[p].mode = (ctrl_a.port[p].mode == ctrl_b.port[p].mode) ?
          ctrl_a.port[p].mode : PORT_QUIET;
      seq_port_ctrl_o[p].hold = ctrl_a.port[p].hold || ctrl_b.port[p].hold ||
          (drain[p] && drain_idle) || pair_exit[p];
      seq_port_ctrl_o[p].flush = ctrl_a.port[p].flush || ctrl_b.port[p].flush;
      seq_port_ctrl_o[p].clear = ctrl_a.port[p].clear || ctrl_b.port[p].clear;

      seq_core_ctrl_o[p] = ctrl_a.core[p];
      seq_core_ctrl_o[p].warm_reset = core_reset_q[p];
      seq_core_ctrl_o[p].tail_hold = core_tail_hold_q[p];

      seq_port_lock_o[p] = {ctrl_a.locked[p], ~ctrl_b.locked[p]};
    end

    seq_vote_ctrl_o = ctrl_a.vote;
    seq_vote_ctrl_o.hold_write = ctrl_a.vote.hold_write || ctrl_b.vote.hold_write;
    seq_vote_ctrl_o.hold_read = ctrl_a.vote.hold_read || ctrl_b.vote.hold_read;
    seq_vote_ctrl_o.flush = ctrl_a.vote.flush || ctrl_b.vote.flush;
  end

  // The exit tail's compares of the held slot-1 tap and after a dissolve come registered
  // from the state, off the decode
  assign seq_cmp_enable_o = ctrl_a.cmp_enable | state_a.tail_compare;
  assign seq_port_status_o = ctrl_a.status;
  assign seq_port_win_o = event_a.answer;

  // Pulses and error flags
  logic boundary_q;
  logic regroup_q;
  logic boundary_b_q;
  logic regroup_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q   <= 1'b0;
      regroup_q    <= 1'b0;
      boundary_b_q <= 1'b0;
      regroup_b_q  <= 1'b0;
      seq_err_o    <= '0;
    end else begin
      boundary_q   <= event_a.boundary;
      regroup_q    <= event_a.regroup;
      boundary_b_q <= event_b.boundary;
      regroup_b_q  <= event_b.regroup;
      seq_err_o    <= event_a.err;
      if (copy_error) seq_err_o[ERR_CTRL_COPY] <= '1;
    end
  end

  // State for the other units
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_stat_t stat_of(seq_state_t state, logic boundary, logic regroup);
    seq_stat_t stat;
    stat = '0;
    stat.table_q = state.table_q;
    // A group whose BUSY answer still waits at its port is in EXIT to everyone else. It shows
    // LOCKED for one cycle once the answer has left, so that the exit timer starts again for
    // a retry that arrived meanwhile.
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (state.exit_waiting[g]) stat.table_q.group[g].state = GROUP_EXIT;
      if (state.exit_rearm[g] && (state.table_q.group[g].state == GROUP_LOCKED ||
                                  state.table_q.group[g].state == GROUP_EXIT))
        stat.table_q.group[g].state = GROUP_LOCKED;
    end
    stat.join_state = state.join_state;
    stat.join_size = state.join_size;
    stat.call = state.call;
    stat.snapshot = state.snapshot;
    stat.arrived = state.arrived;
    stat.accepted = state.accepted;
    stat.join_refused = state.join_refused;
    stat.join_opened = state.join_opened;
    stat.untested = state.untested;
    stat.held = state.held;
    stat.boundary = boundary;
    stat.regroup = regroup;
    return stat;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A dissolve by last cycle's R handshakes is a boundary and a regroup of this cycle, as the
  // registered pulses of the others are
  assign seq_stat_o = stat_of(state_a, boundary_q || dissolved_a, regroup_q || dissolved_a);

  // Outputs as driven, and the same outputs formed from copy B alone
  port_ctrl_t  [NUM_CORES-1:0] port_ctrl_b;
  entry_mask_t                 cmp_enable_b;
  seq_stat_t                   stat_b;

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      port_ctrl_b[p] = ctrl_b.port[p];
      port_ctrl_b[p].hold = ctrl_b.port[p].hold || (ctrl_b.drain[p] && drain_idle_b) ||
          pair_exit_b[p];
    end
  end

  assign cmp_enable_b = ctrl_b.cmp_enable | state_b.tail_compare;
  assign stat_b = stat_of(state_b, boundary_b_q || dissolved_b, regroup_b_q || dissolved_b);

  assign outputs_a = {
    seq_port_ctrl_o,
    seq_core_ctrl_o,
    seq_vote_ctrl_o,
    seq_cmp_enable_o,
    seq_port_status_o,
    seq_stat_o
  };
  assign outputs_b = {port_ctrl_b, ctrl_b.core, ctrl_b.vote, cmp_enable_b, ctrl_b.status, stat_b};

  // Checks at the readers, from copy B
  // The output compare taps each output net ahead of its branch out of the unit, so the voter
  // compares its controls with their complement and each port compares its controls and
  // STATUS word with their parity.
  assign seq_vote_ctrl_n_o = ~ctrl_b.vote;

  // The error unit forms the second rail of its answer gate from this table
  assign seq_err_table_n_o = ~stat_b.table_q;

  for (genvar p = 0; p < NUM_CORES; p++) begin : gen_port_parity
    assign seq_port_ctrl_par_o[p] = port_ctrl_parity(port_ctrl_b[p], ctrl_b.status[p]);
  end

endmodule
