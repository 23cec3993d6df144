// Group table invariants that close the induction of the sequencer copy proof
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
            state.exit_since[g] != '0)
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
            (!state.exit_success[g] && (state.exit_lead[g] || state.exit_since[g] != '0)))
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

endpackage
