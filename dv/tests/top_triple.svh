// Voted triples

task automatic form_triple(core_mask_t members, int unsigned restore_program);
  boot_for_join(members);
  cycles(50);
  join_by_apb(members, 3, restore_program);
  wait_group(0, GROUP_LOCKED);
endtask

// Triple from a REQUEST write, with the group's port under full backpressure for a while
task automatic test_triple_join();
  targets.require("join_release");
  targets.require("voted_latency");
  targets.require("voted_read_bypass");
  targets.require("triple_exit");
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 300, TF_MIXED | TF_DENSE);
  program_set(PROG_TEST, 2, OP_TRAFFIC, 100, TF_MIXED | TF_ERRORS);
  program_set(PROG_TEST, 3, OP_FENCE);
  program_set(PROG_TEST, 4, OP_EXIT);
  program_set(PROG_TEST, 5, OP_STATUS);
  program_set(PROG_TEST, 6, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 7, OP_FENCE);
  u_irq.set_random('1, '1, '0);
  frame_reset();
  reg_write(REG_ELIGIBLE, 32'h7);
  set_restore(PROG_TEST);
  restart_cores(PROG_REQUEST3, PROG_JOINER, PROG_JOINER, PROG_ENDLESS);
  wait_group(0, GROUP_LOCKED);
  port_config[0].set_all(READY_SLOW);
  cycles(600);
  port_config[0].set_all(READY_RANDOM);
  wait_group(0, GROUP_NONE, 40000);
  expect_answer(0, 0, TAG_STATUS, AXI_RESP_OKAY, 64'h0000_0000_0000_010C);
  expect_answer(1, 0, TAG_STATUS, AXI_RESP_OKAY, 64'h0000_0000_0000_010C);
endtask

// Triple on port 1 beside a free core 0
task automatic test_triple_port1();
  targets.require("triple_exit");
  u_irq.set_random('1, '1, '0);
  form_triple(4'b1110, PROG_LOCKED);
  reg_expect(REG_GROUP0, 32'h0000_13E1);
  wait_group(0, GROUP_NONE, 40000);
  wait_until_idle();
  reg_read_all_errors();
endtask

// One member outvoted: the group goes on as a voted pair and exits normally
task automatic test_triple_outvote(int unsigned slot);
  int unsigned culprit;
  targets.require($sformatf("triple_detect_slot%0d", slot));
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 400, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_EXIT);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 5, OP_FENCE);
  form_triple(4'b0111, PROG_TEST);
  cycles(100);
  culprit = slot;
  inject(culprit, INJECT_WFI, cycle + 3);
  cycles(40);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ISOLATED, 32'(1 << culprit), 32'h0000_000F);
  if (model.group_state[0] != GROUP_LOCKED) tb_error("degraded triple is not locked");
  wait_group(0, GROUP_NONE, 40000);
  recover_isolated(4'(1 << culprit));
  wait_until_idle();
endtask

// A triple of the given cores exits whole, then forms again and loses one member to an
// outvote before the other two exit
task automatic test_triple_members(core_mask_t members, int unsigned culprit);
  targets.require("triple_exit");
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 300, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_EXIT);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 5, OP_FENCE);
  form_triple(members, PROG_TEST);
  wait_group(0, GROUP_NONE, 40000);
  wait_until_idle();
  reg_expect(REG_ERR_STATUS, 32'h0);

  form_triple(members, PROG_TEST);
  cycles(100);
  inject(culprit, INJECT_WFI, cycle + 3);
  cycles(40);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ISOLATED, 32'(1 << culprit), 32'h0000_000F);
  if (model.group_state[0] != GROUP_LOCKED) tb_error("degraded triple is not locked");
  wait_group(0, GROUP_NONE, 40000);
  recover_isolated(4'(1 << culprit));
  wait_until_idle();
endtask

// One member hands over an EXIT read that the other two do not, and is outvoted. The other
// two exit at the end of their program.
task automatic test_triple_stray_exit(int unsigned culprit);
  bit handed;
  program_set(PROG_TEST, 0, OP_TRAFFIC, 300, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT);
  program_set(PROG_TEST, 3, OP_FENCE);
  form_triple(4'b0111, PROG_TEST);
  cycles(80);
  events_clear();
  inject(culprit, INJECT_EXIT, cycle + 3);
  cycles(40);
  handed = 0;
  foreach (core_ar_taken[culprit][i])
    if (window_offset(core_ar_taken[culprit][i].addr, WIN_OFS_EXIT)) handed = 1;
  if (!handed) tb_error("the stray EXIT read was never handed over");
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ISOLATED, 32'(1 << culprit), 32'h0000_000F);
  wait_group(0, GROUP_NONE, 40000);
  recover_isolated(4'(1 << culprit));
  wait_until_idle();
endtask

// Release of isolated cores after their group is gone
task automatic recover_isolated(core_mask_t cores);
  for (int c = 0; c < NUM_CORES; c++)
    if (cores[c]) plat_reset_vector[c] = program_vector(PROG_SELFTEST_OK);
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
  reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
  reg_write(REG_ISO_RELEASE, 32'(cores));
  cycles(200);
  reg_read_all_errors();
endtask

// Two members diverge differently in the same aligned cycle
task automatic test_triple_no_majority();
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(100);
  inject(0, INJECT_WFI, cycle + 3);
  gen_core[1].u_core.schedule(INJECT_HALTED, cycle + 4);
  wait_group(0, GROUP_SAFE, 400);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_NO_MAJORITY), 32'(1 << ERR_NO_MAJORITY));
  reg_expect(REG_ERR_PORT, 32'h0000_0700);
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

task automatic triple_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_triple_join": test_triple_join();
    "top_triple_port1": test_triple_port1();
    "top_triple_outvote_slot0": test_triple_outvote(0);
    "top_triple_outvote_slot1": test_triple_outvote(1);
    "top_triple_outvote_slot2": test_triple_outvote(2);
    "top_triple_no_majority": test_triple_no_majority();
    "top_triple_cores013": test_triple_members(4'b1011, 1);
    "top_triple_cores023": test_triple_members(4'b1101, 3);
    "top_triple_stray_exit_slot0": test_triple_stray_exit(0);
    "top_triple_stray_exit_slot1": test_triple_stray_exit(1);
    "top_triple_stray_exit_slot2": test_triple_stray_exit(2);
    default: found = 0;
  endcase
endtask
