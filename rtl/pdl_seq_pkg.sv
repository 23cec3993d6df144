// Sequencer state and control types, shared by the two table copies and the top
package pdl_seq_pkg;
  import pdl_pkg::*;

  localparam int unsigned STEP_W = 5;
  localparam int unsigned FRAME_STEP_W = 4;
  localparam logic [FRAME_STEP_W-1:0] FRAME_STEP_DONE = FRAME_STEP_W'(FRAME_RESET_CYCLES + 1);
  localparam logic [STEP_W-1:0] RESET_STEP_LAST = STEP_W'(RESET_CYCLES - 1);
  localparam logic [STEP_W-1:0] RELEASE_STEP_LAST = STEP_W'(MAX_SLOTS - 1);

  // Everything that is held twice
  typedef struct packed {
    group_table_t table_q;
    join_state_e join_state;
    logic [1:0] join_size;
    core_mask_t snapshot;
    core_mask_t call;
    core_mask_t arrived;
    core_mask_t accepted;
    core_idx_t pointer;
    logic drained;
    logic join_refused;
    logic join_opened;
    core_mask_t untested;
    core_mask_t held;
    core_mask_t exit_arrived;
    core_mask_t released;
    core_mask_t [NUM_GROUPS-1:0] formed;
    logic [NUM_GROUPS-1:0] exit_success;
    logic [NUM_GROUPS-1:0] exit_waiting;
    logic [NUM_GROUPS-1:0] exit_rearm;
    logic [NUM_GROUPS-1:0] exit_lead;
    logic [NUM_GROUPS-1:0][1:0] exit_since;
    logic [NUM_GROUPS-1:0][1:0] exit_age;
    entry_mask_t tail_compare;
    logic [NUM_GROUPS-1:0] rewarm;
    logic [NUM_GROUPS-1:0][STEP_W-1:0] step;
    logic [FRAME_STEP_W-1:0] frame_step;
    logic trigger;
  } seq_state_t;

  // Registered decodes of one copy
  typedef struct packed {
    port_ctrl_t [NUM_CORES-1:0] port;
    core_ctrl_t [NUM_CORES-1:0] core;
    vote_ctrl_t vote;
    entry_mask_t cmp_enable;
    core_mask_t locked;
    core_mask_t drain;
    win_status_t [NUM_CORES-1:0] status;
  } seq_ctrl_t;

  // Ports that carry a group
  typedef struct packed {
    core_mask_t port;
    logic [NUM_CORES-1:0] group;
  } carried_t;

  // Decisions of one cycle
  typedef struct packed {
    win_rsp_t [NUM_CORES-1:0] answer;
    err_flags_t err;
    logic boundary;
    logic regroup;
  } seq_event_t;

  // Decisions of one cycle that follow the cores' EXIT handshakes and R handshakes
  typedef struct packed {
    core_mask_t [NUM_GROUPS-1:0] leaving;
    logic [NUM_GROUPS-1:0] dissolving;
    // Exit granted unless the voted path is busy
    logic [NUM_GROUPS-1:0] granted;
    logic [NUM_GROUPS-1:0] started;
  } seq_late_t;

  // Entries of the exit tail's held slot-1 tap, by which core of the entry leaves
  typedef struct packed {
    entry_mask_t first_kept;
    entry_mask_t first_staying;
    entry_mask_t second_kept;
    entry_mask_t second_staying;
  } held_sides_t;

  // What a cycle's EXIT and R handshakes may still change, formed from the state and the early
  // inputs of that cycle and registered with the handshakes
  typedef struct packed {
    logic [NUM_GROUPS-1:0] answer_open;
    core_mask_t [NUM_GROUPS-1:0] answer_need;
    logic [NUM_GROUPS-1:0] answer_busy;
    core_mask_t [NUM_GROUPS-1:0] arrive_mask;
    logic [NUM_GROUPS-1:0] arrive_state;
    logic [NUM_GROUPS-1:0] tail;
    core_mask_t [NUM_GROUPS-1:0] due;
    core_mask_t [NUM_GROUPS-1:0] lead;
    logic [NUM_GROUPS-1:0] lead_taken;
    held_sides_t held;
  } seq_hint_t;

  function automatic logic [2:0] count_of(core_mask_t mask);
    logic [2:0] count;
    count = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) count = count + 3'(mask[c]);
    return count;
  endfunction

  function automatic core_idx_t lowest(core_mask_t mask);
    core_idx_t index;
    index = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (mask[c]) index = core_idx_t'(c);
    end
    return index;
  endfunction

  // Slot of a core among the cores its group was formed with, in core-index order
  function automatic slot_t slot_in(core_mask_t formed, logic [1:0] size, int unsigned core);
    logic [2:0] rank;
    rank = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (c < core && formed[c]) rank = rank + 3'd1;
    end
    if (size == 2'd2) return (rank == 3'd0) ? 2'd0 : 2'd2;
    return slot_t'(rank);
  endfunction

  // Entries that only the deskew's held slot-1 tap aligns in a triple's exit tail
  //
  // A released slot-1 member's output of the cycle it took the EXIT answer reaches the compare
  // in its release cycle, whenever it took the answer. A released slot-0 member's output
  // there is of two cycles before, which is compared up to the cycle after its own release
  // cycle. Everything but the leaving mask comes from the state, so we form it one cycle
  // ahead as four entry masks, for the first or second core of an entry leaving while the
  // other is kept or stays. Since is the tail's distance in the next cycle.
  function automatic held_sides_t held_sides(core_mask_t members, logic [1:0] size,
                                             core_mask_t formed, core_mask_t released,
                                             logic [1:0] since);
    held_sides_t sides;
    core_mask_t held;
    core_mask_t staying;
    core_mask_t kept;
    sides = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      slot_t slot;
      slot = slot_in(formed, size, c);
      held[c] = members[c] && !released[c] && slot == 2'd1;
      staying[c] = members[c] && !released[c];
      kept[c] = members[c] && slot == 2'd0 && since != 2'd3;
    end
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      core_idx_t first;
      core_idx_t second;
      first = core_idx_t'(entry_first(e));
      second = core_idx_t'(entry_second(e));
      sides.first_kept[e] = held[first] && kept[second];
      sides.first_staying[e] = held[first] && staying[second];
      sides.second_kept[e] = held[second] && kept[first];
      sides.second_staying[e] = held[second] && staying[first];
    end
    return sides;
  endfunction

  function automatic entry_mask_t held_entries(held_sides_t sides, core_mask_t leaving);
    entry_mask_t mask;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      core_idx_t first;
      core_idx_t second;
      first = core_idx_t'(entry_first(e));
      second = core_idx_t'(entry_second(e));
      mask[e] = (leaving[first] && (sides.first_kept[e] ||
                                    (sides.first_staying[e] && !leaving[second]))) ||
          (leaving[second] && (sides.second_kept[e] ||
                               (sides.second_staying[e] && !leaving[first])));
    end
    return mask;
  endfunction

  // Ports that carry a group, and the group each carries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic carried_t carried_of(seq_state_t state);
    carried_t carried;
    carried = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (state.table_q.group[g].state != GROUP_NONE &&
          !state.released[state.table_q.group[g].port]) begin
        carried.port[state.table_q.group[g].port]  = 1'b1;
        carried.group[state.table_q.group[g].port] = 1'(g);
      end
    end
    return carried;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Datapath controls of a state, registered by each copy
  // The decode reads the table, the join state and the step counters only. The copies form
  // the carried ports of the next state apart, from the current state, so that the group
  // machines' next-state logic stays off the port and source decode.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_ctrl_t seq_decode_carried(seq_state_t state, carried_t carried_ports);
    seq_ctrl_t ctrl;
    logic frame_busy;
    core_mask_t carried;
    logic [NUM_CORES-1:0] carried_group;

    ctrl = '0;
    frame_busy = state.frame_step != FRAME_STEP_DONE;
    carried = carried_ports.port;
    carried_group = carried_ports.group;

    // Cores
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_entry_t  core;
      group_entry_t entry;
      core = state.table_q.core[c];
      entry = state.table_q.group[core.group_id];
      ctrl.core[c].source = core_idx_t'(c);
      ctrl.core[c].vector = VEC_OWN;
      ctrl.core[c].warm_reset = frame_busy || core.isolated || state.held[c];
      if (core.member) begin
        ctrl.core[c].source = entry.port;
        ctrl.core[c].slot   = core.slot;
        ctrl.core[c].voted  = entry.size == 2'd3;
        ctrl.core[c].vector = state.rewarm[core.group_id] ? VEC_OWNER : VEC_RESTORE;
        unique case (entry.state)
          GROUP_RESET: ctrl.core[c].warm_reset = 1'b1;
          // The group port's delayed view still carries readys from before the flush, so
          // members held here look at their own flushed or quiet port instead
          GROUP_QUIESCE, GROUP_SAFE: begin
            ctrl.core[c].warm_reset = 1'b1;
            ctrl.core[c].source = core_idx_t'(c);
            ctrl.core[c].slot = '0;
            ctrl.core[c].voted = 1'b0;
          end
          GROUP_RELEASE:
          ctrl.core[c].warm_reset = frame_busy || state.step[core.group_id] < STEP_W'(core.slot);
          default: ctrl.core[c].warm_reset = frame_busy;
        endcase
        // A pair checker's view passes the answer once the leader's distance since it took
        // the answer exceeds the checker's slot, and from then on it shows the released
        // leader's own traffic
        ctrl.core[c].tail_hold = entry.size == 2'd2 && core.slot != '0 &&
            state.exit_lead[core.group_id] && state.exit_since[core.group_id] > core.slot;
      end else if (core.isolated && carried[c]) begin
        // An isolated owner must not see its own port, which still carries the group, nor the
        // port of a member already released by the exit, which runs free
        ctrl.core[c].source = lowest(
            state.table_q.group[carried_group[c]].members & ~state.released
        );
      end
    end

    // Ports
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      group_entry_t entry;
      ctrl.port[p].mode = PORT_FREE;
      if (carried[p]) begin
        entry = state.table_q.group[carried_group[p]];
        ctrl.port[p].mode = (entry.size == 2'd3) ? PORT_VOTED : PORT_PAIR;
        ctrl.port[p].hold = state.exit_success[carried_group[p]] || entry.state == GROUP_RESET;
        ctrl.port[p].flush = entry.state == GROUP_QUIESCE || entry.state == GROUP_SAFE;
        ctrl.port[p].clear = entry.state == GROUP_RESET;
      end else if (state.table_q.core[p].member) begin
        // A quiet port sinks whatever still arrives
        entry = state.table_q.group[state.table_q.core[p].group_id];
        ctrl.port[p].mode = PORT_QUIET;
        ctrl.port[p].hold = 1'b1;
        ctrl.port[p].flush = 1'b1;
        ctrl.port[p].clear = entry.state == GROUP_RESET;
      end else begin
        ctrl.port[p].flush = state.held[p] || state.table_q.core[p].isolated;
      end
      if (frame_busy) ctrl.port[p].flush = 1'b1;
      ctrl.locked[p] = carried[p] || state.table_q.core[p].member;
      ctrl.drain[p]  = state.join_state == JOIN_DRAIN && state.accepted[p];
      if (ctrl.drain[p] && state.drained) ctrl.port[p].hold = 1'b1;
    end

    // Voted path and compare entries
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_entry_t entry;
      logic compared;
      core_mask_t aligned;
      entry = state.table_q.group[g];
      if (entry.state != GROUP_NONE && entry.size == 2'd3) begin
        ctrl.vote.active = 1'b1;
        ctrl.vote.port   = entry.port[0];
        for (int unsigned c = 0; c < NUM_CORES; c++) begin
          if (state.formed[g][c]) begin
            ctrl.vote.member[slot_in(state.formed[g], entry.size, c)] = core_idx_t'(c);
            ctrl.vote.live[slot_in(state.formed[g], entry.size, c)] = entry.members[c] &&
                !state.released[c];
          end
        end
        ctrl.vote.hold_write = state.exit_success[g] || entry.state == GROUP_RESET;
        ctrl.vote.hold_read = state.exit_success[g] || entry.state == GROUP_RESET;
        ctrl.vote.flush = entry.state == GROUP_QUIESCE || entry.state == GROUP_SAFE;
        ctrl.vote.port_free = state.released[entry.port];
      end
      compared = entry.state == GROUP_LOCKED || entry.state == GROUP_EXIT ||
          (entry.state == GROUP_RELEASE && state.step[g] == RELEASE_STEP_LAST);

      // Exit tail. A released slot-0 member keeps its tap, and its free outputs reach the
      // compare two cycles after its release. A released slot-1 member's last compare comes
      // from the held tap and is added apart (tail_compare). A released slot-2 member's
      // entries stop at its release.
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        aligned[c] = entry.members[c] &&
            (!state.released[c] ||
             (slot_in(state.formed[g], entry.size, c) == 2'd0 && state.exit_since[g] != 2'd3));
      end

      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (compared && aligned[entry_first(e)] && aligned[entry_second(e)])
          ctrl.cmp_enable[e] = 1'b1;
      end
    end

    // STATUS words, a group port answers with its owner's view
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      core_entry_t core;
      core = state.table_q.core[p];
      ctrl.status[p].core = core_idx_t'(p);
      ctrl.status[p].isolated = state.untested[p];
      ctrl.status[p].call = state.call[p];
      ctrl.status[p].locked = ctrl.locked[p];
      if (carried[p]) begin
        ctrl.status[p].size = state.table_q.group[carried_group[p]].size;
        ctrl.status[p].group_id = carried_group[p];
      end else if (core.member) begin
        ctrl.status[p].size = state.table_q.group[core.group_id].size;
        ctrl.status[p].group_id = core.group_id;
        ctrl.status[p].slot = core.slot;
      end
    end

    return ctrl;
  endfunction

  function automatic seq_ctrl_t seq_decode(seq_state_t state);
    return seq_decode_carried(state, carried_of(state));
  endfunction

  // Exit answers, releases and dissolves of the last cycle's handshakes
  function automatic seq_late_t seq_late_of(seq_state_t early, seq_hint_t hint, core_mask_t exits,
                                            core_mask_t rfires);
    seq_late_t late;
    late = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic lead_now;
      core_mask_t staying;
      lead_now = hint.lead_taken[g] || (rfires & hint.lead[g]) != '0;
      staying = early.table_q.group[g].members & ~early.released;
      if (hint.tail[g]) late.leaving[g] = hint.due[g] & rfires;
      late.dissolving[g] = hint.tail[g] && (staying & ~late.leaving[g]) == '0;
      late.started[g] = hint.tail[g] && !hint.lead_taken[g] && lead_now;
      late.granted[g] = hint.answer_open[g] && !hint.answer_busy[g] &&
          (exits & hint.answer_need[g]) == hint.answer_need[g];
    end
    return late;
  endfunction

  // The state with the last cycle's handshakes applied to the state registered without them
  function automatic seq_state_t seq_apply(seq_state_t early, seq_hint_t hint, seq_late_t late,
                                           core_mask_t exits);
    seq_state_t state;
    core_mask_t leaving;
    state = early;
    leaving = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) leaving = leaving | late.leaving[g];
    state.tail_compare = state.tail_compare | held_entries(hint.held, leaving);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      core_mask_t members;
      core_mask_t arrivals;
      logic answered;
      members = early.table_q.group[g].members;
      arrivals = exits & hint.arrive_mask[g];
      answered = hint.answer_open[g] &&
          (exits & hint.answer_need[g]) == hint.answer_need[g];

      // Arrivals and the exit answer
      if (answered && hint.answer_busy[g]) begin
        state.table_q.group[g].state = GROUP_LOCKED;
        state.exit_arrived = state.exit_arrived & ~members;
        state.exit_waiting[g] = 1'b1;
      end else begin
        state.exit_arrived = state.exit_arrived | arrivals;
        if (hint.arrive_state[g] && arrivals != '0) state.table_q.group[g].state = GROUP_EXIT;
        if (answered) begin
          state.table_q.group[g].state = GROUP_EXIT;
          state.exit_success[g] = 1'b1;
          state.exit_lead[g] = 1'b0;
          state.exit_since[g] = '0;
          state.exit_age[g] = '0;
        end
      end

      // Exit tail
      if (late.started[g]) begin
        state.exit_lead[g]  = 1'b1;
        state.exit_since[g] = 2'd1;
      end
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (late.leaving[g][c]) begin
          state.released[c] = 1'b1;
          state.table_q.core[c] = '0;
        end
      end
      if (late.dissolving[g]) begin
        state.table_q.group[g] = '0;
        state.formed[g] = '0;
        state.released = state.released & ~members;
        state.exit_arrived = state.exit_arrived & ~members;
        state.exit_success[g] = 1'b0;
        state.exit_lead[g] = 1'b0;
        state.exit_since[g] = '0;
        state.exit_age[g] = '0;
      end
    end
    return state;
  endfunction

  // Controls of the state from the decode of its early part and the late decisions
  //
  // The early state is the state registered as if no core had an EXIT or R handshake in the
  // last cycle. Those handshakes can only grant an exit, release members in an exit tail and
  // dissolve a group, so we patch the few controls these change instead of decoding the
  // whole table after them. The result equals seq_decode of the full state in every state
  // with disjoint groups.
  function automatic seq_ctrl_t seq_patch(seq_ctrl_t early_ctrl, seq_state_t early,
                                          carried_t early_carried, seq_late_t late);
    seq_ctrl_t ctrl;
    logic frame_busy;
    core_mask_t carried;
    logic [NUM_CORES-1:0] carried_group;
    core_mask_t leaving;
    core_mask_t freed;

    ctrl = early_ctrl;
    frame_busy = early.frame_step != FRAME_STEP_DONE;
    carried = early_carried.port;
    carried_group = early_carried.group;

    leaving = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      leaving = leaving | late.leaving[g];
    end
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      freed[p] = leaving[p] || (carried[p] && late.dissolving[carried_group[p]]);
    end

    // Cores released now run free, an isolated owner gets its own port back or looks at a
    // member that has not left yet
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (leaving[c]) begin
        ctrl.core[c] = '0;
        ctrl.core[c].source = core_idx_t'(c);
        ctrl.core[c].vector = VEC_OWN;
        ctrl.core[c].warm_reset = frame_busy || early.held[c];
      end else if (freed[c] && early.table_q.core[c].isolated) begin
        ctrl.core[c].source = core_idx_t'(c);
      end else if (carried[c] && early.table_q.core[c].isolated) begin
        ctrl.core[c].source = lowest(
            early.table_q.group[carried_group[c]].members & ~early.released & ~leaving
        );
      end
    end

    // Freed ports, and the hold after a SUCCESS answer
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (freed[p]) begin
        ctrl.port[p].mode = PORT_FREE;
        ctrl.port[p].clear = 1'b0;
        ctrl.port[p].flush = early.held[p] || early.table_q.core[p].isolated || frame_busy;
        ctrl.port[p].hold = ctrl.drain[p] && early.drained;
        ctrl.locked[p] = 1'b0;
        ctrl.status[p].locked = 1'b0;
        ctrl.status[p].size = '0;
        ctrl.status[p].group_id = 1'b0;
        ctrl.status[p].slot = '0;
      end else if (carried[p] && late.granted[carried_group[p]]) begin
        ctrl.port[p].hold = 1'b1;
      end
    end

    // Voted path
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_entry_t entry;
      entry = early.table_q.group[g];
      if (entry.state != GROUP_NONE && entry.size == 2'd3) begin
        if (late.dissolving[g]) begin
          ctrl.vote = '0;
        end else begin
          if (late.granted[g]) begin
            ctrl.vote.hold_write = 1'b1;
            ctrl.vote.hold_read  = 1'b1;
          end
          for (int unsigned c = 0; c < NUM_CORES; c++) begin
            if (early.formed[g][c] && late.leaving[g][c])
              ctrl.vote.live[slot_in(early.formed[g], entry.size, c)] = 1'b0;
          end
          if (late.leaving[g][entry.port]) ctrl.vote.port_free = 1'b1;
        end
      end
    end

    // Compare entries, formed anew with this cycle's releases. An exit tail that starts now
    // has its distance at 1.
    ctrl.cmp_enable = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_entry_t entry;
      logic compared;
      core_mask_t aligned;
      entry = early.table_q.group[g];
      compared = !late.dissolving[g] &&
          (entry.state == GROUP_LOCKED || entry.state == GROUP_EXIT ||
           (entry.state == GROUP_RELEASE && early.step[g] == RELEASE_STEP_LAST));
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        aligned[c] = entry.members[c] && (!(early.released[c] || leaving[c]) ||
                                          (slot_in(early.formed[g], entry.size, c) == 2'd0 &&
                                           (late.started[g] || early.exit_since[g] != 2'd3)));
      end
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (compared && aligned[entry_first(e)] && aligned[entry_second(e)])
          ctrl.cmp_enable[e] = 1'b1;
      end
    end

    return ctrl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
