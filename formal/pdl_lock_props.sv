// Proof properties of the lock indicators: they change only when the protocol says so
module pdl_lock_props
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
  import pdl_lock_table_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic       [ NUM_CORES-1:0][1:0] lock_i,
    input win_req_t   [ NUM_CORES-1:0]      win_i,
    input win_rsp_t   [ NUM_CORES-1:0]      answer_i,
    input core_mask_t                       exit_i,
    input core_mask_t                       isolate_i,
    input logic       [NUM_GROUPS-1:0]      release_i,
    input seq_stat_t                        stat_i,
    // Sequencer copies, for the copy check
    input seq_state_t                       state_a_i,
    input seq_state_t                       stored_a_i,
    input seq_state_t                       stored_b_i,
    input seq_ctrl_t                        stored_ctrl_a_i,
    input seq_ctrl_t                        stored_ctrl_b_i,
    input seq_ctrl_t                        ctrl_a_i,
    input seq_hint_t                        stored_hint_a_i,
    input seq_hint_t                        stored_hint_b_i,
    input core_mask_t [1:0]                 stored_shake_a_i,
    input core_mask_t [1:0]                 stored_shake_b_i
);

  function automatic logic [2:0] count_of(core_mask_t mask);
    logic [2:0] count;
    count = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) count = count + 3'(mask[c]);
    return count;
  endfunction

  // Rails as the safety manager reads them, copy A on rail 1 and copy B on rail 0
  core_mask_t locked;
  core_mask_t free;
  core_mask_t locked_q;
  core_mask_t free_q;
  logic armed_q;
  core_mask_t rise;
  core_mask_t fall;

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      locked[p] = lock_i[p] == 2'b10;
      free[p]   = lock_i[p] == 2'b01;
    end
  end

  assign rise = armed_q ? (free_q & locked) : '0;
  assign fall = armed_q ? (locked_q & free) : '0;

  // JOIN reads of called cores seen by the open barrier
  core_mask_t join_shown;
  core_mask_t join_seen_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      join_shown[c] = win_i[c].valid && win_i[c].op == WIN_JOIN && stat_i.call[c] &&
          stat_i.join_state == JOIN_BARRIER;
    end
  end

  // Per locked port: the ports that locked with it, and which of those cores read EXIT or
  // were isolated since. A BUSY answer to the group starts the exit count again.
  core_mask_t [NUM_CORES-1:0] together_q;
  core_mask_t [NUM_CORES-1:0] exited_q;
  core_mask_t [NUM_CORES-1:0] isolated_q;
  core_mask_t released_q;
  core_mask_t busy_answer;

  // A port isolated out of the group stays in the group's set, but may have locked with
  // another group since. The BUSY answer reaches it only if it still counts the group's port
  // among its own.
  always_comb begin
    busy_answer = '0;
    for (int unsigned q = 0; q < NUM_CORES; q++) begin
      if (answer_i[q].valid && answer_i[q].data == WIN_CODE_BUSY) begin
        for (int unsigned p = 0; p < NUM_CORES; p++) begin
          if (together_q[q][p] && together_q[p][q]) busy_answer[p] = 1'b1;
        end
      end
    end
  end

  // Only isolations of group members and safe releases of the port's own group count. The
  // group's port is the lowest of the ports that locked together, and the sequencer takes a
  // release only in the safe state.
  core_mask_t isolate_taken;
  core_mask_t release_taken;

  always_comb begin
    release_taken = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      isolate_taken[c] = isolate_i[c] && stat_i.table_q.core[c].member;
    end
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (release_i[g] && stat_i.table_q.group[g].state == GROUP_SAFE &&
            stat_i.table_q.group[g].port == lowest(
                together_q[p]
            ))
          release_taken[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      locked_q <= '0;
      free_q <= '0;
      join_seen_q <= '0;
      together_q <= '0;
      exited_q <= '0;
      isolated_q <= '0;
      released_q <= '0;
    end else begin
      armed_q <= 1'b1;
      locked_q <= locked;
      free_q <= free;
      join_seen_q <= (stat_i.join_state == JOIN_IDLE) ? '0 : (join_seen_q | join_shown);
      for (int unsigned p = 0; p < NUM_CORES; p++) begin
        if (rise[p]) begin
          together_q[p] <= rise;
          exited_q[p]   <= '0;
          isolated_q[p] <= isolate_taken;
          released_q[p] <= 1'b0;
        end else begin
          exited_q[p]   <= busy_answer[p] ? '0 : (exited_q[p] | exit_i);
          isolated_q[p] <= isolated_q[p] | isolate_taken;
          released_q[p] <= released_q[p] || release_taken[p];
        end
      end
    end
  end

  // Both copies of the sequencer state hold the same value, copy B inverted
  logic copies_same;

  assign copies_same = stored_b_i == ~stored_a_i && stored_ctrl_b_i == ~stored_ctrl_a_i &&
      stored_hint_b_i == ~stored_hint_a_i && stored_shake_b_i == ~stored_shake_a_i &&
      stored_ctrl_a_i == seq_decode(
      stored_a_i
  ) && ctrl_a_i == seq_decode(
      state_a_i
  );

`ifdef LOCK_COPIES
  copies_match :
  assert property (@(posedge clk_i) !rst_ni || copies_same);

  // Strengthening invariant of the induction
  logic table_sound;

  assign table_sound = table_rules(state_a_i) == '1;

  table_consistent :
  assert property (@(posedge clk_i) !rst_ni || table_sound);

  // Both rails always agree
  rails_agree :
  assert property (@(posedge clk_i) !rst_ni || (locked | free) == '1);
`else
  // Proved on its own by the copies task, which assumes nothing of the protocol. Taking it
  // as given here lets the prover treat copy B as a function of copy A.
  always_comb begin
    if (rst_ni) assume (copies_same);
  end

  // Strengthening invariants of the induction. The table rules hold by the copies task as
  // well, we prove them again here so that this task stands on its own.
  logic table_sound;

  assign table_sound = table_rules(state_a_i) == '1;

  table_consistent :
  assert property (@(posedge clk_i) !rst_ni || table_sound);

  logic [NUM_RISE_RULES-1:0] rise_sound;

  assign rise_sound = rise_rules(state_a_i, armed_q, locked_q, free_q, rise);

  for (genvar r = 0; r < NUM_RISE_RULES; r++) begin : g_rise_rule
    rise_ledger :
    assert property (@(posedge clk_i) !rst_ni || rise_sound[r]);
  end

`ifndef LOCK_EXIT_ONLY
  logic [NUM_JOIN_RULES-1:0] join_sound;

  assign join_sound = join_rules(state_a_i, join_seen_q);

  for (genvar r = 0; r < NUM_JOIN_RULES; r++) begin : g_join_rule
    join_ledger :
    assert property (@(posedge clk_i) !rst_ni || join_sound[r]);
  end
`endif

`ifndef LOCK_JOIN_ONLY
  logic [NUM_EXIT_RULES-1:0] exit_sound;

  assign exit_sound = exit_rules(state_a_i, rise, together_q, exited_q, isolated_q);

  for (genvar r = 0; r < NUM_EXIT_RULES; r++) begin : g_exit_rule
    exit_ledger :
    assert property (@(posedge clk_i) !rst_ni || exit_sound[r]);
  end
`endif

  // The exit task leaves out the lock rule and the join task the unlock rule, so that the
  // prover can work on each alone
  for (genvar p = 0; p < NUM_CORES; p++) begin : g_port
`ifndef LOCK_EXIT_ONLY
    // A port locks only at the reset step of a join that took N JOIN reads, its own among them
    lock_after_join :
    assert property (@(posedge clk_i) !rst_ni || !rise[p] || (join_seen_q[p] && count_of(
        join_seen_q
    ) >= {1'b0, stat_i.join_size} && count_of(
        rise
    ) == {1'b0, stat_i.join_size}));
`endif

`ifndef LOCK_JOIN_ONLY
    // A port unlocks only when every core that locked with it has read EXIT or was isolated,
    // when its own core is isolated, or at its own group's safe release
    unlock_after_exit :
    assert property (@(posedge clk_i) !rst_ni || !fall[p] || isolated_q[p][p] || released_q[p] ||
        (together_q[p] & ~(exited_q[p] | isolated_q[p])) == '0);
`endif
  end

  // Reachability of the checks above
  lock_reached :
  cover property (@(posedge clk_i) rst_ni && rise != '0);

  unlock_reached :
  cover property (@(posedge clk_i) rst_ni && fall != '0);
`endif

endmodule
