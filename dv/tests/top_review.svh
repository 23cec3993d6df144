// Cases of the design reviews

// Triple exit with a read and a write handed over right after EXIT, then one right before it
task automatic test_dr01_triple_exit_tail();
  targets.require("triple_exit");
  program_set(PROG_TEST, 0, OP_TRAFFIC, 60, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT, 0, 3);
  program_set(PROG_TEST, 3, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 4, OP_FENCE);
  program_set(PROG_TEST + 1, 0, OP_TRAFFIC, 60, TF_MIXED);
  program_set(PROG_TEST + 1, 1, OP_FENCE);
  program_set(PROG_TEST + 1, 2, OP_READ, DATA_BASE + 40'h800, 3, 1);
  program_set(PROG_TEST + 1, 3, OP_EXIT);
  program_set(PROG_TEST + 1, 4, OP_FENCE);
  form_triple(4'b0111, PROG_TEST);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  expect_answer(0, 0, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_BUSY);
  expect_answer(0, 1, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_SUCCESS);
  for (int c = 0; c < 3; c++) begin
    plat_reset_vector[c] = program_vector(PROG_JOINER);
    platform_reset(c, 2);
  end
  cycles(60);
  join_by_apb(4'b0111, 3, PROG_TEST + 1);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

// W before AW on free, pair and triple ports, to the window and to a refused region
task automatic test_dr02_w_before_aw();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 150, TF_MIXED | TF_WFIRST | TF_SAFETY | TF_DENSE);
  program_set(PROG_TEST, 1, OP_SELFTEST, SIGNATURE, 0, 9, WO_W_FIRST);
  program_set(PROG_TEST, 2, OP_REQUEST, 1, 0, 10, WO_W_FIRST);
  program_set(PROG_TEST, 3, OP_WRITE, SAFETY_BASE + 40'h200, 2, 11, WO_W_FIRST);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 100, TF_MIXED | TF_WFIRST);
  program_set(PROG_TEST, 5, OP_FENCE);
  program_set(PROG_TEST, 6, OP_EXIT);
  program_set(PROG_TEST, 7, OP_FENCE);
  program_set(PROG_TEST + 1, 0, OP_TRAFFIC, 150, TF_MIXED | TF_WFIRST | TF_SAFETY);
  program_set(PROG_TEST + 1, 1, OP_WRITE, SAFETY_BASE + 40'h300, 1, 12, WO_W_FIRST);
  program_set(PROG_TEST + 1, 2, OP_FENCE);
  boot(PROG_JOINER, PROG_JOINER, PROG_TEST + 1, PROG_TEST + 1);
  set_region(0, SAFETY_BASE, SAFETY_BASE + 40'hFFF, 1);
  commit_regions();
  join_by_apb(4'b0011, 2, PROG_TEST);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  for (int c = 0; c < 3; c++) begin
    plat_reset_vector[c] = program_vector(PROG_JOINER);
    platform_reset(c, 2);
  end
  cycles(60);
  join_by_apb(4'b0111, 3, PROG_TEST);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

// Outvoted port owner: no release while its port carries the group, release after
task automatic test_dr03_outvote_owner();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 300, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT);
  program_set(PROG_TEST, 3, OP_FENCE);
  form_triple(4'b0111, PROG_TEST);
  cycles(60);
  inject(0, INJECT_HALTED, cycle + 3);
  cycles(30);
  reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
  reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
  reg_write(REG_ISO_RELEASE, 32'h1);
  if (sm_view.locked[0] !== 1'b1) tb_error("port 0 lock dropped while it carries the group");
  if (frame_core_reset[0] !== 1'b1) tb_error("outvoted port owner left warm reset");
  wait_group(0, GROUP_NONE, 20000);
  plat_reset_vector[0] = program_vector(PROG_SELFTEST_OK);
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ISO_RELEASE, 32'h1);
  cycles(100);
  wait_until_idle();
  reg_expect(REG_ISOLATED, 32'h0);
endtask

// Join requested during a comparator self-test leaves the entry's cores out
task automatic test_dr05_cst_join();
  logic [31:0] data;
  boot(PROG_JOINER, PROG_JOINER, PROG_ENDLESS, PROG_ENDLESS);
  reg_write(REG_CST_CTRL, 32'h105);
  set_restore(PROG_LOCKED_SHORT);
  reg_write(REG_ELIGIBLE, 32'hF);
  reg_write(REG_JOIN_CMD, 32'h2);
  reg_read(REG_JOIN_STATUS, data);
  wait_join_idle();
  wait_group(0, GROUP_LOCKED);
  reg_expect(REG_GROUP0, 32'h0000_0231);
  wait_group(0, GROUP_NONE, 20000);
  cycles(700);
  reg_read(REG_CST_STATUS, data);
endtask

// Group warm reset in mid-traffic, with reads and a half-sent write burst outstanding
task automatic test_dr06_group_warm_reset();
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 0, TF_MIXED | TF_DENSE);
  program_set(PROG_TEST + 1, 0, OP_TRAFFIC, 80, TF_MIXED);
  program_set(PROG_TEST + 1, 1, OP_FENCE);
  program_set(PROG_TEST + 1, 2, OP_EXIT);
  program_set(PROG_TEST + 1, 3, OP_FENCE);
  for (int size = 2; size <= 3; size++) begin
    core_mask_t members;
    members = (size == 2) ? 4'b0101 : 4'b0111;
    boot_for_join(members);
    cycles(40);
    join_by_apb(members, size, PROG_TEST);
    wait_group(0, GROUP_LOCKED);
    port_config[0].w_mode = READY_SLOW;
    port_config[0].max_latency = 40;
    cycles(200);
    plat_reset_vector[0] = program_vector(PROG_TEST + 1);
    plat_reset_req[2] <= 1;
    cycles(5);
    plat_reset_req[2] <= 0;
    plat_reset_req[0] <= 1;
    cycles(6);
    plat_reset_req[0] <= 0;
    port_config[0].set_all(READY_RANDOM);
    wait_group(0, GROUP_LOCKED, 2000);
    if (sm_view.locked[0] !== 1'b1) tb_error("group warm reset dropped the lock");
    wait_group(0, GROUP_NONE, 20000);
    wait_until_idle();
  end
endtask

// Warm reset of a core waiting in the barrier, without and with a second JOIN read afterwards
task automatic test_dr07_barrier_reset();
  for (int k = 0; k < 3; k++) begin
    program_set(PROG_TEST + k, 0, OP_WAIT_CALL);
    program_set(PROG_TEST + k, 1, OP_DELAY, 120 * k);
    program_set(PROG_TEST + k, 2, OP_JOIN);
    program_set(PROG_TEST + k, 3, OP_TRAFFIC, 20, TF_MIXED);
    program_set(PROG_TEST + k, 4, OP_FENCE);
  end
  for (int second = 0; second < 2; second++) begin
    boot(PROG_TRAFFIC, PROG_TEST + 2, PROG_TEST, PROG_TEST + 1);
    cycles(20);
    reg_write(REG_ELIGIBLE, 32'hE);
    set_restore(PROG_LOCKED_SHORT);
    reg_write(REG_JOIN_CMD, 32'h2);
    cycles(40);
    plat_reset_vector[2] = program_vector(second ? PROG_TEST : PROG_TRAFFIC);
    platform_reset(2, 4);
    wait_join_idle(2000);
    wait_group(0, GROUP_LOCKED);
    reg_expect(REG_GROUP0, second ? 32'h0000_22C1 : 32'h0000_12A1);
    wait_group(0, GROUP_NONE, 20000);
    wait_until_idle();
  end
endtask

// Stale payload from before the join and across a warm reset raises no mismatch
task automatic test_dr08_stale_payload();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 100, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT);
  program_set(PROG_TEST, 3, OP_FENCE);
  boot_for_join(4'b1001);
  cycles(30);
  join_by_apb(4'b1001, 2, PROG_TEST);
  wait_group(0, GROUP_LOCKED);
  cycles(60);
  plat_reset_vector[0] = program_vector(PROG_TEST);
  platform_reset(0, 3);
  wait_group(0, GROUP_LOCKED, 2000);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  reg_expect(REG_ERR_STATUS, 32'h0);
endtask

// A second member diverges one aligned cycle after the first in a triple
task automatic test_dr11_second_divergence();
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(100);
  events_clear();
  inject(2, INJECT_WFI, cycle + 6);
  gen_core[0].u_core.schedule(INJECT_HALTED, cycle + 5);
  wait_group(0, GROUP_SAFE, 400);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE) | 32'(1 << ERR_NO_MAJORITY));
  check_second_divergence(0, 2);
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// The new group's first fetch after release is answered
task automatic test_dr13_first_fetch();
  form_pair(4'b0110, PROG_FIRST_READ);
  cycles(100);
  wait_until_idle();
endtask

// A store handed over after the JOIN read completes before the group forms
task automatic test_dr14_store_after_join();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 30, TF_MIXED);
  program_set(PROG_TEST, 1, OP_WAIT_CALL);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_JOIN, 0, 1);
  program_set(PROG_TEST, 4, OP_FENCE);
  boot(PROG_TEST, PROG_TRAFFIC, PROG_TRAFFIC, PROG_TEST);
  port_config[0].max_latency = 30;
  port_config[3].max_latency = 30;
  join_by_apb(4'b1001, 2, PROG_LOCKED_SHORT);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
endtask

// Divergence of the checker after the leader took the SUCCESS answer
task automatic test_dr18_exit_tail_divergence();
  int unsigned waited;
  program_set(PROG_TEST, 0, OP_TRAFFIC, 60, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT);
  program_set(PROG_TEST, 3, OP_TRAFFIC, 40, TF_MIXED);
  program_set(PROG_TEST, 4, OP_FENCE);
  form_pair(4'b0011, PROG_TEST);
  waited = 0;
  while (cores[0].answers.size() == 0 && waited < 5000) begin
    @(negedge clk);
    waited++;
  end
  inject(1, INJECT_RREADY, cycle + 1);
  wait_group(0, GROUP_SAFE, 400);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_MISMATCH));
  reg_expect(REG_ERR_PORT, 32'h0000_0003);
  if (frame_core_reset[0] !== 1'b0) tb_error("released leader was put back in reset");
  recover(0, 4'b0010, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Stalled requests kept at the port while their source goes away
task automatic test_sr1_stall(int unsigned scenario);
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 0, TF_WRITES | TF_BURSTS | TF_DENSE);
  program_set(PROG_TEST + 1, 0, OP_TRAFFIC, 40, TF_MIXED);
  program_set(PROG_TEST + 1, 1, OP_FENCE);
  program_set(PROG_TEST + 1, 2, OP_EXIT, 0, 2);
  program_set(PROG_TEST + 1, 3, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST + 1, 4, OP_FENCE);
  case (scenario)
    0: begin
      boot(PROG_TEST, PROG_TRAFFIC, PROG_TRAFFIC, PROG_TRAFFIC);
      cycles(100);
    end
    1: begin
      form_pair(4'b0011, PROG_TEST);
      cycles(100);
    end
    2: begin
      int unsigned waited;
      form_pair(4'b0011, PROG_TEST + 1);
      waited = 0;
      while (cores[0].pc != 2 && waited < 5000) begin
        @(negedge clk);
        waited++;
      end
    end
    default: begin
      form_triple(4'b0111, PROG_TEST);
      cycles(100);
    end
  endcase
  port_config[0].aw_mode = READY_STALL;
  port_config[0].w_mode = READY_ALWAYS;
  cycles(20);
  case (scenario)
    0: begin
      plat_reset_vector[0] = program_vector(PROG_FIRST_READ);
      platform_reset(0, 6);
    end
    1: inject(1, INJECT_STATE, cycle + 2);
    2: ;
    default: inject(2, INJECT_WFI, cycle + 2);
  endcase
  cycles(scenario == 3 ? 80 : 60);
  if (scenario == 3) begin
    inject(1, INJECT_HALTED, cycle + 2);
    cycles(60);
  end
  port_config[0].set_all(READY_RANDOM);
  cycles(400);
  if (scenario == 1 || scenario == 3) begin
    wait_group(0, GROUP_SAFE, 2000);
    recover(0, scenario == 1 ? 4'b0011 : 4'b0011, PROG_SELFTEST_OK);
  end
  if (scenario == 2) wait_group(0, GROUP_NONE, 20000);
  cycles(200);
endtask

// Lock decoded from the pins only, through a join, an exit and a safe state
task automatic test_sr3_lock_decode();
  form_pair(4'b1010, PROG_LOCKED);
  if (sm_view.locked !== 4'b1010) tb_error($sformatf("lock pins %b, expected 1010", sm_view.locked));
  wait_group(0, GROUP_NONE, 20000);
  cycles(4);
  if (sm_view.locked !== 4'b0000) tb_error($sformatf("lock pins %b after exit", sm_view.locked));
  wait_until_idle();
endtask

// Platform reset of an accepted core during the drain abandons the join
task automatic test_sr4_abandon();
  program_set(PROG_TEST, 0, OP_WAIT_CALL);
  program_set(PROG_TEST, 1, OP_READ, SLOW_BASE, 0, 2);
  program_set(PROG_TEST, 2, OP_JOIN);
  program_set(PROG_TEST, 3, OP_FENCE);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 5, OP_FENCE);
  port_config[0].slow_latency = 300;
  port_config[1].slow_latency = 300;
  boot(PROG_TEST, PROG_TEST, PROG_TRAFFIC, PROG_TRAFFIC);
  reg_write(REG_ELIGIBLE, 32'h3);
  set_restore(PROG_LOCKED);
  reg_write(REG_JOIN_CMD, 32'h2);
  cycles(60);
  if (model.join_state != JOIN_DRAIN) tb_error("join is not in its drain");
  plat_reset_vector[1] = program_vector(PROG_TRAFFIC);
  platform_reset(1, 5);
  cycles(20);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_JOIN_ABANDON));
  reg_expect(REG_ERR_PORT, 32'h0000_0300);
  if (sm_view.locked !== 4'b0000) tb_error("abandoned join changed a lock pin");
  wait_until_idle();
  expect_answer(0, 0, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);
endtask

// Member 0 raises a stray ARVALID, is outvoted, and members 1 and 2 exit normally
task automatic test_sr5_outvote_member0_exit();
  targets.require("triple_exit");
  program_set(PROG_TEST, 0, OP_TRAFFIC, 200, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT);
  program_set(PROG_TEST, 3, OP_FENCE);
  form_triple(4'b0111, PROG_TEST);
  cycles(80);
  inject(0, INJECT_VALID, cycle + 3);
  wait_group(0, GROUP_NONE, 20000);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  recover_isolated(4'b0001);
  wait_until_idle();
endtask

task automatic review_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_dr01_triple_exit_tail": test_dr01_triple_exit_tail();
    "top_dr02_w_before_aw": test_dr02_w_before_aw();
    "top_dr03_outvote_owner": test_dr03_outvote_owner();
    "top_dr05_cst_join": test_dr05_cst_join();
    "top_dr06_group_warm_reset": test_dr06_group_warm_reset();
    "top_dr07_barrier_reset": test_dr07_barrier_reset();
    "top_dr08_stale_payload": test_dr08_stale_payload();
    "top_dr11_second_divergence": test_dr11_second_divergence();
    "top_dr13_first_fetch": test_dr13_first_fetch();
    "top_dr14_store_after_join": test_dr14_store_after_join();
    "top_dr16_exit_latency": test_triple_join();
    "top_dr17_refused_exit": test_pair_exit_busy();
    "top_dr18_exit_tail_divergence": test_dr18_exit_tail_divergence();
    "top_dr19_voted_round_trip": test_triple_join();
    "top_sr1_stall_free_reset": test_sr1_stall(0);
    "top_sr1_stall_mismatch": test_sr1_stall(1);
    "top_sr1_stall_exit_hold": test_sr1_stall(2);
    "top_sr1_stall_voted_flush": test_sr1_stall(3);
    "top_sr3_lock_decode": test_sr3_lock_decode();
    "top_sr4_abandon": test_sr4_abandon();
    "top_sr5_outvote_member0_exit": test_sr5_outvote_member0_exit();
    default: found = 0;
  endcase
endtask
