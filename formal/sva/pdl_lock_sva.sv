// Lock indicator changes as concurrent assertions, bound to the sequencer harness
module pdl_lock_sva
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

  localparam int unsigned NUM_CHECKS = 6;

  int unsigned hits[NUM_CHECKS] = '{default: 0};
  int unsigned failures[NUM_CHECKS] = '{default: 0};

  default clocking cb @(posedge clk_i);
  endclocking

  core_mask_t locked;
  core_mask_t free;
  core_mask_t rise;
  core_mask_t fall;
  core_mask_t join_shown;
  core_mask_t locked_past;
  core_mask_t free_past;

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      locked[p] = lock_i[p] == 2'b10;
      free[p] = lock_i[p] == 2'b01;
      join_shown[p] = win_i[p].valid && win_i[p].op == WIN_JOIN && stat_i.call[p] &&
          stat_i.join_state == JOIN_BARRIER;
    end
    rise = free_past & locked;
    fall = locked_past & free;
  end

  // Per locked port: the ports that locked with it, and which of those cores read EXIT or
  // were isolated since. A BUSY answer to the group starts the exit count again.
  core_mask_t join_seen;
  core_mask_t [NUM_CORES-1:0] together;
  core_mask_t [NUM_CORES-1:0] exited;
  core_mask_t [NUM_CORES-1:0] isolated;
  core_mask_t released;
  core_mask_t busy_answer;

  // A port isolated out of the group may have locked with another group since
  always_comb begin
    busy_answer = '0;
    for (int unsigned q = 0; q < NUM_CORES; q++) begin
      if (answer_i[q].valid && answer_i[q].data == WIN_CODE_BUSY) begin
        for (int unsigned p = 0; p < NUM_CORES; p++) begin
          if (together[q][p] && together[p][q]) busy_answer[p] = 1'b1;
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
                together[p]
            ))
          release_taken[p] = 1'b1;
      end
    end
  end

  logic armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b0;
      locked_past <= '0;
      free_past <= '0;
      join_seen <= '0;
      together <= '0;
      exited <= '0;
      isolated <= '0;
      released <= '0;
    end else begin
      armed <= 1'b1;
      locked_past <= locked;
      free_past <= free;
      join_seen <= (stat_i.join_state == JOIN_IDLE) ? '0 : (join_seen | join_shown);
      for (int unsigned p = 0; p < NUM_CORES; p++) begin
        if (rise[p]) begin
          together[p] <= rise;
          exited[p]   <= '0;
          isolated[p] <= isolate_taken;
          released[p] <= 1'b0;
        end else begin
          exited[p]   <= busy_answer[p] ? '0 : (exited[p] | exit_i);
          isolated[p] <= isolated[p] | isolate_taken;
          released[p] <= released[p] || release_taken[p];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      hits[0]++;
      if (rise != '0) hits[1]++;
      if (fall != '0) hits[2]++;
      hits[3]++;
      hits[4]++;
      hits[5]++;
    end
  end

  rails_agree :
  assert property (disable iff (!rst_ni) (locked | free) == '1)
  else begin
    failures[0]++;
    $error("lock rails disagree: %b", lock_i);
  end

  for (genvar p = 0; p < NUM_CORES; p++) begin : g_port
    lock_after_join :
    assert property (disable iff (!rst_ni) rise[p] |-> join_seen[p] && $countones(
        join_seen
    ) >= int'(stat_i.join_size) && $countones(
        rise
    ) == int'(stat_i.join_size))
    else begin
      failures[1]++;
      $error("port %0d locked without a join of its own", p);
    end

    unlock_after_exit :
    assert property (disable iff (!rst_ni) fall[p] |-> isolated[p][p] || released[p] ||
        (together[p] & ~(exited[p] | isolated[p])) == '0)
    else begin
      failures[2]++;
      $error("port %0d unlocked before every member left", p);
    end
  end

  copies_match :
  assert property (disable iff (!rst_ni) stored_b_i == ~stored_a_i &&
      stored_ctrl_b_i == ~stored_ctrl_a_i && stored_hint_b_i == ~stored_hint_a_i &&
      stored_shake_b_i == ~stored_shake_a_i && stored_ctrl_a_i == seq_decode(
      stored_a_i
  ) && ctrl_a_i == seq_decode(
      state_a_i
  ))
  else begin
    failures[3]++;
    $error("sequencer copies differ");
  end

  // Strengthening invariant of the copy proof
  table_consistent :
  assert property (disable iff (!rst_ni) table_rules(state_a_i) == '1)
  else begin
    failures[4]++;
    $error("group table rules broken: %b", table_rules(state_a_i));
  end

  // Strengthening invariants of the lock and unlock proofs
  logic [NUM_RISE_RULES-1:0] rise_sound;
  logic [NUM_JOIN_RULES-1:0] join_sound;
  logic [NUM_EXIT_RULES-1:0] exit_sound;

  assign rise_sound = rise_rules(state_a_i, armed, locked_past, free_past, rise);
  assign join_sound = join_rules(state_a_i, join_seen);
  assign exit_sound = exit_rules(state_a_i, rise, together, exited, isolated);

  ledgers_consistent :
  assert property (disable iff (!rst_ni) rise_sound == '1 && join_sound == '1 && exit_sound == '1)
  else begin
    failures[5]++;
    $error("checker ledgers broken: rise %b, join %b, exit %b", rise_sound, join_sound, exit_sound);
  end

endmodule

bind pdl_lock_harness pdl_lock_sva u_lock_sva (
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
