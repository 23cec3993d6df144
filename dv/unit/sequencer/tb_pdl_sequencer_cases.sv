// Sequencer cases from the Murphi models, and two pairs in every pairing
module tb_pdl_sequencer_cases;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned WATCHDOG = 20000;
  localparam logic [NUM_CORES-1:0][1:0] ALL_FREE = {NUM_CORES{2'b01}};

  `include "pdl_sequencer_harness.svh"

  task automatic frame_reset();
    rst_ni = 1'b0;
    pend_valid = '0;
    busy = '0;
    rfire_block = '0;
    rfire_wait = '{default: -1};
    answer_delay = '{default: 0};
    answer_left = '{default: 0};
    err_seq = '0;
    obs_seq = '0;
    plat_seq_reset_req = '0;
    regs_seq_cfg.eligible = '1;
    tick(3);
    rst_ni = 1'b1;
    tick(FRAME_RESET_CYCLES + 4);
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      answers[p].delete();
      exit_group[p] = '0;
    end
    dropped = '{default: 0};
  endtask

  // Join of exactly the cores in mask, one JOIN read per cycle
  task automatic form(core_mask_t mask, int unsigned group);
    join_reads(mask);
    regs_seq_cfg.eligible = '1;
    wait_state(group, GROUP_LOCKED, 60);
    check(
        seq_stat.table_q.group[group].state == GROUP_LOCKED && seq_stat.table_q.group[group]
          .members == mask,
        $sformatf("group %0d formed from %b", group, mask));
    exit_group[ref_owner(mask)] = mask;
  endtask

  // Layout of two pairs against the reference
  task automatic check_layout(core_mask_t first, core_mask_t second);
    core_mask_t both;
    both = first | second;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_mask_t mine;
      mine = first[c] ? first : second;
      check(seq_core_ctrl[c].source == core_idx_t'(ref_owner(mine
            )) && seq_core_ctrl[c].slot == slot_t'(ref_slot(mine, c
            )) && !seq_core_ctrl[c].voted && !seq_core_ctrl[c].warm_reset, $sformatf(
            "core %0d controls in %b", c, mine));
      check(seq_port_ctrl[c].mode == ((c == ref_owner(mine)) ? PORT_PAIR : PORT_QUIET), $sformatf(
            "port %0d mode", c));
      check(seq_port_lock[c] == 2'b10, $sformatf("port %0d locked", c));
    end
    check(seq_cmp_enable == (ref_entries(first) | ref_entries(second)), $sformatf(
          "compare entries %b", seq_cmp_enable));
    check(both == '1 && !seq_vote_ctrl.active, "no voted path for two pairs");
  endtask

  // Two pairs in one pairing: both form, both leave, locks follow
  task automatic test_two_pairs(core_mask_t first, core_mask_t second);
    form(first, 0);
    form(second, 1);
    check_layout(first, second);
    exit_reads(first);
    tick(8);
    check(take_answer(ref_owner(first), WIN_EXIT, 0, WIN_CODE_SUCCESS), "first pair exits");
    check(
        seq_stat.table_q.group[0].state == GROUP_NONE &&
              seq_stat.table_q.group[1].state == GROUP_LOCKED,
        "second pair stays locked");
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      check(seq_port_lock[c] == (first[c] ? 2'b01 : 2'b10), $sformatf("lock %0d after one exit", c
            ));
    end
    check(seq_cmp_enable == ref_entries(second), "second pair still compared");
    exit_reads(second);
    tick(8);
    check(take_answer(ref_owner(second), WIN_EXIT, 0, WIN_CODE_SUCCESS), "second pair exits");
    check(
        seq_port_lock == ALL_FREE
          && seq_cmp_enable == '0 && seq_stat.table_q.group[1].state == GROUP_NONE,
        "all free again");
  endtask

  // Model case: a member released in the exit tail stays out of joins until its old group
  // has dissolved. Pair {0,1}; core 1 never takes the answer; a join opens right after core
  // 0's release and must not call core 0.
  task automatic test_tail_overlap();
    form(4'b0011, 0);
    rfire_block = 4'b0010;
    exit_reads(4'b0011);
    while (seq_stat.table_q.core[0].member) tick();
    check(
        seq_stat.table_q.group[0].state == GROUP_EXIT && seq_stat.table_q.core[1].member &&
              take_answer(
        0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "core 0 released, core 1 still in the tail");
    apb_join(2);
    tick();
    check(seq_stat.join_state == JOIN_BARRIER && seq_stat.call == 4'b1100, $sformatf(
          "call %b leaves out the released core", seq_stat.call));
    issue(0, WIN_JOIN);
    tick(2);
    check(take_answer(0, WIN_JOIN, 0, WIN_CODE_REJECT), "released core's JOIN rejected");
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq = '0;
    // The stuck member ends in the safe state, then core 0 may join again
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.group[0].state == GROUP_SAFE, "tail group to safe");
    check(seq_port_lock[0] == 2'b01 && seq_port_lock[1] == 2'b10,
          "released port free, member locked");
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.core[1].isolated && !seq_stat.table_q.core[0].isolated,
          "only the stuck member isolated");
    apb_join(2);
    tick();
    check(seq_stat.call == 4'b1101, $sformatf(
          "core 0 eligible after the dissolve, call %b", seq_stat.call));
    obs_seq.join_expire = 1'b1;
    tick();
    obs_seq = '0;
    rfire_block = '0;
  endtask

  // Model case: a safe request in the cycle of the last release keeps the group with the
  // member that was about to leave, instead of an empty entry on port 0
  task automatic test_safe_at_last_release();
    form(4'b0101, 0);
    exit_reads(4'b0101);
    while (seq_stat.table_q.core[0].member) tick();
    // Core 2 takes the answer in this cycle, slot 2 two cycles behind the leader
    while (!core_seq_rfire[2]) tick();
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].state == GROUP_SAFE &&
              seq_stat.table_q.group[0].port == 0 && seq_stat.table_q.group[0].size == 2,
        "safe entry keeps port and size");
    check(seq_stat.table_q.core[2].member && seq_core_ctrl[2].warm_reset,
          "last member held instead of released");
    check(
        !seq_stat.table_q.core[0].member && seq_port_ctrl[0].mode == PORT_FREE &&
              !seq_port_ctrl[0].flush && seq_port_lock[0] == 2'b01,
        "leader released before stays free");
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq = '0;
    check(
        seq_stat.table_q.group[0].state == GROUP_NONE && seq_stat.table_q.core[2].isolated &&
              !seq_stat.table_q.core[0].isolated && seq_port_lock ==
        ALL_FREE,
        "dissolved with the held member isolated");
    err_seq.iso_release = 4'b0100;
    tick();
    err_seq.tested = 4'b0100;
    tick();
    err_seq = '0;
  endtask

  // Model case: the pair port takes no request while the group's EXIT read waits, so a write
  // cannot slip out in the cycle the exit is granted
  task automatic test_pair_exit_hold();
    bit open_seen;
    form(4'b1010, 0);
    check(!seq_port_ctrl[1].hold, "pair port open while locked");
    issue(1, WIN_EXIT);
    core_seq_exit[1] = 1'b1;
    tick();
    core_seq_exit = '0;
    open_seen = 0;
    for (int unsigned k = 0; k < 3; k++) begin
      if (pend_valid[1] && !seq_port_ctrl[1].hold) open_seen = 1;
      tick();
    end
    check(!open_seen && pend_valid[1], "port held while the EXIT read waits");
    core_seq_exit[3] = 1'b1;
    #1;
    check(
        seq_port_win[1].valid && seq_port_win[1].data == WIN_CODE_SUCCESS && seq_port_ctrl[1].hold,
        "held in the cycle SUCCESS is given");
    tick();
    core_seq_exit = '0;
    tick(8);
    check(take_answer(1, WIN_EXIT, 0, WIN_CODE_SUCCESS
          ) && seq_stat.table_q.group[0].state == GROUP_NONE, "exit completes");
  endtask

  // Model case: after BUSY the bits are gone, and one member reading EXIT again is not enough
  task automatic test_stray_exit_after_busy();
    form(4'b0110, 0);
    busy[1] = 1'b1;
    exit_reads(4'b0110);
    tick(2);
    check(take_answer(1, WIN_EXIT, 0, WIN_CODE_BUSY), "BUSY while the port is busy");
    busy[1] = 1'b0;
    issue(1, WIN_EXIT);
    core_seq_exit[1] = 1'b1;
    tick();
    core_seq_exit = '0;
    tick(10);
    check(answers[1].size() == 0 && pend_valid[1] && seq_stat.table_q.group[0].state == GROUP_EXIT,
          "one member's EXIT stays held");
    obs_seq.group_expire[0] = 1'b1;
    tick();
    obs_seq = '0;
    check(seq_err[ERR_TIMER_EXIT] == 4'b0110, "exit timer names the members");
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    tick();
    check(!pend_valid[1] && answers[1].size() == 0, "held EXIT flushed unanswered");
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq.iso_release = 4'b0110;
    tick();
    err_seq.tested = 4'b0110;
    tick();
    err_seq = '0;
  endtask

  // A BUSY answer that waits at the port behind a slow read keeps the group in EXIT, so the
  // exit timer runs on, and the group returns to LOCKED only once the answer has left
  task automatic test_busy_answer_waits();
    int unsigned exit_cycles;
    form(4'b0101, 0);
    busy[0] = 1'b1;
    answer_delay[0] = 40;
    exit_reads(4'b0101);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_BUSY), "BUSY decided while the port is busy");
    exit_cycles = 0;
    while (port_seq_stat[0].read_hold) begin
      if (seq_stat.table_q.group[0].state == GROUP_EXIT) exit_cycles++;
      tick();
    end
    check(exit_cycles >= 38, $sformatf("EXIT for %0d of the answer's 40 waiting cycles", exit_cycles
          ));
    tick();
    check(seq_stat.table_q.group[0].state == GROUP_LOCKED && seq_port_lock[0] == 2'b10,
          "LOCKED once the answer has left");

    // The same wait cut short by the exit timer
    exit_reads(4'b0101);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_BUSY), "second BUSY");
    tick(20);
    check(seq_stat.table_q.group[0].state == GROUP_EXIT, "EXIT while the second answer waits");
    obs_seq.group_expire[0] = 1'b1;
    tick();
    obs_seq = '0;
    check(seq_err[ERR_TIMER_EXIT] == 4'b0101, "exit timer expires while the answer waits");
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.group[0].state == GROUP_SAFE, "safe state");
    busy[0] = 1'b0;
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq.iso_release = 4'b0101;
    tick();
    err_seq.tested = 4'b0101;
    tick();
    err_seq = '0;
  endtask

  // Degraded triple of slots 0 and 1: the outputs both members drive in the cycles they take
  // the EXIT answer meet at the compare in the cycle after the slot-1 member's R handshake,
  // which is the cycle after the group dissolves
  task automatic test_degraded_exit_compare();
    int unsigned final_seen;
    int unsigned after_seen;
    form(4'b0111, 0);
    err_seq.isolate[2] = 1'b1;
    tick();
    err_seq = '0;
    tick(2);
    check(seq_stat.table_q.group[0].members == 4'b0011 && seq_vote_ctrl.live == 3'b011,
          "slot 2 isolated, slots 0 and 1 go on");
    issue(0, WIN_EXIT);
    core_seq_exit[0] = 1'b1;
    tick();
    core_seq_exit = 4'b0010;
    tick();
    core_seq_exit = '0;
    while (!core_seq_rfire[1]) tick();
    tick();
    check(seq_stat.table_q.group[0].state == GROUP_NONE, "group dissolved at the last release");
    final_seen = seq_cmp_enable == ref_entries(4'b0011);
    tick();
    after_seen = seq_cmp_enable == '0;
    check(final_seen, "answer-cycle outputs of slots 0 and 1 compared after the dissolve");
    check(after_seen, "compare off one cycle later");
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "exit answered SUCCESS");
    err_seq.iso_release = 4'b0100;
    tick();
    err_seq.tested = 4'b0100;
    tick();
    err_seq = '0;
  endtask

  // One cycle of R handshakes of the cores in mask
  task automatic take_beat(core_mask_t mask);
    rfire_force = mask;
    tick();
    rfire_force = '0;
  endtask

  // Pair {0,1} whose leader holds its RREADY low for two cycles of the answer. The checker
  // takes the beat in the first cycle it sees it, which is the leader's cycle of taking it,
  // and both leave in the next cycle.
  task automatic test_pair_checker_takes_first();
    form(4'b0011, 0);
    rfire_block = 4'b0011;
    exit_reads(4'b0011);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "SUCCESS given");
    tick(2);
    take_beat(4'b0011);
    check(!seq_stat.table_q.core[0].member && !seq_stat.table_q.core[1].member &&
              seq_stat.table_q.group[0].state == GROUP_NONE && seq_core_ctrl[1].source == 1,
          "both released the cycle after their own handshake of the answer");
    rfire_block = '0;
  endtask

  // Pair {0,1} whose checker misses the answer in its view. A later R handshake is of another
  // beat, so it releases nothing and the checker waits for the reaction.
  task automatic test_pair_checker_misses();
    form(4'b0011, 0);
    rfire_block = 4'b0010;
    exit_reads(4'b0011);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "SUCCESS given");
    tick(4);
    check(!seq_stat.table_q.core[0].member && seq_stat.table_q.core[1].member,
          "leader released, checker missed its beat");
    take_beat(4'b0010);
    check(seq_stat.table_q.core[1].member && seq_stat.table_q.group[0].state == GROUP_EXIT &&
              seq_core_ctrl[1].source == 0,
          "checker not released by a beat after the answer");
    err_seq.safe[0] = 1'b1;
    tick();
    err_seq = '0;
    check(seq_stat.table_q.group[0].state == GROUP_SAFE && seq_core_ctrl[1].warm_reset,
          "checker held in the safe state");
    err_seq.safe_release[0] = 1'b1;
    tick();
    err_seq.iso_release = 4'b0010;
    tick();
    err_seq.tested = 4'b0010;
    tick();
    err_seq = '0;
    rfire_block = '0;
  endtask

  // Triple {0,1,2} whose member 0 holds its RREADY low. Member 1 takes the answer from the
  // voted response buffer on its lockstep turn and leaves at once, the others after their
  // own handshakes.
  task automatic test_triple_member_before_lead();
    form(4'b0111, 0);
    rfire_block = 4'b0101;
    exit_reads(4'b0111);
    check(take_answer(0, WIN_EXIT, 0, WIN_CODE_SUCCESS), "SUCCESS given");
    tick(3);
    check(!seq_stat.table_q.core[1].member && seq_stat.table_q.core[0].member &&
              seq_stat.table_q.core[2].member && !seq_vote_ctrl.live[1],
          "member 1 released after its handshake, before member 0 took the answer");
    take_beat(4'b0001);
    check(!seq_stat.table_q.core[0].member && seq_stat.table_q.core[2].member,
          "member 0 released after its handshake");
    take_beat(4'b0100);
    check(seq_stat.table_q.group[0].state == GROUP_NONE, "member 2 released, group dissolved");
    rfire_block = '0;
  endtask

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    stray_answers = 0;
    vote_seq_busy = 1'b0;
    core_seq_exit = '0;
    sync_seq_trigger = 1'b0;
    regs_seq_cfg = '0;
    regs_seq_cfg.trigger_size = 2'd2;
    regs_seq_cmd = '0;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      pend_op[p]   = WIN_JOIN;
      pend_data[p] = '0;
    end

    frame_reset();
    test_two_pairs(4'b0011, 4'b1100);
    test_two_pairs(4'b1100, 4'b0011);
    test_two_pairs(4'b0101, 4'b1010);
    test_two_pairs(4'b1010, 4'b0101);
    test_two_pairs(4'b1001, 4'b0110);
    test_two_pairs(4'b0110, 4'b1001);
    frame_reset();
    test_tail_overlap();
    frame_reset();
    test_safe_at_last_release();
    frame_reset();
    test_pair_exit_hold();
    frame_reset();
    test_stray_exit_after_busy();
    frame_reset();
    test_busy_answer_waits();
    frame_reset();
    test_degraded_exit_compare();
    frame_reset();
    test_pair_checker_takes_first();
    frame_reset();
    test_pair_checker_misses();
    frame_reset();
    test_triple_member_before_lead();
    check(stray_answers == 0, "no answer without a pending access");
    check(seq_err[ERR_CTRL_COPY] == '0, "copies agreed");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
