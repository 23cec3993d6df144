// Error reaction, self-tests and observer timers

// Safe state, release, isolation and the core self-test with a wrong and a right signature
task automatic test_safe_release_selftest();
  logic [31:0] data;
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  cycles(100);
  inject(1, INJECT_STATE, cycle + 3);
  wait_group(0, GROUP_SAFE, 2000);
  reg_read_all_errors();

  // Isolation cannot be left while the group still holds the port
  reg_write(REG_ISO_RELEASE, 32'h3);
  reg_write(REG_SAFE_RELEASE, 32'h2);
  cycles(5);
  reg_expect(REG_GROUP0, 32'h0000_0236);
  reg_write(REG_SAFE_RELEASE, 32'h1);
  cycles(5);
  reg_expect(REG_ISOLATED, 32'h0000_0003, 32'h0000_000F);
  if (sm_view.locked[0] || sm_view.locked[1]) tb_error("lock pins still locked after SAFE_RELEASE");

  // Core 0 passes at once, core 1 fails first and passes on its second try
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
  reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
  plat_reset_vector[0] = program_vector(PROG_SELFTEST_OK);
  plat_reset_vector[1] = program_vector(PROG_SELFTEST_BAD);
  reg_write(REG_ISO_RELEASE, 32'h1);
  cycles(3);
  reg_write(REG_ISO_RELEASE, 32'h2);
  cycles(100);
  reg_read_all_errors();
  wait_until_idle();
  reg_expect(REG_SELFTEST_STATUS, 32'h0000_0003);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_SELFTEST));
  reg_expect(REG_ERR_FIRST, 32'h8000_010D);
  reg_read(REG_ERR_STAMP_LO, data);
  reg_expect(REG_ISOLATED, 32'h0);

  // Tested again, so eligible for the next join
  plat_reset_vector[0] = program_vector(PROG_JOINER);
  plat_reset_vector[1] = program_vector(PROG_JOINER);
  platform_reset(0, 2);
  platform_reset(1, 2);
  cycles(50);
  join_by_apb(4'b0011, 2, PROG_LOCKED_SHORT);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
endtask

// Comparator self-test of every entry on free cores
task automatic test_cst_pass();
  logic [31:0] data;
  boot(PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS);
  for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
    int unsigned waited;
    reg_write(REG_CST_CTRL, 32'h100 | entry);
    reg_expect(REG_CST_STATUS, 32'h1);
    waited = 0;
    do begin
      cycles(50);
      reg_read(REG_CST_STATUS, data);
      waited += 50;
    end while (data[0] && waited < 800);
    reg_expect(REG_CST_STATUS, 32'h2);
  end
  reg_expect(REG_ERR_STATUS, 32'h0);
endtask

// Refused starts: a running test, an invalid entry, a member, a core of the running join
task automatic test_cst_refused();
  boot(PROG_JOINER, PROG_JOINER, PROG_TRAFFIC, PROG_TRAFFIC);
  reg_write(REG_CST_CTRL, 32'h106);
  reg_expect(REG_CST_STATUS, 32'h8);
  reg_write(REG_CST_CTRL, 32'h105);
  reg_write(REG_CST_CTRL, 32'h104);
  reg_expect(REG_CST_STATUS, 32'h9);
  cycles(800);
  reg_expect(REG_CST_STATUS, 32'h2, 32'h7);

  // A join that runs holds its called cores
  reg_write(REG_ELIGIBLE, 32'h3);
  set_restore(PROG_LOCKED_SHORT);
  reg_write(REG_JOIN_CMD, 32'h2);
  reg_write(REG_CST_CTRL, 32'h100);
  reg_expect(REG_CST_STATUS, 32'h8, 32'h9);
  wait_group(0, GROUP_LOCKED);
  reg_write(REG_CST_CTRL, 32'h101);
  reg_expect(REG_CST_STATUS, 32'h8, 32'h9);
  reg_write(REG_CST_CTRL, 32'h105);
  reg_expect(REG_CST_STATUS, 32'h1);
  wait_group(0, GROUP_NONE, 20000);
  cycles(800);
endtask

// ERR_STATUS, ERR_PORT and ERR_FIRST after two errors
task automatic test_err_registers();
  logic [31:0] data;
  frame_reset();
  reg_write(REG_TIMER_BARRIER, 32'd40);
  reg_write(REG_ELIGIBLE, 32'h6);
  reg_write(REG_JOIN_CMD, 32'h2);
  cycles(80);
  reg_read_all_errors();
  reg_expect(REG_ERR_FIRST, 32'h8000_010F);
  reg_read(REG_ERR_STAMP_LO, data);
  reg_read(REG_ERR_STAMP_HI, data);

  // Clearing one port leaves the other
  reg_write(REG_ERR_PORT, 32'h0000_0200);
  cycles(3);
  reg_expect(REG_ERR_PORT, 32'h0000_0400);
  reg_write(REG_ERR_STATUS, 32'(1 << ERR_TIMER_BARRIER));

  // The record holds until re-armed
  reg_write(REG_JOIN_CMD, 32'h2);
  cycles(80);
  reg_expect(REG_ERR_FIRST, 32'h8000_010F);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_expect(REG_ERR_FIRST, 32'h0000_0000, 32'h8000_0000);
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ELIGIBLE, 32'h9);
  reg_write(REG_JOIN_CMD, 32'h2);
  cycles(80);
  reg_expect(REG_ERR_FIRST, 32'h8000_000F);
  reg_read_all_errors();
endtask

// Drain timer: a member's read outlasts the minimum drain limit
task automatic test_timer_drain();
  program_set(PROG_TEST, 0, OP_WAIT_CALL);
  program_set(PROG_TEST, 1, OP_READ, SLOW_BASE, 0, 2);
  program_set(PROG_TEST, 2, OP_JOIN);
  program_set(PROG_TEST, 3, OP_FENCE);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 5, OP_FENCE);
  port_config[2].slow_latency = 200;
  boot(PROG_TRAFFIC, PROG_TRAFFIC, PROG_TEST, PROG_TEST);
  reg_write(REG_TIMER_DRAIN, 32'd0);
  join_by_apb(4'b1100, 2, PROG_LOCKED);
  cycles(300);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_TIMER_DRAIN));
  reg_expect(REG_ERR_PORT, 32'h0000_0C00);
  wait_until_idle();
  expect_answer(2, 0, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);
  expect_answer(3, 0, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);
endtask

// Heartbeat at its minimum: no regrouping within 64 cycles
task automatic test_heartbeat();
  boot(PROG_TRAFFIC, PROG_TRAFFIC, PROG_TRAFFIC, PROG_TRAFFIC);
  reg_write(REG_HEARTBEAT, 32'd1);
  cycles(100);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_HEARTBEAT));
  reg_expect(REG_ERR_PORT, 32'h0000_0F00);
  reg_write(REG_ERR_PORT, 32'h0000_0F00);
  reg_write(REG_HEARTBEAT, 32'd0);
  cycles(200);
  reg_expect(REG_ERR_PORT, 32'h0);
  wait_until_idle();
endtask

// Group warm reset held longer than the minimum quiesce limit
task automatic test_timer_quiesce();
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  reg_write(REG_TIMER_QUIESCE, 32'd0);
  cycles(100);
  plat_reset_req[0] <= 1;
  cycles(80);
  plat_reset_req[0] <= 0;
  wait_group(0, GROUP_SAFE, 200);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_TIMER_QUIESCE), 32'(1 << ERR_TIMER_QUIESCE));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Every timer at its minimum: a normal join, traffic and exit raise nothing
task automatic wait_called_ready(core_mask_t members);
  int unsigned waited;
  waited = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    while (members[c] && !(cores[c].running && program_rom[cores[c].program_index][cores[c].pc].kind ==
                         OP_WAIT_CALL && cores[c].outstanding() == 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
  end
endtask

task automatic test_timers_minimum();
  targets.require("join_release");
  targets.require("pair_exit");
  targets.require("triple_exit");
  boot_for_join(4'b0101);
  for (int t = 0; t < NUM_TIMERS; t++) reg_write(REG_TIMER_BARRIER + 12'(4 * t), 32'd0);
  wait_called_ready(4'b0101);
  join_by_apb(4'b0101, 2, PROG_LOCKED_SHORT);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  restart_cores(PROG_JOINER, PROG_JOINER, PROG_JOINER, PROG_TRAFFIC);
  wait_called_ready(4'b0111);
  join_by_apb(4'b0111, 3, PROG_LOCKED_SHORT);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  reg_expect(REG_ERR_STATUS, 32'h0);
endtask

task automatic error_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_safe_release_selftest": test_safe_release_selftest();
    "top_cst_pass": test_cst_pass();
    "top_cst_refused": test_cst_refused();
    "top_err_registers": test_err_registers();
    "top_timer_barrier": test_pair_lone_join();
    "top_timer_drain": test_timer_drain();
    "top_heartbeat": test_heartbeat();
    "top_timer_quiesce": test_timer_quiesce();
    "top_timers_minimum": test_timers_minimum();
    default: found = 0;
  endcase
endtask
