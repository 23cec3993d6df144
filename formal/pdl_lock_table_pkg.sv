// Invariants of the group table and of the lock checker's ledgers that close the inductions
package pdl_lock_table_pkg;
  import pdl_pkg::*;
  import pdl_seq_pkg::*;

  localparam int unsigned NUM_RULES = 10;

  // One bit per rule, cleared where the state breaks it. The copy proof holds only with
  // them, because the control patch equals the decode of the next state only in states
  // whose groups are disjoint and whose table agrees with its group entries.
  function automatic logic [NUM_RULES-1:0] table_rules(seq_state_t state);
    logic [NUM_RULES-1:0] rules;
    core_mask_t live_members;
    rules = '1;
    live_members = '0;

    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_entry_t entry;
      entry = state.table_q.group[g];

      // Idle group entries are empty
      if (entry.state == GROUP_NONE) begin
        if (entry != '0 || state.formed[g] != '0 || state.exit_success[g] || state.exit_lead[g] ||
            state.exit_since[g] != '0 || state.exit_age[g] != '0)
          rules[0] = 1'b0;
      end else begin
        // Live group: its size, and the members among the cores it was formed with
        if (!(entry.size == 2'd2 || entry.size == 2'd3) ||
            count_of(state.formed[g]) != {1'b0, entry.size} ||
            entry.port != lowest(state.formed[g]) || (entry.members & ~state.formed[g]) != '0)
          rules[1] = 1'b0;
        if ((live_members & entry.members) != '0) rules[2] = 1'b0;
        live_members = live_members | entry.members;

        // Members still in the group hold their table entries, released ones hold none
        for (int unsigned c = 0; c < NUM_CORES; c++) begin
          core_entry_t core;
          core = state.table_q.core[c];
          if (entry.members[c] && !state.released[c] &&
              !(core.member && core.group_id == 1'(g) && !core.isolated &&
                core.slot == slot_in(state.formed[g], entry.size, c)))
            rules[3] = 1'b0;
          if (entry.members[c] && state.released[c] && core != '0) rules[4] = 1'b0;
        end

        // An owner isolated out of its group stays isolated while the group lives
        if (!entry.members[entry.port] &&
            (state.released[entry.port] || !state.table_q.core[entry.port].isolated))
          rules[5] = 1'b0;

        // Exit tail counters run only after a SUCCESS answer
        if ((state.exit_success[g] && !(entry.state == GROUP_LOCKED || entry.state == GROUP_EXIT)) ||
            (!state.exit_success[g] &&
             (state.exit_lead[g] || state.exit_since[g] != '0 || state.exit_age[g] != '0)))
          rules[6] = 1'b0;
      end
    end

    // Table members belong to a live group, released cores too
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_entry_t core;
      core = state.table_q.core[c];
      if (core.member && (core.isolated || !state.table_q.group[core.group_id].members[c] ||
                          state.table_q.group[core.group_id].state == GROUP_NONE))
        rules[7] = 1'b0;
      if (state.released[c] && !live_members[c]) rules[7] = 1'b0;
    end

    // An open join holds only free cores and fits beside the live groups
    begin
      core_mask_t taken;
      logic [1:0] groups;
      logic triple;
      taken = state.released;
      groups = '0;
      triple = 1'b0;
      for (int unsigned c = 0; c < NUM_CORES; c++)
        if (state.table_q.core[c].member || state.table_q.core[c].isolated) taken[c] = 1'b1;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (state.table_q.group[g].state != GROUP_NONE) begin
          groups = groups + 2'd1;
          if (state.table_q.group[g].size == 2'd3) triple = 1'b1;
        end
      end
      // A triple has no other group beside it, and two pairs have their own ports
      if (triple && groups != 2'd1) rules[9] = 1'b0;
      if (groups == 2'd2 && state.table_q.group[0].port == state.table_q.group[1].port)
        rules[9] = 1'b0;

      unique case (state.join_state)
        JOIN_IDLE: if (state.accepted != '0 || state.drained) rules[8] = 1'b0;
        JOIN_BARRIER, JOIN_DRAIN: begin
          if (!(state.join_size == 2'd2 || state.join_size == 2'd3) ||
              (state.join_size == 2'd3 && groups != 2'd0) ||
              (state.join_size == 2'd2 && (groups == 2'd2 || triple)))
            rules[8] = 1'b0;
          if (state.join_state == JOIN_BARRIER &&
              (state.accepted != '0 || state.drained || (state.arrived & ~state.call) != '0 ||
               (state.call & taken) != '0 || count_of(state.arrived) >= {1'b0, state.join_size}))
            rules[8] = 1'b0;
          if (state.join_state == JOIN_DRAIN &&
              ((state.accepted & taken) != '0 ||
               count_of(state.accepted) != {1'b0, state.join_size}))
            rules[8] = 1'b0;
        end
        default: rules[8] = 1'b0;
      endcase
    end

    return rules;
  endfunction

  localparam int unsigned NUM_RISE_RULES = 3;
  localparam int unsigned NUM_JOIN_RULES = 2;
  localparam int unsigned NUM_EXIT_RULES = 8;

  // The checker's view of the previous cycle's rails against the state. A port rises exactly
  // in the first reset cycle of a group that has just formed, which is the only reset cycle
  // that is not a warm reset of the group.
  function automatic logic [NUM_RISE_RULES-1:0] rise_rules(seq_state_t state, logic armed,
                                                           core_mask_t locked_past,
                                                           core_mask_t free_past, core_mask_t rise);
    logic [NUM_RISE_RULES-1:0] rules;
    core_mask_t formed_now;
    rules = '1;
    formed_now = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (state.table_q.group[g].state == GROUP_RESET && state.step[g] == '0 && !state.rewarm[g])
        formed_now = formed_now | state.formed[g];

      // Step counters run in the reset and the release only, and within them
      unique case (state.table_q.group[g].state)
        GROUP_RESET: if (state.step[g] > RESET_STEP_LAST) rules[2] = 1'b0;
        GROUP_RELEASE: if (state.step[g] > RELEASE_STEP_LAST) rules[2] = 1'b0;
        default: if (state.step[g] != '0) rules[2] = 1'b0;
      endcase
    end
    if (rise != formed_now) rules[0] = 1'b0;
    if (armed && free_past != ~locked_past) rules[1] = 1'b0;
    return rules;
  endfunction

  // The checker's JOIN reads hold every core the barrier has taken
  function automatic logic [NUM_JOIN_RULES-1:0] join_rules(seq_state_t state,
                                                           core_mask_t join_seen);
    logic [NUM_JOIN_RULES-1:0] rules;
    rules = '1;
    if (state.join_state == JOIN_BARRIER && (state.arrived & ~join_seen) != '0) rules[0] = 1'b0;
    if (state.join_state == JOIN_DRAIN && (state.accepted & ~join_seen) != '0) rules[1] = 1'b0;
    return rules;
  endfunction

  // The checker's sets of a locked port against the group that locks it. The group counts
  // EXIT reads only in some of its states, the checker in every cycle since the port locked,
  // so the group's count is a subset of the checker's.
  function automatic logic [NUM_EXIT_RULES-1:0] exit_rules(
      seq_state_t state, core_mask_t rise, core_mask_t [NUM_CORES-1:0] together,
      core_mask_t [NUM_CORES-1:0] exited, core_mask_t [NUM_CORES-1:0] isolated);
    logic [NUM_EXIT_RULES-1:0] rules;
    carried_t carried;
    core_mask_t counting;
    rules   = '1;
    carried = carried_of(state);

    // Locked ports, whose sets start at the end of the cycle they rise
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      logic group;
      group_entry_t entry;
      group = carried.port[p] ? carried.group[p] : state.table_q.core[p].group_id;
      entry = state.table_q.group[group];
      if (carried.port[p] || state.table_q.core[p].member) begin
        if (!rise[p] && together[p] != state.formed[group]) rules[0] = 1'b0;
        if ((state.formed[group] & ~entry.members & ~isolated[p]) != '0) rules[1] = 1'b0;
        if ((state.exit_arrived & entry.members & ~exited[p]) != '0) rules[2] = 1'b0;

        // A BUSY answer of another group reaches this port's count only if each group was
        // formed with a core of the other. The older group's locked cores were never free
        // while the younger one formed, so this cannot happen.
        for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
          group_entry_t other;
          other = state.table_q.group[g];
          if (1'(g) != group && other.state != GROUP_NONE && !state.released[other.port] &&
              state.formed[group][other.port] && state.formed[g][p])
            rules[5] = 1'b0;
        end
      end
    end

    // Groups
    counting = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_entry_t entry;
      entry = state.table_q.group[g];
      if (state.exit_success[g] && (entry.members & ~state.exit_arrived) != '0) rules[3] = 1'b0;
      // Members leave only in an exit tail, which a safe request may cut short
      if ((entry.members & state.released) != '0 && !state.exit_success[g] &&
          entry.state != GROUP_SAFE)
        rules[6] = 1'b0;
      // A waiting BUSY answer shows the group in EXIT, which must not hide a safe state. It
      // may outlast the group's dissolve.
      if (state.exit_waiting[g] &&
          !(entry.state == GROUP_LOCKED || entry.state == GROUP_EXIT || entry.state == GROUP_NONE))
        rules[7] = 1'b0;
      if (entry.state == GROUP_RELEASE || entry.state == GROUP_LOCKED || entry.state == GROUP_EXIT)
        counting = counting | entry.members;
    end
    if ((state.exit_arrived & ~counting) != '0) rules[4] = 1'b0;

    return rules;
  endfunction

endpackage
