// Assertions of the group sequencer, bound to pdl_sequencer
// The checker samples the asynchronous reset as a disable condition, which is intended
/* verilator lint_off SYNCASYNCNET */
module pdl_sequencer_checker
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
(
    // Whole structs come in, the properties read a few fields of each
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk_i,
    input logic                             rst_ni,
    input win_req_t    [NUM_CORES-1:0]      port_seq_win_i,
    input win_rsp_t    [NUM_CORES-1:0]      seq_port_win_o,
    input core_mask_t                       core_seq_rfire_i,
    input err_seq_t                         err_seq_i,
    input port_ctrl_t  [NUM_CORES-1:0]      seq_port_ctrl_o,
    input core_ctrl_t  [NUM_CORES-1:0]      seq_core_ctrl_o,
    input vote_ctrl_t                       seq_vote_ctrl_o,
    input entry_mask_t                      seq_cmp_enable_o,
    input logic        [NUM_CORES-1:0][1:0] seq_port_lock_o,
    input win_status_t [NUM_CORES-1:0]      seq_port_status_o,
    input seq_stat_t                        seq_stat_o,
    input err_flags_t                       seq_err_o,
    input seq_state_t                       state_a,
    input seq_ctrl_t                        ctrl_a,
    input logic                             copy_error
    /* verilator lint_on UNUSEDSIGNAL */
);
  timeunit 1ns;
  timeprecision 1ps;

  group_table_t table_q;

  assign table_q = seq_stat_o.table_q;

  // Cores and ports belong to one group at most
  function automatic logic one_group_per_core(group_table_t value);
    core_mask_t seen;
    seen = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (value.group[g].state != GROUP_NONE) begin
        if ((seen & value.group[g].members) != '0) return 1'b0;
        seen = seen | value.group[g].members;
      end
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (value.core[c].member && !value.group[value.core[c].group_id].members[c]) return 1'b0;
      if (value.core[c].member && value.core[c].isolated) return 1'b0;
    end
    return 1'b1;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic one_group_per_port(group_table_t value);
    return value.group[0].state == GROUP_NONE || value.group[1].state == GROUP_NONE ||
        value.group[0].port != value.group[1].port;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assert_one_group_per_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_group_per_core(table_q));

  assert_one_group_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_group_per_port(table_q));

  // Lock rails
  for (genvar p = 0; p < NUM_CORES; p++) begin : gen_port
    logic formed_now;

    always_comb begin
      formed_now = 1'b0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (table_q.group[g].state == GROUP_RESET && table_q.group[g].members[p]) formed_now = 1'b1;
      end
    end

    assert_lock_complementary :
    assert property (@(posedge clk_i) disable iff (!rst_ni) copy_error || $past(
        copy_error
    ) || (seq_port_lock_o[p] == 2'b01) || (seq_port_lock_o[p] == 2'b10));

    // A lock rises only at a reset step and drops only at a release or a reaction
    assert_lock_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        seq_port_lock_o[p][1]
    ) |-> formed_now || $past(
        copy_error
    ));

    assert_lock_fall :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        seq_port_lock_o[p][1]
    ) |-> $past(
        |core_seq_rfire_i
    ) || $past(
        |err_seq_i.isolate
    ) || $past(
        |err_seq_i.safe_release
    ) || $past(
        copy_error
    ));

    // Answers go only to an access that waits for one
    assert_answer_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_port_win_o[p].valid |-> port_seq_win_i[p].valid &&
        (port_seq_win_i[p].op == WIN_JOIN || port_seq_win_i[p].op == WIN_EXIT ||
         port_seq_win_i[p].op == WIN_REQUEST));

    assert_answer_code :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_port_win_o[p].valid && port_seq_win_i[p].op != WIN_REQUEST |->
        !seq_port_win_o[p].error && (seq_port_win_o[p].data == WIN_CODE_SUCCESS ||
        seq_port_win_o[p].data == WIN_CODE_REJECT || seq_port_win_o[p].data == WIN_CODE_BUSY));

    assert_join_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_port_win_o[p].valid && port_seq_win_i[p].op == WIN_JOIN |->
        seq_port_win_o[p].data == WIN_CODE_REJECT);

    // A quiet port is never opened
    assert_quiet_flushed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_port_ctrl_o[p].mode == PORT_QUIET && !copy_error |-> seq_port_ctrl_o[p].hold);
  end

  // Outputs known once out of reset
  assert_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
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
  ));

  // The join machine only runs with a call or an accepted set
  assert_join_masks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_stat_o.join_state == JOIN_IDLE |-> seq_stat_o.call == '0 && seq_stat_o.accepted == '0);

  // Compare entries only between members of one group, or for one cycle after an exit
  assert_compare_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cmp_enable_o != '0 |-> table_q.group[0].state != GROUP_NONE ||
      table_q.group[1].state != GROUP_NONE || state_a.tail_compare != '0);

  // The exit tail's extra compares last one cycle each
  assert_tail_compare_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_a.tail_compare != '0 |=> state_a.tail_compare == '0);

  // While a BUSY answer waits at its port, the group is shown in EXIT and gets no second
  // EXIT answer
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_waiting
    assert_busy_wait_in_exit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_a.exit_waiting[g] |-> table_q.group[g].state == GROUP_EXIT &&
        !(seq_port_win_o[state_a.table_q.group[g].port].valid &&
          port_seq_win_i[state_a.table_q.group[g].port].op == WIN_EXIT));

    assert_busy_wait_not_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_a.exit_waiting[g] |-> !state_a.exit_success[g]);
  end

  // The barrier accepts exactly N
  assert_accept_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_stat_o.join_state == JOIN_DRAIN && $past(
      seq_stat_o.join_state
  ) == JOIN_BARRIER |-> $countones(
      seq_stat_o.accepted
  ) == int'(seq_stat_o.join_size));

  // A member released in an exit tail joins nothing until its old group has dissolved
  assert_released_not_called :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_a.call | state_a.accepted) & state_a.released) == '0);

  // A live group entry keeps a legal size
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
    assert_group_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        table_q.group[g].state != GROUP_NONE |->
        table_q.group[g].size == 2'd2 || table_q.group[g].size == 2'd3);
  end

  // The registered controls are the decode of the registered table, also where they were
  // patched after the late handshakes
  assert_ctrl_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_error || ctrl_a == seq_decode(
      state_a
  ));

  // An exit-tail member leaves only in the cycle after an R handshake of its own
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_release
    assert_release_after_rfire :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_a.released[c] && !$past(state_a.released[c]) |-> $past(core_seq_rfire_i[c]));

    // The warm reset flop carries the patched control of its cycle
    assert_core_reset_flop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_error || $past(copy_error) ||
        seq_core_ctrl_o[c].warm_reset == ctrl_a.core[c].warm_reset);

    // The tail hold flop carries the patched control of its cycle
    assert_core_tail_hold_flop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_error || $past(copy_error) ||
        seq_core_ctrl_o[c].tail_hold == ctrl_a.core[c].tail_hold);
  end

  // Internal state consistency
  assert_drained_only_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_a.drained |-> state_a.join_state == JOIN_DRAIN);

endmodule

bind pdl_sequencer pdl_sequencer_checker u_pdl_sequencer_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_seq_win_i   (port_seq_win_i),
    .seq_port_win_o   (seq_port_win_o),
    .core_seq_rfire_i (core_seq_rfire_i),
    .err_seq_i        (err_seq_i),
    .seq_port_ctrl_o  (seq_port_ctrl_o),
    .seq_core_ctrl_o  (seq_core_ctrl_o),
    .seq_vote_ctrl_o  (seq_vote_ctrl_o),
    .seq_cmp_enable_o (seq_cmp_enable_o),
    .seq_port_lock_o  (seq_port_lock_o),
    .seq_port_status_o(seq_port_status_o),
    .seq_stat_o       (seq_stat_o),
    .seq_err_o        (seq_err_o),
    .state_a          (state_a),
    .ctrl_a           (ctrl_a),
    .copy_error       (copy_error)
);
