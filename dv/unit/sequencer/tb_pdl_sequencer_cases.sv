// Sequencer cases from the Murphi models, and two pairs in every pairing
module tb_pdl_sequencer_cases;
  import pdl_pkg::*;

  localparam int unsigned WATCHDOG = 20000;
  localparam logic [NUM_CORES-1:0][1:0] ALL_FREE = {NUM_CORES{2'b01}};

  logic clk_i;
  logic rst_ni;

  win_req_t [NUM_CORES-1:0] port_seq_win;
  win_rsp_t [NUM_CORES-1:0] seq_port_win;
  port_stat_t [NUM_CORES-1:0] port_seq_stat;
  logic vote_seq_busy;
  core_mask_t core_seq_exit;
  core_mask_t core_seq_rfire;
  core_mask_t plat_seq_reset_req;
  logic sync_seq_trigger;
  cfg_t regs_seq_cfg;
  cmd_t regs_seq_cmd;
  obs_seq_t obs_seq;
  err_seq_t err_seq;
  // Outputs these cases do not look at stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  port_ctrl_t [NUM_CORES-1:0] seq_port_ctrl;
  core_ctrl_t [NUM_CORES-1:0] seq_core_ctrl;
  vote_ctrl_t seq_vote_ctrl;
  entry_mask_t seq_cmp_enable;
  logic [NUM_CORES-1:0][1:0] seq_port_lock;
  win_status_t [NUM_CORES-1:0] seq_port_status;
  seq_stat_t seq_stat;
  err_flags_t seq_err;
  /* verilator lint_on UNUSEDSIGNAL */

  pdl_sequencer dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_seq_win_i      (port_seq_win),
      .seq_port_win_o      (seq_port_win),
      .port_seq_stat_i     (port_seq_stat),
      .vote_seq_busy_i     (vote_seq_busy),
      .core_seq_exit_i     (core_seq_exit),
      .core_seq_rfire_i    (core_seq_rfire),
      .plat_seq_reset_req_i(plat_seq_reset_req),
      .sync_seq_trigger_i  (sync_seq_trigger),
      .regs_seq_cfg_i      (regs_seq_cfg),
      .regs_seq_cmd_i      (regs_seq_cmd),
      .obs_seq_i           (obs_seq),
      .err_seq_i           (err_seq),
      .seq_port_ctrl_o     (seq_port_ctrl),
      .seq_core_ctrl_o     (seq_core_ctrl),
      .seq_vote_ctrl_o     (seq_vote_ctrl),
      .seq_cmp_enable_o    (seq_cmp_enable),
      .seq_port_lock_o     (seq_port_lock),
      .seq_port_status_o   (seq_port_status),
      .seq_stat_o          (seq_stat),
      .seq_err_o           (seq_err)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    #(10 * WATCHDOG);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  // Reference of the group layout, written from the rules and not from the design
  function automatic int unsigned owner_of(core_mask_t members);
    for (int unsigned c = 0; c < NUM_CORES; c++) if (members[c]) return c;
    return 0;
  endfunction

  function automatic int unsigned slot_of(core_mask_t members, int unsigned core);
    int unsigned below;
    below = 0;
    for (int unsigned c = 0; c < core; c++) if (members[c]) below++;
    if ($countones(members) == 2) return (below == 0) ? 0 : 2;
    return below;
  endfunction

  function automatic entry_mask_t entries_of(core_mask_t members);
    entry_mask_t mask;
    int unsigned index;
    mask  = '0;
    index = 0;
    for (int unsigned a = 0; a < NUM_CORES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CORES; b++) begin
        if (members[a] && members[b]) mask[index] = 1'b1;
        index++;
      end
    end
    return mask;
  endfunction

  // Port models: an access waits until answered, or dropped by flush or clear
  typedef struct {
    win_op_e op;
    logic error;
    logic [63:0] data;
  } answer_t;

  logic [NUM_CORES-1:0] pend_valid;
  win_op_e pend_op[NUM_CORES];
  logic [63:0] pend_data[NUM_CORES];
  answer_t answers[NUM_CORES][$];
  int unsigned dropped[NUM_CORES];
  int unsigned stray_answers;
  logic [NUM_CORES-1:0] busy;

  // Members see the EXIT answer of their group port one cycle after it is given, plus
  // their slot; a member in rfire_block never takes it
  core_mask_t exit_group[NUM_CORES];
  core_mask_t rfire_block;
  int rfire_wait[NUM_CORES];

  // A port with reads still at the interconnect keeps a window answer, and its read hold,
  // for answer_delay cycles after the sequencer gives it
  int unsigned answer_delay[NUM_CORES];
  int unsigned answer_left[NUM_CORES];

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      port_seq_win[p].valid = pend_valid[p];
      port_seq_win[p].op = pend_op[p];
      port_seq_win[p].data = pend_data[p];
      port_seq_stat[p] = '0;
      port_seq_stat[p].busy = busy[p];
      port_seq_stat[p].read_hold = pend_valid[p] || answer_left[p] != 0;
      core_seq_rfire[p] = rfire_wait[p] == 0 && !rfire_block[p];
    end
  end

  always @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CORES; c++)
    if (rfire_wait[c] >= 0) rfire_wait[c] <= rfire_wait[c] - 1;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (answer_left[p] != 0) answer_left[p] <= answer_left[p] - 1;
      if (seq_port_win[p].valid) begin
        if (!pend_valid[p]) begin
          stray_answers <= stray_answers + 1;
        end else begin
          answers[p].push_back('{pend_op[p], seq_port_win[p].error, seq_port_win[p].data});
          pend_valid[p]  <= 1'b0;
          answer_left[p] <= answer_delay[p];
          if (pend_op[p] == WIN_EXIT && seq_port_win[p].data == WIN_CODE_SUCCESS) begin
            for (int unsigned c = 0; c < NUM_CORES; c++) begin
              if (exit_group[p][c]) rfire_wait[c] <= 1 + int'(slot_of(exit_group[p], c));
            end
          end
        end
      end else if (pend_valid[p] && (seq_port_ctrl[p].flush || seq_port_ctrl[p].clear)) begin
        pend_valid[p] <= 1'b0;
        dropped[p] <= dropped[p] + 1;
      end
    end
  end

  // Stimulus, driven after the falling edge
  task automatic tick(int unsigned count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  // Port numbers come in as int unsigned for the loops, only the low bits index
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic issue(int unsigned port, win_op_e op, logic [63:0] data = '0);
    while (pend_valid[port]) tick();
    pend_valid[port] = 1'b1;
    pend_op[port] = op;
    pend_data[port] = data;
  endtask

  task automatic apb_join(logic [1:0] size);
    regs_seq_cmd.join_start = 1'b1;
    regs_seq_cmd.join_size  = size;
    tick();
    regs_seq_cmd = '0;
  endtask

  function automatic bit take_answer(int unsigned port, win_op_e op, logic [63:0] data);
    answer_t item;
    if (answers[port].size() == 0) return 0;
    item = answers[port].pop_front();
    return item.op == op && !item.error && item.data == data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic wait_state(int unsigned group, group_state_e state, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (seq_stat.table_q.group[group].state != state && waited < limit) begin
      tick();
      waited++;
    end
  endtask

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
    regs_seq_cfg.eligible = mask;
    apb_join(2'($countones(mask)));
    tick();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (mask[c]) begin
        issue(c, WIN_JOIN);
        tick();
      end
    end
    regs_seq_cfg.eligible = '1;
    wait_state(group, GROUP_LOCKED, 60);
    check(
        seq_stat.table_q.group[group].state == GROUP_LOCKED && seq_stat.table_q.group[group]
          .members == mask,
        $sformatf("group %0d formed from %b", group, mask));
    exit_group[owner_of(mask)] = mask;
  endtask

  // Every member reads EXIT in its own view, slot by slot
  task automatic exit_reads(core_mask_t mask);
    issue(owner_of(mask), WIN_EXIT);
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      for (int unsigned c = 0; c < NUM_CORES; c++)
      if (mask[c] && slot_of(mask, c) == slot) core_seq_exit[c] = 1'b1;
      tick();
      core_seq_exit = '0;
    end
  endtask

  // Layout of two pairs against the reference
  task automatic check_layout(core_mask_t first, core_mask_t second);
    core_mask_t both;
    both = first | second;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_mask_t mine;
      mine = first[c] ? first : second;
      check(seq_core_ctrl[c].source == core_idx_t'(owner_of(mine
            )) && seq_core_ctrl[c].slot == slot_t'(slot_of(mine, c
            )) && !seq_core_ctrl[c].voted && !seq_core_ctrl[c].warm_reset, $sformatf(
            "core %0d controls in %b", c, mine));
      check(seq_port_ctrl[c].mode == ((c == owner_of(mine)) ? PORT_PAIR : PORT_QUIET), $sformatf(
            "port %0d mode", c));
      check(seq_port_lock[c] == 2'b10, $sformatf("port %0d locked", c));
    end
    check(seq_cmp_enable == (entries_of(first) | entries_of(second)), $sformatf(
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
    check(take_answer(owner_of(first), WIN_EXIT, WIN_CODE_SUCCESS), "first pair exits");
    check(
        seq_stat.table_q.group[0].state == GROUP_NONE &&
              seq_stat.table_q.group[1].state == GROUP_LOCKED,
        "second pair stays locked");
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      check(seq_port_lock[c] == (first[c] ? 2'b01 : 2'b10), $sformatf("lock %0d after one exit", c
            ));
    end
    check(seq_cmp_enable == entries_of(second), "second pair still compared");
    exit_reads(second);
    tick(8);
    check(take_answer(owner_of(second), WIN_EXIT, WIN_CODE_SUCCESS), "second pair exits");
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
        0, WIN_EXIT, WIN_CODE_SUCCESS), "core 0 released, core 1 still in the tail");
    apb_join(2);
    tick();
    check(seq_stat.join_state == JOIN_BARRIER && seq_stat.call == 4'b1100, $sformatf(
          "call %b leaves out the released core", seq_stat.call));
    issue(0, WIN_JOIN);
    tick(2);
    check(take_answer(0, WIN_JOIN, WIN_CODE_REJECT), "released core's JOIN rejected");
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
    check(take_answer(1, WIN_EXIT, WIN_CODE_SUCCESS
          ) && seq_stat.table_q.group[0].state == GROUP_NONE, "exit completes");
  endtask

  // Model case: after BUSY the bits are gone, and one member reading EXIT again is not enough
  task automatic test_stray_exit_after_busy();
    form(4'b0110, 0);
    busy[1] = 1'b1;
    exit_reads(4'b0110);
    tick(2);
    check(take_answer(1, WIN_EXIT, WIN_CODE_BUSY), "BUSY while the port is busy");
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
    check(take_answer(0, WIN_EXIT, WIN_CODE_BUSY), "BUSY decided while the port is busy");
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
    check(take_answer(0, WIN_EXIT, WIN_CODE_BUSY), "second BUSY");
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
    final_seen = seq_cmp_enable == entries_of(4'b0011);
    tick();
    after_seen = seq_cmp_enable == '0;
    check(final_seen, "answer-cycle outputs of slots 0 and 1 compared after the dissolve");
    check(after_seen, "compare off one cycle later");
    check(take_answer(0, WIN_EXIT, WIN_CODE_SUCCESS), "exit answered SUCCESS");
    err_seq.iso_release = 4'b0100;
    tick();
    err_seq.tested = 4'b0100;
    tick();
    err_seq = '0;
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
    check(stray_answers == 0, "no answer without a pending access");
    check(seq_err[ERR_CTRL_COPY] == '0, "copies agreed");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
