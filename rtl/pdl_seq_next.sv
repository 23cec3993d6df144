// Next state of the group sequencer: join machine, group machines and the group table
//
// One cycle of the sequencer as a pure function of the current state and the inputs. Window
// answers are given in the cycle an access is presented, so each access is decided exactly
// once. The next state leaves out what this cycle's EXIT and R handshakes change, and the
// hint says where they would change it, so that the copy applies them from its registers in
// the next cycle. Both table copies run their own instance of this logic.
module pdl_seq_next
  import pdl_pkg::*;
  import pdl_seq_pkg::*;
(
    input  seq_state_t                 state_i,
    input  win_req_t   [NUM_CORES-1:0] port_seq_win_i,
    input  port_stat_t [NUM_CORES-1:0] port_seq_stat_i,
    input  logic                       vote_seq_busy_i,
    input  core_mask_t                 core_seq_exit_i,
    input  core_mask_t                 plat_seq_reset_req_i,
    input  logic                       sync_seq_trigger_i,
    // Shared structs: we read the join settings, the commands and the reaction requests only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       regs_seq_cfg_i,
    input  cmd_t                       regs_seq_cmd_i,
    input  err_seq_t                   err_seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  obs_seq_t                   obs_seq_i,
    output seq_state_t                 state_o,
    output seq_event_t                 event_o,
    output seq_hint_t                  hint_o,
    output carried_t                   carried_o
);

  seq_state_t q;
  seq_state_t d;
  seq_event_t ev;
  seq_hint_t  hint;

  assign q = state_i;

  // Core and port classes
  core_mask_t member;
  core_mask_t isolated;
  core_mask_t free_core;
  core_mask_t resetting;
  core_mask_t ignored;
  core_mask_t carried;
  logic frame_busy;
  logic [NUM_CORES-1:0][0:0] carried_group;

  always_comb begin
    frame_busy = q.frame_step != FRAME_STEP_DONE;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      member[c]   = q.table_q.core[c].member;
      isolated[c] = q.table_q.core[c].isolated;
    end
    free_core = ~member & ~isolated;
    resetting = free_core & (plat_seq_reset_req_i | q.held);

    carried = '0;
    carried_group = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (q.table_q.group[g].state != GROUP_NONE && !q.released[q.table_q.group[g].port]) begin
        carried[q.table_q.group[g].port] = 1'b1;
        carried_group[q.table_q.group[g].port] = 1'(g);
      end
    end

    // Ports whose pending access is being flushed or cleared
    ignored = resetting | (isolated & ~carried) | {NUM_CORES{frame_busy}};
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      group_state_e state;
      state = q.table_q.group[carried_group[p]].state;
      if (carried[p] && (state == GROUP_QUIESCE || state == GROUP_SAFE || state == GROUP_RESET))
        ignored[p] = 1'b1;
      if (member[p] && q.table_q.group[q.table_q.core[p].group_id].state == GROUP_RESET)
        ignored[p] = 1'b1;
    end
  end

  // Window presentations
  core_mask_t shown_join;
  core_mask_t shown_exit;
  core_mask_t shown_request;

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      shown_join[p] = port_seq_win_i[p].valid && !ignored[p] && port_seq_win_i[p].op == WIN_JOIN;
      shown_exit[p] = port_seq_win_i[p].valid && !ignored[p] && port_seq_win_i[p].op == WIN_EXIT;
      shown_request[p] = port_seq_win_i[p].valid && !ignored[p] &&
          port_seq_win_i[p].op == WIN_REQUEST;
    end
  end

  // Join requests
  core_mask_t eligible;
  logic eligible_two;
  logic eligible_three;
  logic [1:0] group_count;
  logic triple_exists;
  logic refuse_pair;
  logic refuse_triple;

  always_comb begin
    // A member released in an exit tail waits until its old group has dissolved, so that
    // it cannot form a new group on a port the old group still carries
    eligible = free_core & ~q.untested & ~q.released & ~plat_seq_reset_req_i & ~q.held &
        ~err_seq_i.cst_busy & regs_seq_cfg_i.eligible;
    // Threshold terms instead of a count, since the window answers wait on them
    eligible_two = 1'b0;
    eligible_three = 1'b0;
    for (int unsigned a = 0; a < NUM_CORES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CORES; b++) begin
        if (eligible[a] && eligible[b]) eligible_two = 1'b1;
        for (int unsigned c = b + 1; c < NUM_CORES; c++) begin
          if (eligible[a] && eligible[b] && eligible[c]) eligible_three = 1'b1;
        end
      end
    end
    group_count = '0;
    triple_exists = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (q.table_q.group[g].state != GROUP_NONE) begin
        group_count = group_count + 2'd1;
        if (q.table_q.group[g].size == 2'd3) triple_exists = 1'b1;
      end
    end

    // Refusal of each size, settled from the state before any request picks one
    refuse_pair = q.join_state != JOIN_IDLE || !eligible_two || group_count == 2'd2 ||
        triple_exists;
    refuse_triple = q.join_state != JOIN_IDLE || !eligible_three || group_count != 2'd0;
  end

  function automatic logic refused(logic [1:0] size, logic pair, logic triple);
    if (size == 2'd2) return pair;
    if (size == 2'd3) return triple;
    return 1'b1;
  endfunction

  // Join machine
  logic open_join;
  logic [1:0] open_size;
  logic trigger_edge;
  core_mask_t join_held;
  core_mask_t join_reject;

  // Barrier selection
  core_mask_t kept;
  core_mask_t fresh;
  core_mask_t picked;
  logic [2:0] need;
  logic [2:0] taken;
  core_idx_t last_taken;
  logic complete;

  // Drain
  logic all_idle;
  logic abandon;
  logic form;
  logic form_group;

  // Exit decisions, the answers given after the group machines
  logic [NUM_GROUPS-1:0] dissolving;
  core_mask_t [NUM_GROUPS-1:0] dissolved_members;
  logic [NUM_GROUPS-1:0] in_tail;
  logic [NUM_GROUPS-1:0] tail_lead;
  logic [NUM_GROUPS-1:0][1:0] tail_since;
  logic [NUM_GROUPS-1:0] exit_answer;
  logic [NUM_GROUPS-1:0] exit_busy;

  always_comb begin
    d = q;
    ev = '0;
    hint = '0;

    d.held = plat_seq_reset_req_i;
    d.trigger = sync_seq_trigger_i;
    d.tail_compare = '0;
    if (frame_busy) d.frame_step = q.frame_step + 1'b1;

    // Requests in priority order: APB, REQUEST by port, trigger
    open_join = 1'b0;
    open_size = '0;
    trigger_edge = regs_seq_cfg_i.trigger_enable && sync_seq_trigger_i && !q.trigger;

    if (regs_seq_cmd_i.join_start) begin
      if (!refused(regs_seq_cmd_i.join_size, refuse_pair, refuse_triple)) begin
        open_join = 1'b1;
        open_size = regs_seq_cmd_i.join_size;
        d.join_refused = 1'b0;
        d.join_opened = 1'b1;
      end else begin
        d.join_refused = 1'b1;
        d.join_opened  = 1'b0;
      end
    end

    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (shown_request[p]) begin
        ev.answer[p].valid = 1'b1;
        if (!open_join && !refused(port_seq_win_i[p].data[1:0], refuse_pair, refuse_triple)) begin
          open_join = 1'b1;
          open_size = port_seq_win_i[p].data[1:0];
          d.join_refused = 1'b0;
          d.join_opened = 1'b1;
        end else begin
          ev.answer[p].error = 1'b1;
        end
      end
    end

    if (trigger_edge) begin
      if (!open_join && !refused(regs_seq_cfg_i.trigger_size, refuse_pair, refuse_triple)) begin
        open_join = 1'b1;
        open_size = regs_seq_cfg_i.trigger_size;
        d.join_refused = 1'b0;
        d.join_opened = 1'b1;
      end else begin
        d.join_refused = 1'b1;
        d.join_opened  = 1'b0;
      end
    end

    if (open_join) begin
      d.join_state = JOIN_BARRIER;
      d.join_size = open_size;
      d.snapshot = eligible;
      d.call = eligible;
      d.arrived = '0;
      d.accepted = '0;
    end

    // JOIN reads are rejected unless the barrier or the drain holds them
    join_held = '0;
    kept = q.arrived & ~resetting;
    fresh = shown_join & q.call & ~q.arrived;
    picked = '0;
    need = '0;
    taken = '0;
    last_taken = q.pointer;
    complete = 1'b0;
    all_idle = 1'b0;
    abandon = 1'b0;
    form = 1'b0;

    unique case (q.join_state)
      JOIN_BARRIER: begin
        if (obs_seq_i.join_expire) begin
          ev.err[ERR_TIMER_BARRIER] = q.call;
          d.join_state = JOIN_IDLE;
        end else begin
          need = {1'b0, q.join_size} - count_of(kept);
          complete = count_of(fresh) >= need;
          if (complete) begin
            // Earlier arrivals first, then this cycle's in rotating order from the pointer
            for (int unsigned i = 0; i < NUM_CORES; i++) begin
              core_idx_t c;
              c = q.pointer + core_idx_t'(i);
              if (fresh[c] && taken < need) begin
                picked[c] = 1'b1;
                taken = taken + 3'd1;
                last_taken = c;
              end
            end
            d.accepted = kept | picked;
            d.pointer = last_taken + 1'b1;
            d.call = '0;
            d.arrived = '0;
            d.join_state = JOIN_DRAIN;
            join_held = kept | picked;
          end else begin
            d.arrived = kept | fresh;
            join_held = kept | fresh;
          end
        end
      end

      JOIN_DRAIN: begin
        abandon  = |(q.accepted & (plat_seq_reset_req_i | q.held));
        all_idle = 1'b1;
        for (int unsigned c = 0; c < NUM_CORES; c++) begin
          if (q.accepted[c] && port_seq_stat_i[c].busy) all_idle = 1'b0;
        end
        if (q.join_size == 2'd3 && vote_seq_busy_i) all_idle = 1'b0;

        if (obs_seq_i.join_expire) begin
          ev.err[ERR_TIMER_DRAIN] = q.accepted;
          d.join_state = JOIN_IDLE;
        end else if (abandon) begin
          ev.err[ERR_JOIN_ABANDON] = q.accepted;
          d.join_state = JOIN_IDLE;
        end else begin
          // One cycle under hold between the drain and the reset step, so that the slot-2
          // member's delayed view shows no ready by the time it enters warm reset
          join_held = q.accepted;
          form = q.drained;
          if (all_idle) d.drained = 1'b1;
        end
      end

      default: ;
    endcase

    if (q.join_state != JOIN_IDLE && d.join_state == JOIN_IDLE) begin
      d.drained = 1'b0;
      d.call = '0;
      d.arrived = '0;
      d.accepted = '0;
      d.snapshot = '0;
    end

    join_reject = shown_join & ~join_held;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (join_reject[p]) begin
        ev.answer[p].valid = 1'b1;
        ev.answer[p].data  = WIN_CODE_REJECT;
      end
    end

    // EXIT from a core in no group
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (shown_exit[p] && !carried[p]) begin
        ev.answer[p].valid = 1'b1;
        ev.answer[p].data  = WIN_CODE_REJECT;
      end
    end

    // Reaction requests on single cores
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (err_seq_i.tested[c]) d.untested[c] = 1'b0;
      if (err_seq_i.iso_release[c] && isolated[c] && !carried[c]) begin
        d.table_q.core[c].isolated = 1'b0;
        d.untested[c] = 1'b1;
      end
    end

    // Group machines
    dissolving = '0;
    dissolved_members = '0;
    in_tail = '0;
    tail_lead = '0;
    tail_since = '0;
    exit_answer = '0;
    exit_busy = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_entry_t entry;
      core_mask_t members;
      core_mask_t arrivals;
      core_idx_t owner;
      core_idx_t lead;
      logic [2:0] lead_slot;
      logic [1:0] since_now;
      logic [1:0] lead_since;
      core_mask_t staying;
      core_mask_t due;
      logic busy;
      logic safe;
      logic counted;

      entry = q.table_q.group[g];
      members = entry.members;
      owner = entry.port;
      busy = port_seq_stat_i[owner].busy || (entry.size == 2'd3 && vote_seq_busy_i);
      safe = err_seq_i.safe[g] && entry.state != GROUP_NONE && entry.state != GROUP_SAFE;

      // A BUSY answer leaves the port only behind the port's earlier reads. The group is
      // shown in EXIT, with its timer running, until the port's read hold drops.
      d.exit_waiting[g] = q.exit_waiting[g] && port_seq_stat_i[owner].read_hold;
      d.exit_rearm[g] = q.exit_waiting[g] && !port_seq_stat_i[owner].read_hold;

      // Member exit reads, counted in the member's own view from the next cycle on
      arrivals = q.exit_arrived & members;
      counted = !q.exit_success[g] && (entry.state == GROUP_RELEASE ||
                                        entry.state == GROUP_LOCKED || entry.state == GROUP_EXIT);

      // Isolation of a member, the group carries on without it
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (err_seq_i.isolate[c] && members[c] && !q.released[c]) begin
          members[c] = 1'b0;
          arrivals[c] = 1'b0;
          d.table_q.core[c] = '0;
          d.table_q.core[c].isolated = 1'b1;
        end
      end
      entry.members = members;
      if (counted) hint.arrive_mask[g] = members;

      unique case (entry.state)
        GROUP_RESET: begin
          if (q.step[g] == RESET_STEP_LAST) begin
            entry.state = GROUP_RELEASE;
            d.step[g]   = '0;
            if (!q.rewarm[g]) ev.boundary = 1'b1;
          end else begin
            d.step[g] = q.step[g] + 1'b1;
          end
        end

        GROUP_RELEASE: begin
          if (q.step[g] == RELEASE_STEP_LAST) begin
            entry.state = (arrivals == '0) ? GROUP_LOCKED : GROUP_EXIT;
            hint.arrive_state[g] = 1'b1;
            d.step[g]   = '0;
            if (!q.rewarm[g]) ev.regroup = 1'b1;
            d.rewarm[g] = 1'b0;
          end else begin
            d.step[g] = q.step[g] + 1'b1;
          end
        end

        GROUP_LOCKED, GROUP_EXIT: begin
          if (q.exit_success[g]) begin
            // Exit tail: each member leaves in the cycle after its own R handshake of the
            // answer. The R handshakes are applied from the registers in the next cycle, here
            // we only settle whose handshake now would be of the answer. A triple member
            // reads the voted response buffer, which holds nothing but the answer. A pair
            // member at slot distance d from the lead sees the lead's view d cycles late,
            // so its beat is the answer from d cycles after the SUCCESS code until d cycles
            // after the lead took it.
            lead = lowest(members);
            lead_slot = {1'b0, slot_in(q.formed[g], entry.size, 32'(lead))};
            since_now = q.exit_lead[g] ? q.exit_since[g] : 2'd0;
            staying = members & ~q.released;
            for (int unsigned c = 0; c < NUM_CORES; c++) begin
              logic [2:0] distance;
              distance = {1'b0, slot_in(q.formed[g], entry.size, c)} - lead_slot;
              due[c] = staying[c] && (entry.size == 2'd3 ||
                                      ({1'b0, q.exit_age[g]} >= distance &&
                                       {1'b0, since_now} <= distance));
            end
            // A safe request in the cycle of the last release keeps the group and takes
            // back this cycle's releases
            // An outvoted member is not released, it waits for its isolation
            in_tail[g] = !safe;
            tail_lead[g] = q.exit_lead[g];
            tail_since[g] = since_now;
            if (!safe && staying == '0) begin
              dissolving[g] = 1'b1;
              dissolved_members[g] = members;
            end
            hint.tail[g] = !safe && staying != '0;
            hint.due[g] = due & ~err_seq_i.hold;
            hint.lead[g][lead] = 1'b1;
            hint.lead_taken[g] = q.exit_lead[g];
            // The tail's distance in the next cycle if the lead has taken the answer by then
            lead_since = (since_now == 2'd3) ? 2'd3 : since_now + 2'd1;
            if (hint.tail[g])
              hint.held = hint.held | held_sides(
                  members, entry.size, q.formed[g], q.released, lead_since
              );
          end else if (((member[owner] && members[owner]) || isolated[owner]) &&
                       plat_seq_reset_req_i[owner]) begin
            // Group warm reset, pending exit reads are dropped with the flush. An isolated
            // owner's request still counts, the group runs on its port under its hart ID.
            entry.state = GROUP_QUIESCE;
            arrivals = '0;
            hint.arrive_mask[g] = '0;
            d.exit_waiting[g] = 1'b0;
            d.exit_rearm[g] = 1'b0;
          end else begin
            // The answer goes out now with this cycle's EXIT handshakes, its effect on the
            // state follows from the registers in the next cycle
            if (shown_exit[owner] && !safe) begin
              hint.answer_open[g] = 1'b1;
              hint.answer_need[g] = members & ~arrivals;
              hint.answer_busy[g] = busy;
              exit_answer[g] = (core_seq_exit_i & members & ~arrivals) == (members & ~arrivals);
              exit_busy[g] = busy;
            end
            entry.state = (arrivals != '0) ? GROUP_EXIT : GROUP_LOCKED;
            hint.arrive_state[g] = 1'b1;
          end
        end

        GROUP_QUIESCE: begin
          arrivals = '0;
          hint.arrive_mask[g] = '0;
          if (!plat_seq_reset_req_i[owner] && !busy) begin
            entry.state = GROUP_RESET;
            d.step[g]   = '0;
            d.rewarm[g] = 1'b1;
          end
        end

        GROUP_SAFE: begin
          arrivals = '0;
          hint.arrive_mask[g] = '0;
          if (err_seq_i.safe_release[g]) begin
            for (int unsigned c = 0; c < NUM_CORES; c++) begin
              if (members[c] && !q.released[c]) begin
                d.table_q.core[c] = '0;
                d.table_q.core[c].isolated = 1'b1;
              end
            end
            // A dissolve clears the released bits of its own members only. A core isolated
            // out of the group may have joined another group since and been released there.
            entry = '0;
            d.formed[g] = '0;
            d.released = d.released & ~members;
            d.step[g] = '0;
            d.rewarm[g] = 1'b0;
          end
        end

        default: ;
      endcase

      // The error reaction wins over anything else the group does in this cycle
      if (safe) begin
        entry.state = GROUP_SAFE;
        entry.members = members;
        arrivals = '0;
        hint.arrive_mask[g] = '0;
        d.exit_success[g] = 1'b0;
        d.exit_waiting[g] = 1'b0;
        d.exit_rearm[g] = 1'b0;
        d.exit_lead[g] = 1'b0;
        d.exit_since[g] = '0;
        d.exit_age[g] = '0;
        d.step[g] = '0;
        ev.answer[owner] = '0;
        ev.boundary = 1'b1;
      end

      // Observer expiries of the group's timed states
      if (obs_seq_i.group_expire[g]) begin
        unique case (q.table_q.group[g].state)
          GROUP_RESET:
          ev.err[ERR_TIMER_RESET] = ev.err[ERR_TIMER_RESET] | q.table_q.group[g].members;
          GROUP_RELEASE:
          ev.err[ERR_TIMER_RELEASE] = ev.err[ERR_TIMER_RELEASE] | q.table_q.group[g].members;
          GROUP_EXIT: ev.err[ERR_TIMER_EXIT] = ev.err[ERR_TIMER_EXIT] | q.table_q.group[g].members;
          GROUP_QUIESCE:
          ev.err[ERR_TIMER_QUIESCE] = ev.err[ERR_TIMER_QUIESCE] | q.table_q.group[g].members;
          default: ;
        endcase
      end
      // A waiting BUSY group is shown in EXIT
      if (obs_seq_i.group_expire[g] && q.exit_waiting[g])
        ev.err[ERR_TIMER_EXIT] = ev.err[ERR_TIMER_EXIT] | q.table_q.group[g].members;

      d.exit_arrived = (d.exit_arrived & ~q.table_q.group[g].members) | arrivals;
      d.table_q.group[g] = entry;
    end

    // Exit answers and the exit tail, applied last because they follow the members' EXIT
    // and R handshakes of this cycle. The groups' members and ports are disjoint, so the
    // order against the group machines above does not matter.
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      core_idx_t owner;
      owner = q.table_q.group[g].port;
      if (exit_answer[g]) begin
        ev.answer[owner].valid = 1'b1;
        ev.answer[owner].data  = exit_busy[g] ? WIN_CODE_BUSY : WIN_CODE_SUCCESS;
      end
      if (in_tail[g]) begin
        d.exit_lead[g] = tail_lead[g];
        if (tail_lead[g] && tail_since[g] != 2'd3) d.exit_since[g] = tail_since[g] + 2'd1;
        if (q.exit_age[g] != 2'd3) d.exit_age[g] = q.exit_age[g] + 2'd1;
      end
      if (dissolving[g]) begin
        d.table_q.group[g] = '0;
        d.formed[g] = '0;
        d.released = d.released & ~dissolved_members[g];
        d.exit_arrived = d.exit_arrived & ~q.table_q.group[g].members;
        d.exit_success[g] = 1'b0;
        d.exit_lead[g] = 1'b0;
        d.exit_since[g] = '0;
        d.exit_age[g] = '0;
        ev.boundary = 1'b1;
        ev.regroup = 1'b1;
      end
    end

    // New group from a completed drain, in the lower free group number
    form_group = q.table_q.group[0].state != GROUP_NONE;
    if (form) begin
      group_entry_t entry;
      entry.state = GROUP_RESET;
      entry.members = q.accepted;
      entry.size = q.join_size;
      entry.port = lowest(q.accepted);
      d.table_q.group[form_group] = entry;
      d.formed[form_group] = q.accepted;
      d.step[form_group] = '0;
      d.rewarm[form_group] = 1'b0;
      d.exit_success[form_group] = 1'b0;
      d.exit_waiting[form_group] = 1'b0;
      d.exit_rearm[form_group] = 1'b0;
      d.exit_lead[form_group] = 1'b0;
      d.exit_since[form_group] = '0;
      d.exit_age[form_group] = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (q.accepted[c]) begin
          d.table_q.core[c].member = 1'b1;
          d.table_q.core[c].group_id = form_group;
          d.table_q.core[c].slot = slot_in(q.accepted, q.join_size, c);
          d.table_q.core[c].isolated = 1'b0;
        end
      end
      d.join_state = JOIN_IDLE;
      d.drained = 1'b0;
      d.call = '0;
      d.arrived = '0;
      d.accepted = '0;
      d.snapshot = '0;
    end
  end

  // Carried ports of the next state, formed from the current state and the dissolves without
  // going through the group machines. It equals carried_of(state_o).
  carried_t carried_d;

  always_comb begin
    carried_d = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      core_idx_t port;
      logic alive;
      port = q.table_q.group[g].port;
      alive = q.table_q.group[g].state != GROUP_NONE && !dissolving[g] &&
          !(q.table_q.group[g].state == GROUP_SAFE && err_seq_i.safe_release[g]);
      if (form && form_group == 1'(g)) begin
        port  = lowest(q.accepted);
        alive = 1'b1;
      end
      if (alive && !d.released[port]) begin
        carried_d.port[port]  = 1'b1;
        carried_d.group[port] = 1'(g);
      end
    end
  end

  assign carried_o = carried_d;

  assign state_o = d;
  assign event_o = ev;
  assign hint_o = hint;

endmodule
