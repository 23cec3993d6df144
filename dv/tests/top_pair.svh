// Lockstep pairs: joining, traffic, divergence and exit

// Boot with the given programs, then open a join of size 2 or 3 over APB among the eligible cores
task automatic join_by_apb(core_mask_t eligible, int unsigned size, int unsigned restore_program);
  reg_write(REG_ELIGIBLE, 32'(eligible));
  set_restore(restore_program);
  reg_write(REG_JOIN_CMD, size);
  cycles(4);
  wait_join_idle();
endtask

// Programs: called cores join, the others run traffic
task automatic boot_for_join(core_mask_t callers);
  int unsigned programs[NUM_CORES];
  for (int c = 0; c < NUM_CORES; c++) programs[c] = callers[c] ? PROG_JOINER : PROG_TRAFFIC;
  boot(programs[0], programs[1], programs[2], programs[3]);
endtask

task automatic form_pair(core_mask_t pair, int unsigned restore_program);
  boot_for_join(pair);
  cycles(50);
  join_by_apb(pair, 2, restore_program);
  wait_group(0, GROUP_LOCKED);
endtask

task automatic test_pair_join_request();
  targets.require("join_release");
  targets.require("pair_exit");
  targets.require("pair_leader_latency");
  u_irq.set_random('1, '1, '0);
  reg_write(REG_ELIGIBLE, 32'hF);
  plat_reset_vector[0] = program_vector(PROG_REQUEST2);
  set_restore(PROG_LOCKED);
  boot(PROG_REQUEST2, PROG_JOINER, PROG_JOINER, PROG_JOINER);
  set_restore(PROG_LOCKED);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  reg_expect(REG_JOIN_STATUS, 32'h0200_0000, 32'h0300_0000);
endtask

task automatic test_pair_join_apb();
  targets.require("join_release");
  targets.require("pair_exit");
  form_pair(4'b0101, PROG_LOCKED);
  reg_expect(REG_GROUP0, 32'h0000_0251);
  reg_expect(REG_GROUP_STATUS, 32'h0009_0001, 32'h00FF_00FF);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

// The trigger is ignored while TRIGGER_EN is clear, and opens a join once it is set
task automatic test_pair_join_trigger();
  targets.require("join_release");
  boot_for_join(4'b1010);
  reg_write(REG_ELIGIBLE, 32'hA);
  set_restore(PROG_LOCKED);
  u_irq.pulse_trigger(6);
  cycles(30);
  reg_expect(REG_JOIN_STATUS, 32'h0, 32'h3);
  reg_write(REG_JOIN_CFG, 32'h12);
  cycles(5);
  u_irq.pulse_trigger(6, 0.77ns);
  wait_group(0, GROUP_LOCKED);
  reg_expect(REG_GROUP0, 32'h0000_12A1);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

// Two pairs at once, in each of the three ways four cores pair up
task automatic test_pair_pairings();
  core_mask_t first[3] = '{4'b0011, 4'b0101, 4'b1001};
  targets.require("pair_exit");
  for (int k = 0; k < 3; k++) begin
    boot(PROG_JOINER, PROG_JOINER, PROG_JOINER, PROG_JOINER);
    cycles(40);
    join_by_apb(first[k], 2, PROG_LOCKED);
    wait_group(0, GROUP_LOCKED);
    join_by_apb(~first[k], 2, PROG_LOCKED);
    wait_group(1, GROUP_LOCKED);
    reg_expect(REG_GROUP0, 32'h201 | (32'(first[k]) << 4));
    wait_group(0, GROUP_NONE, 20000);
    wait_group(1, GROUP_NONE, 20000);
    wait_until_idle();
  end
endtask

task automatic test_pair_traffic();
  targets.require("pair_leader_latency");
  targets.require("pair_exit");
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 500, TF_MIXED | TF_ERRORS | TF_SMALL);
  program_set(PROG_TEST, 2, OP_WFI);
  program_set(PROG_TEST, 3, OP_TRAFFIC, 100, TF_MIXED | TF_DENSE);
  program_set(PROG_TEST, 4, OP_FENCE);
  program_set(PROG_TEST, 5, OP_EXIT);
  program_set(PROG_TEST, 6, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 7, OP_FENCE);
  u_irq.set_random('1, '1, '0);
  form_pair(4'b0011, PROG_TEST);
  port_config[0].ready_percent = 30;
  for (int i = 0; i < 6; i++) begin
    cycles(150);
    plat_halt_req[0] <= 1;
    cycles(20 + i);
    plat_halt_req[0] <= 0;
  end
  wait_group(0, GROUP_NONE, 40000);
  wait_until_idle();
endtask

// Divergence of one member by a flipped state bit
task automatic test_pair_diverge(inject_e kind, bit leader_first);
  int unsigned culprit;
  targets.require(leader_first ? "pair_detect_leader_first" : "pair_detect_checker_first");
  form_pair(4'b1010, PROG_LOCKED_ENDLESS);
  cycles(120);
  culprit = leader_first ? 1 : 3;
  inject(culprit, kind, cycle + 5);
  wait_group(0, GROUP_SAFE, 400);
  cycles(40);
  reg_expect(REG_GROUP0, 32'h0000_12A6);
  recover(0, 4'b1010, PROG_SELFTEST_OK);
  wait_until_idle();
  reg_expect(REG_ISOLATED, 32'h0);
  reg_expect(REG_SELFTEST_STATUS, 32'h0000_000A);
endtask

task automatic test_pair_exit_busy();
  targets.require("pair_exit");
  form_pair(4'b0110, PROG_LOCKED_BUSY);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  expect_answer(1, 0, TAG_STATUS, AXI_RESP_OKAY, 64'h0000_0000_0000_0109);
  expect_answer(1, 1, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_BUSY);
  expect_answer(1, 2, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_SUCCESS);
  expect_answer(2, 1, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_BUSY);
  expect_answer(2, 2, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_SUCCESS);
endtask

// A lone JOIN read blocks only its core until the barrier timer expires
task automatic test_pair_lone_join();
  longint unsigned arrived;
  longint unsigned answered;
  int unsigned others;
  program_set(PROG_TEST, 0, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_REQUEST, 2);
  program_set(PROG_TEST, 3, OP_JOIN);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 5, OP_FENCE);
  frame_reset();
  reg_write(REG_TIMER_BARRIER, 32'd3);
  events_clear();
  restart_cores(PROG_TEST, PROG_TRAFFIC, PROG_TRAFFIC, PROG_TRAFFIC);
  wait_until_idle();
  wait_join_idle();
  expect_answer(0, 0, TAG_REQUEST, AXI_RESP_OKAY, 0, 0);
  expect_answer(0, 1, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);

  // The JOIN read was held until the barrier expired, while the other cores went on
  arrived = 0;
  foreach (core_ar_taken[0][i])
    if (window_offset(core_ar_taken[0][i].addr, WIN_OFS_JOIN)) arrived = core_ar_taken[0][i].at;
  answered = (cores[0].answers.size() > 1) ? cores[0].answers[1].when : 0;
  others = 0;
  for (int c = 1; c < NUM_CORES; c++)
    foreach (core_ar_taken[c][i])
      if (core_ar_taken[c][i].at > arrived && core_ar_taken[c][i].at < answered) others++;
  if (arrived == 0 || answered < arrived + 16)
    tb_error($sformatf("JOIN read taken in cycle %0d was answered in %0d, not held to the expiry",
                       arrived, answered));
  if (others == 0) tb_error("no other core handed over a read while the JOIN read was held");
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_TIMER_BARRIER));
  reg_expect(REG_ERR_PORT, 32'h0000_0F00);
  reg_write(REG_ERR_PORT, 32'h0000_0F00);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  cycles(10);
endtask

// A stray EXIT from one member of a pair is a divergence
task automatic test_pair_stray_exit();
  bit handed;
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  reg_write(REG_TIMER_EXIT, 32'd0);
  port_config[0].ar_mode = READY_ALWAYS;
  cycles(100);
  events_clear();
  inject(0, INJECT_EXIT, cycle + 3);
  wait_group(0, GROUP_SAFE, 400);
  handed = 0;
  foreach (core_ar_taken[0][i]) if (window_offset(core_ar_taken[0][i].addr, WIN_OFS_EXIT)) handed = 1;
  if (!handed) tb_error("the stray EXIT read was never handed over");
  cycles(60);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_MISMATCH), 32'(1 << ERR_MISMATCH) | 32'(1 << ERR_TIMER_EXIT));
  if (sm_view.locked[0] !== 1'b1 || sm_view.locked[1] !== 1'b1)
    tb_error("lock changed by the safe state");
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Read data of a read issued before the JOIN read comes back during the drain, slowly taken
task automatic test_pair_drain_backpressure();
  targets.require("join_release");
  program_set(PROG_TEST, 0, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 1, OP_WAIT_CALL);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_SET, SET_RREADY, 15);
  program_set(PROG_TEST, 4, OP_READ, SLOW_BASE + 40'h40, 7, 4);
  program_set(PROG_TEST, 5, OP_JOIN);
  program_set(PROG_TEST, 6, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 7, OP_FENCE);
  boot(PROG_TEST, PROG_TEST, PROG_TRAFFIC, PROG_TRAFFIC);
  port_config[0].slow_latency = 60;
  port_config[1].slow_latency = 90;
  port_config[0].ready_percent = 25;
  events_clear();
  join_by_apb(4'b0011, 2, PROG_LOCKED);
  wait_group(0, GROUP_LOCKED);
  if (drain_held_beat[0].size() == 0 && drain_held_beat[1].size() == 0)
    tb_error("no read data met a low RREADY during the drain");
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

task automatic test_pair_halt_wfi();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 30, TF_MIXED);
  program_set(PROG_TEST, 1, OP_WFI);
  program_set(PROG_TEST, 2, OP_TRAFFIC, 30, TF_MIXED);
  program_set(PROG_TEST, 3, OP_WFI);
  program_set(PROG_TEST, 4, OP_FENCE);
  program_set(PROG_TEST, 5, OP_EXIT);
  program_set(PROG_TEST, 6, OP_FENCE);
  form_pair(4'b1100, PROG_TEST);
  for (int i = 0; i < 4; i++) begin
    cycles(80);
    u_irq.drive(i % 2, 2, 1, 0.31ns);
    cycles(30);
    u_irq.drive(i % 2, 2, 0, 0.52ns);
    plat_halt_req[2] <= 1;
    cycles(9);
    plat_halt_req[2] <= 0;
    // The checker's own lines are ignored while it is a member
    u_irq.drive(1, 3, 1, 0.2ns);
    plat_halt_req[3] <= 1;
    cycles(12);
    plat_halt_req[3] <= 0;
    u_irq.drive(1, 3, 0, 0.2ns);
  end
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

// An interrupt edge that leaves the synchronizer in the cycle slot 0 leaves warm reset. The same
// edge goes to free core 2, whose meip shows when it leaves the synchronizer; the edge is moved
// over four cycles and at least one run must land on the release.
task automatic test_pair_release_interrupt();
  int unsigned hits;
  program_set(PROG_TEST, 0, OP_WFI);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 40, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_EXIT);
  program_set(PROG_TEST, 4, OP_FENCE);
  hits = 0;
  for (int lead = 1; lead <= 4; lead++) begin
    int unsigned waited;
    u_irq.drive(0, 0, 0);
    u_irq.drive(0, 2, 0);
    boot_for_join(4'b0011);
    cycles(40);
    events_clear();
    reg_write(REG_ELIGIBLE, 32'h3);
    set_restore(PROG_TEST);
    reg_write(REG_JOIN_CMD, 32'h2);
    waited = 0;
    while (model.group_reset_seen[0] == 0 && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    while (cycle < model.group_reset_seen[0] + RESET_CYCLES - lead) @(negedge clk);
    fork
      u_irq.drive(0, 0, 1, 0.2ns);
      u_irq.drive(0, 2, 1, 0.2ns);
    join
    wait_group(0, GROUP_LOCKED);
    tb_info($sformatf("edge %0d cycles ahead: free meip rose in %0d, slot 0 left reset in %0d", lead,
                      meip_rose[2].size() > 0 ? meip_rose[2][0] : 0,
                      reset_fell[0].size() > 0 ? reset_fell[0][0] : 0));
    if (reset_fell[0].size() > 0 && meip_rose[2].size() > 0 && meip_rose[2][0] == reset_fell[0][0]) begin
      hits++;
      if (meip_rose[0].size() == 0 || meip_rose[0][0] != reset_fell[0][0] ||
          reset_fell[1].size() == 0 || meip_rose[1].size() == 0 || meip_rose[1][0] != reset_fell[1][0])
        tb_error("a member did not see the interrupt edge in its first cycle out of warm reset");
    end
    cycles(20);
    u_irq.drive(0, 0, 0, 0.2ns);
    u_irq.drive(0, 2, 0, 0.2ns);
    wait_group(0, GROUP_NONE, 20000);
    wait_until_idle();
  end
  if (hits == 0) tb_error("the interrupt edge never left the synchronizer in the release cycle");
endtask

task automatic pair_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_pair_join_request": test_pair_join_request();
    "top_pair_join_apb": test_pair_join_apb();
    "top_pair_join_trigger": test_pair_join_trigger();
    "top_pair_pairings": test_pair_pairings();
    "top_pair_traffic": test_pair_traffic();
    "top_pair_diverge_payload_leader": test_pair_diverge(INJECT_PAYLOAD, 1);
    "top_pair_diverge_payload_checker": test_pair_diverge(INJECT_PAYLOAD, 0);
    "top_pair_diverge_valid_leader": test_pair_diverge(INJECT_VALID, 1);
    "top_pair_diverge_valid_checker": test_pair_diverge(INJECT_VALID, 0);
    "top_pair_diverge_ready_leader": test_pair_diverge(INJECT_RREADY, 1);
    "top_pair_diverge_ready_checker": test_pair_diverge(INJECT_BREADY, 0);
    "top_pair_diverge_halt_leader": test_pair_diverge(INJECT_HALTED, 1);
    "top_pair_diverge_halt_checker": test_pair_diverge(INJECT_HALTED, 0);
    "top_pair_diverge_wfi_leader": test_pair_diverge(INJECT_WFI, 1);
    "top_pair_diverge_wfi_checker": test_pair_diverge(INJECT_WFI, 0);
    "top_pair_exit_busy": test_pair_exit_busy();
    "top_pair_lone_join": test_pair_lone_join();
    "top_pair_stray_exit": test_pair_stray_exit();
    "top_pair_drain_backpressure": test_pair_drain_backpressure();
    "top_pair_halt_wfi": test_pair_halt_wfi();
    "top_pair_release_interrupt": test_pair_release_interrupt();
    default: found = 0;
  endcase
endtask
