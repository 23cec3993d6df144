// Unit testbench of the group sequencer
module tb_pdl_sequencer;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned WATCHDOG = 100000;

  `include "pdl_sequencer_harness.svh"

  task automatic try_issue(int unsigned port, win_op_e op, logic [63:0] data = '0);
    if (!pend_valid[port]) begin
      pend_valid[port] = 1'b1;
      pend_op[port] = op;
      pend_data[port] = data;
    end
  endtask

  task automatic pulse_exit(int unsigned core);
    core_seq_exit[core] = 1'b1;
    tick();
    core_seq_exit[core] = 1'b0;
  endtask

  task automatic wait_group_state(int unsigned group, group_state_e state, int unsigned limit,
                                  string what);
    wait_state(group, state, limit);
    check(seq_stat.table_q.group[group].state == state, $sformatf(
          "%s (state %s, join %s, accepted %b)",
          what,
          seq_stat.table_q.group[group].state.name(),
          seq_stat.join_state.name(),
          seq_stat.accepted
          ));
  endtask

  int unsigned pointer_ref;

  // Opens a join for the cores in mask, lets them arrive one per cycle and waits for the lock
  task automatic form_group(core_mask_t mask, int unsigned group);
    join_reads(mask);
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (mask[c]) begin
        pointer_ref = (c + 1) % NUM_CORES;
        break;
      end
    end
    wait_group_state(group, GROUP_LOCKED, 60, "group reaches LOCKED");
    for (int unsigned p = 0; p < NUM_CORES; p++) exit_group[p] = '0;
    exit_group[ref_owner(mask)] = mask;
    regs_seq_cfg.eligible = '1;
  endtask

  task automatic frame_reset();
    rst_ni = 1'b0;
    pend_valid = '0;
    busy = '0;
    tick(3);
    rst_ni = 1'b1;
  endtask

  // Frame reset: warm reset for FRAME_RESET_CYCLES cycles after the release, ports flushed
  task automatic test_frame_reset();
    int unsigned high;
    high = 0;
    check(seq_core_ctrl[0].warm_reset && seq_port_ctrl[0].flush, "warm reset in frame reset");
    for (int unsigned k = 0; k < 14; k++) begin
      tick();
      if (seq_core_ctrl[0].warm_reset) high++;
      check(seq_core_ctrl[0].warm_reset == seq_core_ctrl[3].warm_reset, "cores leave together");
    end
    check(high >= FRAME_RESET_CYCLES && high <= FRAME_RESET_CYCLES + 1, $sformatf(
          "frame warm reset lasts %0d cycles", high));
    check(seq_port_lock[0] == 2'b01 && seq_port_lock[3] == 2'b01, "all ports free");
    check(seq_stat.table_q == '0, "empty table after reset");
  endtask

  // Pair from APB with the whole join and release checked cycle by cycle
  task automatic test_join_apb();
    longint unsigned last_arrival;
    longint unsigned reset_step;
    longint unsigned leader_out;
    apb_join(2);
    tick();
    check(
        seq_stat.join_state == JOIN_BARRIER && seq_stat.call == 4'b1111 &&
          seq_stat.join_opened && !seq_stat.join_refused,
        "APB opens a barrier calling all");
    issue(3, WIN_JOIN);
    tick(4);
    check(seq_stat.arrived == 4'b1000 && answers[3].size() == 0, "core 3 held");
    issue(1, WIN_JOIN);
    last_arrival = cycle + 1;
    tick(2);
    check(seq_stat.join_state != JOIN_BARRIER && seq_stat.call == '0, "call drops at N");
    pointer_ref = 0;
    reset_step  = 0;
    for (int unsigned k = 0; k < 10 && reset_step == 0; k++) begin
      if (seq_stat.table_q.group[0].state == GROUP_RESET) reset_step = cycle;
      else tick();
    end
    check(reset_step != 0, "reset step begins");
    check(
        seq_stat.table_q.group[0].members == 4'b1010 && seq_stat.table_q.group[0].port == 1 &&
          seq_stat.table_q.group[0].size == 2,
        "group 0 entry");
    check(seq_stat.join_state == JOIN_IDLE, "join idle at the reset step");
    check(seq_port_lock[1] == 2'b10 && seq_port_lock[3] == 2'b10 && seq_port_lock[0] == 2'b01,
          "locks switch at the reset step");
    check(
        seq_port_ctrl[1].mode == PORT_PAIR && seq_port_ctrl[3].mode == PORT_QUIET &&
          seq_port_ctrl[1].clear && seq_port_ctrl[3].clear,
        "port modes and clear");
    check(
        seq_core_ctrl[3].source == 1 && seq_core_ctrl[3].slot == 2 &&
          seq_core_ctrl[1].slot == 0 && seq_core_ctrl[3].vector == VEC_RESTORE,
        "member controls");
    leader_out = 0;
    for (int unsigned k = 0; k < 22; k++) begin
      check(seq_core_ctrl[1].warm_reset == (k < RESET_CYCLES), $sformatf("slot 0 reset at %0d", k));
      check(seq_core_ctrl[3].warm_reset == (k < RESET_CYCLES + 2), $sformatf(
            "slot 2 reset at %0d", k));
      check(seq_cmp_enable == ((k >= RESET_CYCLES + 2) ? ref_entries(4'b1010) : '0), $sformatf(
            "compare enable at %0d", k));
      if (k == RESET_CYCLES) leader_out = cycle;
      if (k == RESET_CYCLES + 3)
        check(seq_stat.table_q.group[0].state == GROUP_LOCKED, "locked after the release");
      tick();
    end
    check(leader_out - last_arrival <= 32, $sformatf(
          "leader out %0d cycles after the last arrival", leader_out - last_arrival));
    check(dropped[1] == 1 && dropped[3] == 1 && answers[1].size() == 0 && answers[3].size() == 0,
          "accepted reads dropped unanswered");
    dropped = '{default: 0};
    for (int unsigned p = 0; p < NUM_CORES; p++) exit_group[p] = '0;
    exit_group[1] = 4'b1010;
  endtask

  // Exit of the pair {1,3}, released member by member
  task automatic test_exit_success();
    longint unsigned last_exit;
    longint unsigned released_at[NUM_CORES];
    bit boundary_seen;
    issue(1, WIN_EXIT);
    core_seq_exit[1] = 1'b1;
    tick();
    core_seq_exit = '0;
    check(seq_stat.table_q.group[0].state == GROUP_EXIT, "first exit read starts EXIT");
    tick();
    core_seq_exit[3] = 1'b1;
    last_exit = cycle;
    tick();
    core_seq_exit = '0;
    released_at   = '{default: 0};
    boundary_seen = 0;
    for (int unsigned k = 0; k < 12; k++) begin
      if (released_at[1] == 0 && seq_core_ctrl[1].source == 1 && seq_port_ctrl[1].mode == PORT_FREE)
        released_at[1] = cycle;
      if (released_at[3] == 0 && seq_core_ctrl[3].source == 3 && seq_port_ctrl[3].mode == PORT_FREE)
        released_at[3] = cycle;
      if (seq_stat.boundary) boundary_seen = 1;
      if (released_at[1] != 0 && released_at[3] == 0)
        check(seq_cmp_enable == ref_entries(4'b1010), "compare stays on until the last release");
      tick();
    end
    check(take_answer(1, WIN_EXIT, 0, WIN_CODE_SUCCESS), "EXIT answered SUCCESS");
    check(released_at[1] != 0 && released_at[3] == released_at[1] + 2,
          "checker released two cycles after the leader");
    check(released_at[3] - last_exit <= 8, "last release within 8 cycles");
    check(seq_stat.table_q.group[0].state == GROUP_NONE && seq_port_lock == {NUM_CORES{2'b01}},
          "group dissolved, locks free");
    check(boundary_seen, "boundary at the last release");
    check(seq_cmp_enable == '0, "compare off");
  endtask

  task automatic test_exit_busy();
    form_group(4'b0101, 0);
    busy[0] = 1'b1;
    exit_reads(4'b0101);
    tick(3);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_BUSY), "EXIT answered BUSY while busy");
    tick(4);
    check(
        seq_stat.table_q.group[0].state == GROUP_LOCKED && seq_port_lock[0] == 2'b10 &&
          seq_core_ctrl[2].source == 0,
        "group stays locked after BUSY");
    busy[0] = 1'b0;
    exit_reads(4'b0101);
    tick(8);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "retry answered SUCCESS");
    check(seq_stat.table_q.group[0].state == GROUP_NONE, "retry dissolves");
  endtask

  // Exit of the triple {0,1,2}. Each member leaves one cycle after the one before it. The
  // slot-1 member keeps its deskew tap for its release cycle and the slot-2 member loses it at
  // once, while the slot-0 member's own outputs reach the compare two cycles after its
  // release.
  task automatic test_triple_exit();
    longint unsigned released_at[MAX_SLOTS];
    longint unsigned since;
    core_mask_t aligned;
    logic [MAX_SLOTS-1:0] live;

    form_group(4'b0111, 0);
    exit_reads(4'b0111);
    released_at = '{default: 0};
    for (int unsigned k = 0; k < 12; k++) begin
      for (int unsigned c = 0; c < MAX_SLOTS; c++) begin
        if (released_at[c] == 0 && !seq_core_ctrl[c].voted && seq_core_ctrl[c].source == c)
          released_at[c] = cycle;
      end

      if (released_at[0] != 0 && seq_stat.table_q.group[0].state != GROUP_NONE) begin
        since = cycle - released_at[0] + 1;
        aligned = 4'b0111;
        live = 3'b111;
        if (since > 2) aligned[0] = 1'b0;
        for (int unsigned c = 0; c < MAX_SLOTS; c++) begin
          if (released_at[c] != 0) live[c] = 1'b0;
          if (c != 0 && released_at[c] != 0 && !(c == 1 && cycle == released_at[c]))
            aligned[c] = 1'b0;
        end
        check(seq_cmp_enable == ref_entries(aligned), $sformatf(
              "exit tail compares the aligned members %b, enables %b", aligned, seq_cmp_enable));
        check(seq_vote_ctrl.active && seq_vote_ctrl.live == live, $sformatf(
              "exit tail votes the unreleased members %b, live %b", live, seq_vote_ctrl.live));
      end
      tick();
    end

    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "triple EXIT answered SUCCESS");
    check(
        released_at[0] != 0 && released_at[1] == released_at[0] + 1 &&
            released_at[2] == released_at[0] + 2,
        "members released one cycle apart");
    check(
        seq_stat.table_q.group[0].state == GROUP_NONE && !seq_vote_ctrl.active &&
            seq_cmp_enable == '0,
        "triple dissolved, compare and vote off");
  endtask

  // REQUEST writes, refusal and the barrier timer
  task automatic test_request();
    issue(2, WIN_REQUEST, 64'd2);
    tick(2);
    check(take_answer(2, WIN_REQUEST, 0, '0), "REQUEST opens with OKAY");
    check(seq_stat.join_state == JOIN_BARRIER && seq_stat.join_size == 2, "barrier of 2");
    issue(0, WIN_REQUEST, 64'd2);
    tick(2);
    check(take_answer(0, WIN_REQUEST, 1, '0), "REQUEST refused while a join runs");
    issue(0, WIN_JOIN);
    tick(3);
    check(seq_stat.arrived == 4'b0001, "core 0 arrived");
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq.join_expire = 1'b0;
    check(seq_err[ERR_TIMER_BARRIER] == 4'b1111, "ERR_TIMER_BARRIER names the call mask");
    check(take_answer(0, WIN_JOIN, 0, WIN_CODE_REJECT), "held read rejected at expiry");
    check(seq_stat.join_state == JOIN_IDLE && seq_stat.call == '0, "join closed");
    issue(1, WIN_REQUEST, 64'd1);
    tick(2);
    check(take_answer(1, WIN_REQUEST, 1, '0), "N = 1 refused");
    regs_seq_cfg.eligible = 4'b0011;
    issue(1, WIN_REQUEST, 64'd3);
    tick(2);
    check(take_answer(1, WIN_REQUEST, 1, '0), "N above the eligible count refused");
    regs_seq_cfg.eligible = '1;
    issue(0, WIN_JOIN);
    tick(2);
    check(take_answer(0, WIN_JOIN, 0, WIN_CODE_REJECT), "JOIN without a barrier rejected");
    issue(3, WIN_EXIT);
    tick(2);
    check(take_answer(3, WIN_EXIT, 0, WIN_CODE_REJECT), "EXIT of a free core rejected");
  endtask

  task automatic test_trigger();
    regs_seq_cfg.trigger_size = 2'd3;
    sync_seq_trigger = 1'b1;
    tick(3);
    check(seq_stat.join_state == JOIN_IDLE, "trigger ignored while disabled");
    sync_seq_trigger = 1'b0;
    regs_seq_cfg.trigger_enable = 1'b1;
    tick();
    sync_seq_trigger = 1'b1;
    tick(2);
    check(seq_stat.join_state == JOIN_BARRIER && seq_stat.join_size == 3, "trigger edge opens");
    tick(3);
    check(seq_stat.join_opened, "trigger level opens once");
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq.join_expire = 1'b0;
    sync_seq_trigger = 1'b0;
    regs_seq_cfg.trigger_enable = 1'b0;
    tick();
  endtask

  // APB, REQUEST by port index, then trigger, all in one cycle
  task automatic test_priority();
    regs_seq_cfg.trigger_enable = 1'b1;
    regs_seq_cfg.trigger_size   = 2'd2;
    issue(0, WIN_REQUEST, 64'd2);
    issue(3, WIN_REQUEST, 64'd2);
    regs_seq_cmd.join_start = 1'b1;
    regs_seq_cmd.join_size = 2'd3;
    sync_seq_trigger = 1'b1;
    tick();
    regs_seq_cmd = '0;
    tick(2);
    check(seq_stat.join_size == 3, "APB opened first");
    check(take_answer(0, WIN_REQUEST, 1, '0) && take_answer(3, WIN_REQUEST, 1, '0),
          "same-cycle REQUESTs refused");
    check(seq_stat.join_refused && !seq_stat.join_opened, "refused trigger sets refused last");
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq.join_expire = 1'b0;
    sync_seq_trigger = 1'b0;
    regs_seq_cfg.trigger_enable = 1'b0;
    tick();
    pend_valid[1] = 1'b1;
    pend_op[1] = WIN_REQUEST;
    pend_data[1] = 64'd3;
    pend_valid[2] = 1'b1;
    pend_op[2] = WIN_REQUEST;
    pend_data[2] = 64'd2;
    tick(2);
    check(take_answer(1, WIN_REQUEST, 0, '0) && take_answer(2, WIN_REQUEST, 1, '0),
          "lower port index wins");
    check(seq_stat.join_size == 3 && seq_stat.join_opened && !seq_stat.join_refused,
          "REQUEST sets opened");
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq.join_expire = 1'b0;
    tick();
  endtask

  // Same-cycle arrivals ordered by the rotating pointer, then the drain timer
  task automatic test_first_n(int unsigned early, core_mask_t same);
    core_mask_t  expect_accept;
    int unsigned chosen;
    apb_join(2);
    tick();
    issue(early, WIN_JOIN);
    tick(2);
    for (int unsigned c = 0; c < NUM_CORES; c++) if (same[c]) issue(c, WIN_JOIN);
    chosen = 0;
    for (int unsigned i = 0; i < NUM_CORES; i++) begin
      int unsigned c;
      c = (pointer_ref + i) % NUM_CORES;
      if (same[c]) begin
        chosen = c;
        break;
      end
    end
    expect_accept = (core_mask_t'(1) << early) | (core_mask_t'(1) << chosen);
    busy[early]   = 1'b1;
    tick(2);
    check(seq_stat.accepted == expect_accept, $sformatf(
          "accepted %b, expected %b (pointer %0d)", seq_stat.accepted, expect_accept, pointer_ref));
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (same[c] && c != chosen)
        check(take_answer(c, WIN_JOIN, 0, WIN_CODE_REJECT), $sformatf("core %0d rejected", c));
    end
    pointer_ref = (chosen + 1) % NUM_CORES;
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq.join_expire = 1'b0;
    check(seq_err[ERR_TIMER_DRAIN] == expect_accept, "ERR_TIMER_DRAIN names the accepted");
    check(take_answer(early, WIN_JOIN, 0, WIN_CODE_REJECT) && take_answer(
          chosen, WIN_JOIN, 0, WIN_CODE_REJECT), "accepted reads rejected");
    busy = '0;
    tick();
  endtask

  // A held core is reset by its platform: its read is withdrawn and forgotten
  task automatic test_barrier_reset();
    apb_join(2);
    tick();
    issue(1, WIN_JOIN);
    tick(3);
    plat_seq_reset_req[1] = 1'b1;
    tick();
    check(seq_core_ctrl[1].warm_reset && seq_port_ctrl[1].flush, "core 1 held and flushed");
    tick(2);
    plat_seq_reset_req[1] = 1'b0;
    tick();
    check(!seq_core_ctrl[1].warm_reset, "core 1 leaves reset the cycle after the request falls");
    check(dropped[1] == 1 && answers[1].size() == 0 && seq_stat.arrived == '0,
          "held read withdrawn without answer");
    dropped = '{default: 0};
    issue(0, WIN_JOIN);
    tick(3);
    check(seq_stat.join_state == JOIN_BARRIER && seq_stat.arrived == 4'b0001,
          "withdrawn arrival does not count");
    issue(2, WIN_JOIN);
    busy[0] = 1'b1;
    tick(2);
    check(seq_stat.accepted == 4'b0101, "next arrivals complete the barrier");
    pointer_ref = 3;
    // Platform reset of an accepted core during the drain abandons the join
    plat_seq_reset_req[2] = 1'b1;
    tick();
    check(seq_err[ERR_JOIN_ABANDON] == 4'b0101, "ERR_JOIN_ABANDON names the accepted");
    tick();
    plat_seq_reset_req[2] = 1'b0;
    check(take_answer(0, WIN_JOIN, 0, WIN_CODE_REJECT) && answers[2].size() == 0,
          "other accepted read rejected, reset one dropped");
    check(seq_port_lock == {NUM_CORES{2'b01}} && seq_stat.table_q.group[0].state == GROUP_NONE,
          "no lock change");
    busy = '0;
    tick(2);
    dropped = '{default: 0};
  endtask

  // Owner's platform reset of a pair: quiesce, reset at the owner's vector, release
  task automatic test_group_warm_reset();
    int unsigned reset_cycles;
    form_group(4'b1010, 0);
    plat_seq_reset_req[3] = 1'b1;
    tick(4);
    plat_seq_reset_req[3] = 1'b0;
    check(seq_stat.table_q.group[0].state == GROUP_LOCKED && !seq_core_ctrl[3].warm_reset,
          "non-owner request ignored");
    busy[1] = 1'b1;
    plat_seq_reset_req[1] = 1'b1;
    tick(2);
    check(
        seq_stat.table_q.group[0].state == GROUP_QUIESCE && seq_core_ctrl[1].warm_reset &&
          seq_core_ctrl[3].warm_reset && seq_port_ctrl[1].flush,
        "quiesce holds and flushes");
    plat_seq_reset_req[1] = 1'b0;
    tick(3);
    check(seq_stat.table_q.group[0].state == GROUP_QUIESCE, "quiesce waits for the port");
    busy[1] = 1'b0;
    tick(2);
    check(seq_stat.table_q.group[0].state == GROUP_RESET && seq_core_ctrl[1].vector == VEC_OWNER,
          "group reset at the owner's vector");
    reset_cycles = 0;
    while (seq_core_ctrl[1].warm_reset && reset_cycles < 40) begin
      tick();
      reset_cycles++;
    end
    check(reset_cycles <= RESET_CYCLES, "reset step length");
    check(seq_core_ctrl[3].warm_reset, "slot 2 still held");
    wait_group_state(0, GROUP_LOCKED, 8, "locked again");
    check(seq_port_lock[1] == 2'b10 && seq_port_lock[3] == 2'b10, "lock kept through");
  endtask

  // Reactions of the error unit, one cycle each
  task automatic retest(core_mask_t cores);
    err_seq.iso_release = cores;
    tick();
    err_seq = '0;
    err_seq.tested = cores;
    tick();
    err_seq = '0;
  endtask

  task automatic safe_and_release(int unsigned group);
    err_seq.safe[group] = 1'b1;
    tick();
    err_seq = '0;
    err_seq.safe_release[group] = 1'b1;
    tick();
    err_seq = '0;
  endtask

  // Safe state, SAFE_RELEASE, isolation release and self-test pass
  task automatic test_safe();
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.group[0].state == GROUP_LOCKED,
          "SAFE_RELEASE of a locked group ignored");
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].state == GROUP_SAFE && seq_core_ctrl[1].warm_reset &&
          seq_core_ctrl[3].warm_reset && seq_port_ctrl[1].flush,
        "safe state holds and flushes");
    check(seq_stat.boundary, "boundary on safe entry");
    check(seq_port_lock[1] == 2'b10 && seq_port_lock[3] == 2'b10, "lock unchanged in safe");
    tick(5);
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].state == GROUP_NONE &&
          seq_stat.table_q.core[1].isolated && seq_stat.table_q.core[3].isolated,
        "members isolated");
    check(
        seq_port_lock == {NUM_CORES{2'b01}}
          && seq_port_ctrl[1].mode == PORT_FREE && seq_port_ctrl[1].flush &&
              seq_core_ctrl[1].warm_reset,
        "isolated cores held, ports free");
    err_seq.iso_release = 4'b0010;
    tick();
    err_seq = '0;
    check(
        !seq_core_ctrl[1].warm_reset && seq_stat.untested == 4'b0010 &&
          seq_port_status[1].isolated && seq_core_ctrl[3].warm_reset,
        "ISO_RELEASE frees core 1");
    err_seq.tested = 4'b0010;
    tick();
    err_seq = '0;
    check(seq_stat.untested == '0, "tested clears untested");
    err_seq.iso_release = 4'b1000;
    tick();
    err_seq = '0;
  endtask

  // Triple with a member and then the owner isolated
  task automatic test_isolation();
    form_group(4'b0111, 0);
    check(
        seq_vote_ctrl.active && seq_vote_ctrl.live == 3'b111 && seq_port_ctrl[0].mode == PORT_VOTED,
        "triple on port 0 voted");
    check(seq_cmp_enable == ref_entries(4'b0111), "three entries compared");
    err_seq.isolate = 4'b0100;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].members == 4'b0011 && seq_stat.table_q.core[2].isolated &&
          seq_core_ctrl[2].warm_reset && seq_vote_ctrl.live == 3'b011,
        "member 2 isolated");
    check(seq_cmp_enable == ref_entries(4'b0011), "entries with core 2 off");
    check(seq_port_lock[2] == 2'b01 && seq_port_lock[0] == 2'b10, "isolated port free");
    err_seq.isolate = 4'b0001;
    tick();
    err_seq = '0;
    check(
        seq_port_ctrl[0].mode == PORT_VOTED && seq_port_lock[0] == 2'b10 &&
          seq_core_ctrl[0].warm_reset && seq_core_ctrl[0].source != 0,
        "isolated owner held, its port keeps the group");
    err_seq.iso_release = 4'b0001;
    tick();
    err_seq = '0;
    check(seq_core_ctrl[0].warm_reset, "ISO_RELEASE refused while the port carries the group");
    safe_and_release(0);
    check(seq_stat.table_q.group[0].state == GROUP_NONE && !seq_vote_ctrl.active,
          "degraded triple dissolved");
    retest(4'b0111);
  endtask

  // A retry that arrives while a BUSY answer still waits is counted, and the group shows LOCKED
  // for exactly one cycle once the answer has left, so that the exit timer starts again
  task automatic test_busy_retry_rearm();
    int unsigned locked_cycles;
    bit back_in_exit;
    form_group(4'b0101, 0);
    busy[0] = 1'b1;
    answer_delay[0] = 4;
    exit_reads(4'b0101);
    while (answers[0].size() == 0) tick();
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_BUSY), "EXIT answered BUSY while busy");
    pulse_exit(0);
    locked_cycles = 0;
    back_in_exit = 0;
    for (int unsigned k = 0; k < 12; k++) begin
      if (seq_stat.table_q.group[0].state == GROUP_LOCKED) locked_cycles++;
      if (locked_cycles != 0 && seq_stat.table_q.group[0].state == GROUP_EXIT) back_in_exit = 1;
      tick();
    end
    check(locked_cycles == 1 && back_in_exit, $sformatf(
          "one LOCKED cycle after the BUSY answer left, then EXIT for the retry (%0d)",
          locked_cycles));
    answer_delay[0] = 0;
    busy[0] = 1'b0;
    pulse_exit(2);
    issue(0, WIN_EXIT);
    tick(8);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "retry answered SUCCESS");
    check(seq_stat.table_q.group[0].state == GROUP_NONE, "retry dissolves");
  endtask

  // Degraded triple whose owner was isolated: the owner's warm reset request still resets the
  // group, and the owner stays isolated throughout
  task automatic test_isolated_owner_warm_reset();
    form_group(4'b0111, 0);
    err_seq.isolate = 4'b0001;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.core[0].isolated && seq_stat.table_q.group[0].members == 4'b0110,
          "owner isolated");
    plat_seq_reset_req[0] = 1'b1;
    tick(2);
    check(
        seq_stat.table_q.group[0].state == GROUP_QUIESCE && seq_core_ctrl[1].warm_reset &&
          seq_core_ctrl[2].warm_reset && seq_port_ctrl[0].flush,
        "isolated owner's request starts the group warm reset");
    plat_seq_reset_req[0] = 1'b0;
    wait_group_state(0, GROUP_LOCKED, 40, "degraded triple locked again");
    check(
        seq_stat.table_q.core[0].isolated && seq_core_ctrl[0].warm_reset &&
          seq_stat.table_q.group[0].members == 4'b0110 && seq_port_ctrl[0].mode == PORT_VOTED,
        "owner still isolated, group on its port");
    safe_and_release(0);
    retest(4'b0111);
  endtask

  // Full triple exit with member 1 outvoted before its answer: the error unit's hold keeps it
  // from leaving, the others leave, and its isolation dissolves the group
  task automatic test_outvoted_exit_hold();
    form_group(4'b0111, 0);
    err_seq.hold = 4'b0010;
    exit_reads(4'b0111);
    tick(10);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "triple EXIT answered SUCCESS");
    check(
        seq_stat.table_q.group[0].state == GROUP_EXIT && seq_stat.table_q.core[1].member &&
          !seq_stat.table_q.core[0].member && !seq_stat.table_q.core[2].member,
        "held member stays, the others are released");
    err_seq.isolate = 4'b0010;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].state == GROUP_NONE && seq_stat.table_q.core[1].isolated &&
          seq_core_ctrl[1].warm_reset,
        "isolation of the last member dissolves the group");
    retest(4'b0010);
  endtask

  // The same triple exit with the error unit's two isolation hold rails apart for member 1,
  // so that one table copy holds it and the other lets it leave. The copies part at the
  // member's release, and the copy check raises ERR_CTRL_COPY on every core. A frame reset
  // joins the copies again.
  task automatic test_exit_hold_rails(core_mask_t hold);
    bit flagged;
    $assertoff(0, dut);
    frame_reset();
    tick(12);
    form_group(4'b0111, 0);
    err_seq.hold = hold;
    hold_n_flip = 4'b0010;
    exit_reads(4'b0111);
    flagged = 0;
    for (int unsigned k = 0; k < 12; k++) begin
      tick();
      if (seq_err[ERR_CTRL_COPY] == '1) flagged = 1;
    end
    check(flagged, $sformatf("ERR_CTRL_COPY with the isolation hold rails apart, hold %b", hold));
    err_seq = '0;
    hold_n_flip = '0;
    frame_reset();
    tick(FRAME_RESET_CYCLES + 4);
    check(seq_err[ERR_CTRL_COPY] == '0, "compare clean after the isolation hold rails");
    $asserton(0, dut);
  endtask

  // Group 0 {0,1} loses core 1 and waits in the safe state, while core 1 comes back and
  // forms pair {1,3} on port 1. Group 0 is released in the cycle after core 1 leaves the pair,
  // which must not hand port 1 back to the pair that is still finishing its exit.
  task automatic test_release_after_rejoin();
    int unsigned waited;

    form_group(4'b0011, 0);
    err_seq.isolate = 4'b0010;
    tick();
    err_seq = '0;
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].state == GROUP_SAFE &&
          seq_stat.table_q.group[0].members == 4'b0001 && seq_stat.table_q.core[1].isolated,
        "group 0 safe without core 1");

    retest(4'b0010);
    form_group(4'b1010, 1);
    check(
        seq_stat.table_q.group[1].port == 1 && seq_port_lock[1] == 2'b10 &&
          seq_port_lock[3] == 2'b10,
        "pair {1,3} locks ports 1 and 3");

    // Exit, then SAFE_RELEASE once port 1 has gone free
    exit_reads(4'b1010);
    waited = 0;
    while (seq_port_lock[1] != 2'b01 && waited < 12) begin
      tick();
      waited++;
    end
    check(
        seq_port_lock[1] == 2'b01 && seq_stat.table_q.group[1].state != GROUP_NONE &&
          seq_port_lock[3] == 2'b10,
        "core 1 released first, core 3 still in the pair");
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.group[0].state == GROUP_NONE && seq_stat.table_q.core[0].isolated,
          "SAFE_RELEASE dissolves group 0");

    for (int unsigned k = 0; k < 10; k++) begin
      check(seq_port_lock[1] == 2'b01 && seq_port_ctrl[1].mode == PORT_FREE, $sformatf(
            "port 1 stays free after the safe release (%0d, lock %b)", k, seq_port_lock[1]));
      tick();
    end
    check(take_answer(1, WIN_EXIT, 0, WIN_CODE_SUCCESS), "pair EXIT answered SUCCESS");
    check(
        seq_stat.table_q.group[1].state == GROUP_NONE && seq_port_lock == {NUM_CORES{2'b01}}
          && !seq_stat.table_q.core[1].member && !seq_stat.table_q.core[1].isolated,
        "pair dissolved, every port free");
    check(seq_err[ERR_CTRL_COPY] == '0, "copies agree");
  endtask

  // Group 1 {0,1} loses core 1, which forms pair {1,3} in group 0 on port 1. Group 1 is sent
  // to the safe state in the cycle core 1 leaves the pair, and that release must stand.
  task automatic test_safe_at_rejoin_release();
    int unsigned waited;

    form_group(4'b1100, 0);
    form_group(4'b0011, 1);
    for (int unsigned p = 0; p < NUM_CORES; p++) exit_group[p] = '0;
    exit_group[2] = 4'b1100;
    exit_reads(4'b1100);
    wait_group_state(0, GROUP_NONE, 12, "pair {2,3} dissolved");
    check(take_answer(2, WIN_EXIT, 0, WIN_CODE_SUCCESS), "pair {2,3} EXIT answered SUCCESS");

    err_seq.isolate = 4'b0010;
    tick();
    err_seq = '0;
    retest(4'b0010);
    check(seq_stat.table_q.group[1].members == 4'b0001 && seq_port_lock[0] == 2'b10,
          "group 1 carries on with core 0");
    form_group(4'b1010, 0);

    // Exit, then the safe request in the cycle core 1 takes its answer
    exit_reads(4'b1010);
    waited = 0;
    while (!core_seq_rfire[1] && waited < 12) begin
      tick();
      waited++;
    end
    check(core_seq_rfire[1], "core 1 takes the EXIT answer");
    err_seq.safe[1] = 1'b1;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[1].state == GROUP_SAFE && !seq_stat.table_q.core[1].member &&
          seq_port_lock[1] == 2'b01,
        "group 1 safe, core 1 left the pair");
    wait_group_state(0, GROUP_NONE, 8, "pair {1,3} dissolves");
    check(take_answer(1, WIN_EXIT, 0, WIN_CODE_SUCCESS), "pair {1,3} EXIT answered SUCCESS");
    check(
        seq_port_lock[1] == 2'b01 && seq_port_lock[3] == 2'b01 && seq_port_lock[0] == 2'b10 &&
          seq_port_ctrl[1].mode == PORT_FREE && seq_port_ctrl[0].flush,
        "ports 1 and 3 free, port 0 held by the safe group");
    check(seq_err[ERR_CTRL_COPY] == '0, "copies agree");
  endtask

  // Copy disagreement
  task automatic test_copy_error();
    force dut.u_copy_b.stored_state_q.trigger = dut.u_copy_a.stored_state_q.trigger;
    tick(2);
    check(seq_err[ERR_CTRL_COPY] == '1, "ERR_CTRL_COPY names all cores");
    release dut.u_copy_b.stored_state_q.trigger;
    tick(2);
    check(seq_err[ERR_CTRL_COPY] == '0, "compare clean again");
  endtask

  // Stuck output nets, each against copy B's value of that output
  task automatic expect_output_flagged(string what);
    tick();
    check(seq_err[ERR_CTRL_COPY] == '1, $sformatf("ERR_CTRL_COPY for stuck %s", what));
  endtask

  task automatic expect_output_clean(string what);
    tick(2);
    check(seq_err[ERR_CTRL_COPY] == '0, $sformatf("compare clean after %s", what));
  endtask

  // Each output is forced whole to its value at the start with one field changed. The values
  // are static because a force keeps reading them.
  win_rsp_t    [NUM_CORES-1:0] stuck_answers;
  win_status_t [NUM_CORES-1:0] stuck_status;
  entry_mask_t                 stuck_enable;
  vote_ctrl_t                  stuck_vote;
  core_ctrl_t  [NUM_CORES-1:0] stuck_core;
  port_ctrl_t  [NUM_CORES-1:0] stuck_port;
  seq_stat_t                   stuck_stat;
  win_req_t    [NUM_CORES-1:0] stuck_requests;

  task automatic expect_output_clean_after_reset(string what);
    frame_reset();
    tick(FRAME_RESET_CYCLES + 4);
    check(seq_err[ERR_CTRL_COPY] == '0, $sformatf("compare clean after %s", what));
  endtask

  // An output stuck past the output compare's tap must show at its reader: a hold bit and a
  // locked STATUS bit against the port's parity, and a vote control bit against its
  // complement. Each is checked before an edge sees it. A released output keeps its forced
  // value until its logic runs again, so a frame reset follows each release.
  task automatic test_reader_rails();
    $assertoff(0, dut);
    tick();
    stuck_port = seq_port_ctrl;
    stuck_port[2].hold = !stuck_port[2].hold;
    force dut.seq_port_ctrl_o = stuck_port;
    #1;
    check(!reader_rails_ok, "port hold bit past the compare tap");
    release dut.seq_port_ctrl_o;
    expect_output_clean_after_reset("the hold bit");
    check(reader_rails_ok, "reader checks clean after the hold bit");

    stuck_status = seq_port_status;
    stuck_status[0].locked = !stuck_status[0].locked;
    force dut.seq_port_status_o = stuck_status;
    #1;
    check(!reader_rails_ok, "locked STATUS bit past the compare tap");
    release dut.seq_port_status_o;
    expect_output_clean_after_reset("the locked bit");
    check(reader_rails_ok, "reader checks clean after the locked bit");

    stuck_vote = seq_vote_ctrl;
    stuck_vote.member[1][0] = !stuck_vote.member[1][0];
    force dut.seq_vote_ctrl_o = stuck_vote;
    #1;
    check(!reader_rails_ok, "vote member bit past the compare tap");
    release dut.seq_vote_ctrl_o;
    expect_output_clean_after_reset("the member bit");
    check(reader_rails_ok, "reader checks clean after the member bit");
    $asserton(0, dut);
  endtask

  task automatic test_output_copy();
    // The bound checker sees the stuck outputs too
    $assertoff(0, dut);

    stuck_answers = seq_port_win;
    stuck_answers[2].data[0] = !stuck_answers[2].data[0];
    force dut.seq_port_win_o = stuck_answers;
    expect_output_flagged("window answer data bit");
    release dut.seq_port_win_o;
    expect_output_clean("window answer data bit");

    stuck_status = seq_port_status;
    stuck_status[3].size = ~stuck_status[3].size;
    force dut.seq_port_status_o = stuck_status;
    expect_output_flagged("status size");
    release dut.seq_port_status_o;
    expect_output_clean("status size");

    stuck_status = seq_port_status;
    stuck_status[1].call = !stuck_status[1].call;
    force dut.seq_port_status_o = stuck_status;
    expect_output_flagged("status call");
    release dut.seq_port_status_o;
    expect_output_clean("status call");

    stuck_enable = seq_cmp_enable;
    stuck_enable[NUM_ENTRIES-1] = !stuck_enable[NUM_ENTRIES-1];
    force dut.seq_cmp_enable_o = stuck_enable;
    expect_output_flagged("compare enable");
    release dut.seq_cmp_enable_o;
    expect_output_clean("compare enable");

    stuck_stat = seq_stat;
    stuck_stat.held[0] = !stuck_stat.held[0];
    force dut.seq_stat_o = stuck_stat;
    expect_output_flagged("held mask");
    release dut.seq_stat_o;
    expect_output_clean("held mask");

    stuck_stat = seq_stat;
    stuck_stat.table_q.group[1].state = GROUP_SAFE;
    force dut.seq_stat_o = stuck_stat;
    expect_output_flagged("group state");
    release dut.seq_stat_o;
    expect_output_clean("group state");

    // These three are driven from a procedural block, and a released variable keeps its
    // forced value until the block runs again, so a frame reset changes its inputs first
    stuck_vote = seq_vote_ctrl;
    stuck_vote.active = !stuck_vote.active;
    force dut.seq_vote_ctrl_o = stuck_vote;
    expect_output_flagged("voted path active");
    release dut.seq_vote_ctrl_o;
    expect_output_clean_after_reset("voted path active");

    stuck_core = seq_core_ctrl;
    stuck_core[2].source = ~stuck_core[2].source;
    force dut.seq_core_ctrl_o = stuck_core;
    expect_output_flagged("core source");
    release dut.seq_core_ctrl_o;
    expect_output_clean_after_reset("core source");

    stuck_port = seq_port_ctrl;
    stuck_port[1].hold = !stuck_port[1].hold;
    force dut.seq_port_ctrl_o = stuck_port;
    expect_output_flagged("port hold");
    release dut.seq_port_ctrl_o;
    expect_output_clean_after_reset("port hold");

    tick(4);
    $asserton(0, dut);
  endtask

  // A request bit stuck where the sequencer reads it, for both copies at once
  task automatic test_request_parity();
    $assertoff(0, dut);

    stuck_requests = port_seq_win;
    stuck_requests[1].data[17] = !stuck_requests[1].data[17];
    force dut.port_seq_win_i = stuck_requests;
    expect_output_flagged("request data bit");
    release dut.port_seq_win_i;
    expect_output_clean("request data bit");

    stuck_requests = port_seq_win;
    stuck_requests[3].valid = !stuck_requests[3].valid;
    force dut.port_seq_win_i = stuck_requests;
    expect_output_flagged("request valid");
    release dut.port_seq_win_i;
    expect_output_clean("request valid");

    tick(4);
    $asserton(0, dut);
  endtask

  // Random operations, checked by the bound checker and the port models
  task automatic test_random(int unsigned rounds);
    int unsigned errors_before;
    errors_before = stray_answers;
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned pick;
      pick = $urandom_range(0, 9);
      case (pick)
        0: apb_join(2'($urandom_range(1, 3)));
        1: try_issue($urandom_range(0, 3), WIN_REQUEST, 64'($urandom_range(1, 3)));
        2, 3: try_issue($urandom_range(0, 3), WIN_JOIN);
        4: begin
          for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
            if (seq_stat.table_q.group[g].state == GROUP_LOCKED) begin
              for (int unsigned p = 0; p < NUM_CORES; p++) exit_group[p] = '0;
              exit_group[seq_stat.table_q.group[g].port] = seq_stat.table_q.group[g].members;
              if (ones(
                      seq_stat.table_q.group[g].members
                  ) >= 2 && !pend_valid[seq_stat.table_q.group[g].port])
                exit_reads(seq_stat.table_q.group[g].members);
            end
          end
        end
        5: begin
          int unsigned c;
          c = $urandom_range(0, 3);
          plat_seq_reset_req[c] = 1'b1;
          tick($urandom_range(1, 4));
          plat_seq_reset_req[c] = 1'b0;
        end
        6: begin
          obs_seq.join_expire = 1'b1;
          tick();
          obs_seq.join_expire = 1'b0;
        end
        7: busy = 4'($urandom_range(0, 15));
        8: begin
          int unsigned g;
          g = $urandom_range(0, 1);
          if ($urandom_range(0, 3) == 0) begin
            err_seq.safe[g] = 1'b1;
            tick();
            err_seq = '0;
            tick(2);
            err_seq.safe_release[g] = 1'b1;
            tick();
            err_seq = '0;
            err_seq.iso_release = '1;
            tick();
            err_seq = '0;
            err_seq.tested = '1;
          end
        end
        default: ;
      endcase
      tick($urandom_range(1, 6));
      err_seq = '0;
      if (r % 50 == 49) busy = '0;
    end
    check(stray_answers == errors_before, "no answer without a pending access");
    check(seq_err[ERR_CTRL_COPY] == '0, "copies agreed throughout");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    stray_answers = 0;
    pend_valid = '0;
    busy = '0;
    rfire_wait = '{default: -1};
    dropped = '{default: 0};
    vote_seq_busy = 1'b0;
    core_seq_exit = '0;
    plat_seq_reset_req = '0;
    sync_seq_trigger = 1'b0;
    regs_seq_cfg = '0;
    regs_seq_cfg.eligible = '1;
    regs_seq_cfg.trigger_size = 2'd2;
    regs_seq_cmd = '0;
    obs_seq = '0;
    err_seq = '0;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      exit_group[p] = '0;
      pend_op[p] = WIN_JOIN;
      pend_data[p] = '0;
    end

    frame_reset();
    test_frame_reset();
    test_join_apb();
    test_exit_success();
    test_exit_busy();
    test_request();
    test_trigger();
    test_priority();
    test_first_n(2, 4'b1011);
    test_first_n(0, 4'b1110);
    test_first_n(3, 4'b0111);
    test_barrier_reset();
    test_group_warm_reset();
    test_safe();
    test_isolation();
    check(reader_rail_errors == 0, "reader checks clean before the planted faults");
    test_reader_rails();
    test_copy_error();
    test_output_copy();
    test_request_parity();
    frame_reset();
    tick(12);
    // The planted copy faults above move copy B away from A, so the count starts again
    reader_rail_errors = 0;
    test_release_after_rejoin();
    frame_reset();
    tick(12);
    test_safe_at_rejoin_release();
    frame_reset();
    tick(12);
    test_triple_exit();
    test_isolated_owner_warm_reset();
    test_outvoted_exit_hold();
    test_busy_retry_rearm();
    test_random(400);
    check(reader_rail_errors == 0, "reader checks clean after the planted faults");
    test_exit_hold_rails(4'b0010);
    test_exit_hold_rails(4'b0000);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
