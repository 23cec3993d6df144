// Group sequencer: join barrier, drain, staggered reset, exit, group warm reset and the group
// table, with the reactions to safe state and isolation.
//
// The whole state is held by two copies that each run their own next-state logic, copy B in
// complement form. Both are compared every cycle through a two-rail tree. Window answers,
// status and most datapath controls come from copy A, while the port mode, hold and flush
// and the core warm reset are formed from both copies so that one fault cannot let a request
// out of a port. The lock rails take one rail from each copy.
module pdl_sequencer
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  win_req_t   [NUM_CORES-1:0] port_seq_win_i,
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

    output port_ctrl_t  [NUM_CORES-1:0]      seq_port_ctrl_o,
    output core_ctrl_t  [NUM_CORES-1:0]      seq_core_ctrl_o,
    output vote_ctrl_t                       seq_vote_ctrl_o,
    output entry_mask_t                      seq_cmp_enable_o,
    output logic        [NUM_CORES-1:0][1:0] seq_port_lock_o,
    output win_status_t [NUM_CORES-1:0]      seq_port_status_o,
    output seq_stat_t                        seq_stat_o,
    output err_flags_t                       seq_err_o
);

  localparam int unsigned STATE_W = $bits(seq_state_t);
  localparam int unsigned CTRL_W = $bits(seq_ctrl_t);
  localparam int unsigned EVENT_W = $bits(seq_event_t);
  localparam int unsigned PAIRS_W = STATE_W + CTRL_W + EVENT_W;

  // Table copies
  // The status shows the table and the join masks, the rest of the state stays inside
  /* verilator lint_off UNUSEDSIGNAL */
  seq_state_t state_a;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_state_t stored_a;
  seq_state_t stored_b;
  seq_ctrl_t  ctrl_a;
  // Copy B's decoded controls feed only the fields formed from both copies
  /* verilator lint_off UNUSEDSIGNAL */
  seq_ctrl_t  ctrl_b;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_ctrl_t  stored_ctrl_a;
  seq_ctrl_t  stored_ctrl_b;
  seq_event_t event_a;
  seq_event_t event_b;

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
      .event_o             (event_a)
  );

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
      .err_seq_i           (err_seq_i),
      // verilator lint_off PINCONNECTEMPTY
      .state_o             (),
      // verilator lint_on PINCONNECTEMPTY
      .stored_state_o      (stored_b),
      .ctrl_o              (ctrl_b),
      .stored_ctrl_o       (stored_ctrl_b),
      .event_o             (event_b)
  );

  // Copy compare: every state and control flop of A against its complement in B, and the
  // decisions of this cycle against the inverted decisions of B
  // The window answers and the boundary and regroup pulses follow the cores' handshakes of
  // this cycle, so they join a small tree at the root instead of the bottom of the large one.
  localparam int unsigned ERR_W = $bits(err_flags_t);
  localparam int unsigned LATE_W = EVENT_W - ERR_W;
  localparam int unsigned EARLY_W = PAIRS_W - LATE_W;

  logic [PAIRS_W-1:0][1:0] copy_pairs;
  logic [1:0] copy_early_pair;
  logic [LATE_W:0][1:0] copy_root_pairs;
  logic [1:0] copy_pair;
  logic copy_error;

  for (genvar i = 0; i < STATE_W; i++) begin : gen_state_pair
    assign copy_pairs[i] = {stored_a[i], stored_b[i]};
  end

  for (genvar i = 0; i < CTRL_W; i++) begin : gen_ctrl_pair
    assign copy_pairs[STATE_W+i] = {stored_ctrl_a[i], stored_ctrl_b[i]};
  end

  // The error flags sit between the pulses below and the answers above
  for (genvar i = 0; i < ERR_W; i++) begin : gen_event_pair
    assign copy_pairs[STATE_W+CTRL_W+i] = {event_a[2+i], ~event_b[2+i]};
  end

  for (genvar i = 0; i < 2; i++) begin : gen_pulse_pair
    assign copy_pairs[EARLY_W+i] = {event_a[i], ~event_b[i]};
  end

  for (genvar i = 0; i < LATE_W - 2; i++) begin : gen_answer_pair
    assign copy_pairs[EARLY_W+2+i] = {event_a[2+ERR_W+i], ~event_b[2+ERR_W+i]};
  end

  pdl_two_rail_tree #(
      .NUM_PAIRS(EARLY_W)
  ) u_copy_tree (
      .pairs_i(copy_pairs[EARLY_W-1:0]),
      .pair_o (copy_early_pair)
  );

  assign copy_root_pairs = {copy_pairs[PAIRS_W-1:EARLY_W], copy_early_pair};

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

  // A pair port holds its writes while the group's EXIT read waits there. The port's busy
  // counts a handshake only from the next cycle, so without this a write taken in the cycle
  // the exit is granted would still be at the interconnect when the group dissolves. A
  // voted port needs no such hold, the voted path counts a handover as busy at once.
  core_mask_t pair_exit;

  always_comb begin
    drain = ctrl_a.drain | ctrl_b.drain;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      busy[p] = port_seq_stat_i[p].busy;
      pair_exit[p] = port_seq_win_i[p].valid && port_seq_win_i[p].op == WIN_EXIT &&
          (ctrl_a.port[p].mode == PORT_PAIR || ctrl_b.port[p].mode == PORT_PAIR);
    end
    drain_idle = (drain & busy) == '0;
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
      seq_core_ctrl_o[p].warm_reset = ctrl_a.core[p].warm_reset || ctrl_b.core[p].warm_reset;

      seq_port_lock_o[p] = {ctrl_a.locked[p], stored_ctrl_b.locked[p]};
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= 1'b0;
      regroup_q  <= 1'b0;
      seq_err_o  <= '0;
    end else begin
      boundary_q <= event_a.boundary;
      regroup_q  <= event_a.regroup;
      seq_err_o  <= event_a.err;
      if (copy_error) seq_err_o[ERR_CTRL_COPY] <= '1;
    end
  end

  // State for the other units
  always_comb begin
    seq_stat_o = '0;
    seq_stat_o.table_q = state_a.table_q;
    // A group whose BUSY answer still waits at its port is in EXIT to everyone else
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (state_a.exit_waiting[g]) seq_stat_o.table_q.group[g].state = GROUP_EXIT;
    end
    seq_stat_o.join_state = state_a.join_state;
    seq_stat_o.join_size = state_a.join_size;
    seq_stat_o.call = state_a.call;
    seq_stat_o.snapshot = state_a.snapshot;
    seq_stat_o.arrived = state_a.arrived;
    seq_stat_o.accepted = state_a.accepted;
    seq_stat_o.join_refused = state_a.join_refused;
    seq_stat_o.join_opened = state_a.join_opened;
    seq_stat_o.untested = state_a.untested;
    seq_stat_o.held = state_a.held;
    seq_stat_o.boundary = boundary_q;
    seq_stat_o.regroup = regroup_q;
  end

endmodule
