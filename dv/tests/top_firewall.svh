// Firewall decisions, shadow and active sets

task automatic set_region(int unsigned n, axi_addr_t base, axi_addr_t limit, bit enable);
  reg_write(region_reg(n, 0), {4'h0, base[39:12]});
  reg_write(region_reg(n, 1), {4'h0, limit[39:12]});
  reg_write(region_reg(n, 2), 32'(enable));
endtask

task automatic commit_regions();
  reg_write(REG_FW_CTRL, 1);
  cycles(3);
endtask

// Free cores are refused, reads and other addresses pass, a locked pair bypasses
task automatic test_fw_refuse();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 200, TF_MIXED | TF_SAFETY | TF_WFIRST);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST + 1, 0, OP_STATUS);
  program_set(PROG_TEST + 1, 1, OP_TRAFFIC, 200, TF_MIXED | TF_SAFETY);
  program_set(PROG_TEST + 1, 2, OP_FENCE);
  program_set(PROG_TEST + 1, 3, OP_EXIT);
  program_set(PROG_TEST + 1, 4, OP_TRAFFIC, 60, TF_MIXED | TF_SAFETY);
  program_set(PROG_TEST + 1, 5, OP_FENCE);
  frame_reset();
  set_region(0, SAFETY_BASE, SAFETY_BASE + 40'h3FFF, 1);
  set_region(5, SAFETY_BASE + 40'h1_0000, SAFETY_BASE + 40'h1_0FFF, 1);
  set_region(9, SAFETY_BASE + 40'h2_0000, SAFETY_BASE + 40'h1_0000, 1);
  commit_regions();
  restart_cores(PROG_JOINER, PROG_JOINER, PROG_TEST, PROG_TEST);
  cycles(60);
  join_by_apb(4'b0011, 2, PROG_TEST + 1);
  wait_group(0, GROUP_LOCKED);
  wait_group(0, GROUP_NONE, 40000);
  wait_until_idle();
endtask

// Shadow writes change nothing until PENDING, and PENDING waits for a boundary while a group
// exists; region writes while PENDING is set are refused
task automatic test_fw_pending();
  axi_addr_t old_base;
  axi_addr_t new_base;
  old_base = SAFETY_BASE;
  new_base = SAFETY_BASE + 40'h8000;
  program_set(PROG_TEST, 0, OP_WRITE, old_base, 0, 1);
  program_set(PROG_TEST, 1, OP_WRITE, new_base, 0, 2);
  program_set(PROG_TEST, 2, OP_READ, old_base, 0, 3);
  program_set(PROG_TEST, 3, OP_DELAY, 40);
  program_set(PROG_TEST, 4, OP_GOTO, 0);
  frame_reset();
  set_region(2, old_base, old_base + 40'hFFF, 1);
  commit_regions();
  restart_cores(PROG_JOINER, PROG_JOINER, PROG_TEST, PROG_TEST);
  cycles(100);

  // Half-written region: base moved, limit not yet
  reg_write(region_reg(2, 0), {4'h0, new_base[39:12]});
  cycles(200);
  join_by_apb(4'b0011, 2, PROG_LOCKED_SHORT);
  wait_group(0, GROUP_LOCKED);
  reg_write(region_reg(2, 1), {4'h0, new_base[39:12]} + 32'h1);
  reg_write(REG_FW_CTRL, 1);
  reg_expect(REG_FW_STATUS, 32'h1);
  reg_write(region_reg(2, 2), 32'h0);
  reg_write(region_reg(3, 0), 32'h1234);
  cycles(100);
  wait_group(0, GROUP_NONE, 20000);
  cycles(10);
  reg_expect(REG_FW_STATUS, 32'h0);
  cycles(200);

  // Without a group the copy is immediate
  reg_write(region_reg(2, 0), {4'h0, old_base[39:12]});
  reg_write(REG_FW_CTRL, 1);
  cycles(200);
endtask

// A core released from a pair writes a safety region at once: refused on its own port. The
// checker's write is presented in its release cycle, which is the cycle the group dissolves.
task automatic test_fw_dissolve_write();
  bit hit;
  program_set(PROG_TEST, 0, OP_TRAFFIC, 60, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_EXIT, 0, 4);
  program_set(PROG_TEST, 3, OP_WRITE, SAFETY_BASE + 40'h40, 0, 7);
  program_set(PROG_TEST, 4, OP_WRITE, SAFETY_BASE + 40'h80, 1, 7, WO_W_FIRST);
  program_set(PROG_TEST, 5, OP_FENCE);
  boot_for_join(4'b0101);
  set_region(1, SAFETY_BASE, SAFETY_BASE + 40'hFFF, 1);
  commit_regions();
  join_by_apb(4'b0101, 2, PROG_TEST);
  wait_group(0, GROUP_LOCKED);
  events_clear();
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  hit = 0;
  foreach (core_aw_shown[2][i])
    if (core_aw_shown[2][i].addr == SAFETY_BASE + 40'h40 && core_aw_shown[2][i].at == exit_release_cycle(2))
      hit = 1;
  if (!hit) tb_error("the safety-region AW was not presented in the cycle the group dissolved");
endtask

// Safety-region AW taken in the cycle the pair dissolves
//
// Each round delays the members' safety write by 0 to 3 cycles after the EXIT answer and
// runs the ports' AWREADY always high or at random. The leader is free before the checker's
// release dissolves the group, so in some rounds the leader's AW is taken in that cycle.
task automatic test_fw_dissolve_write_sweep();
  int unsigned hits;
  hits = 0;
  for (int round = 0; round < 8; round++) begin
    int unsigned delay;
    longint unsigned dissolved;
    delay = round % 4;
    program_set(PROG_TEST, 0, OP_TRAFFIC, 40, TF_MIXED);
    program_set(PROG_TEST, 1, OP_FENCE);
    program_set(PROG_TEST, 2, OP_EXIT, 0, 4);
    program_set(PROG_TEST, 3, OP_DELAY, delay);
    program_set(PROG_TEST, 4, OP_WRITE, SAFETY_BASE + 40'h40, 0, 7);
    program_set(PROG_TEST, 5, OP_FENCE);
    boot_for_join(4'b0101);
    for (int p = 0; p < NUM_CORES; p++)
      port_config[p].aw_mode = (round < 4) ? READY_ALWAYS : READY_RANDOM;
    set_region(1, SAFETY_BASE, SAFETY_BASE + 40'hFFF, 1);
    commit_regions();
    join_by_apb(4'b0101, 2, PROG_TEST);
    wait_group(0, GROUP_LOCKED);
    events_clear();
    wait_group(0, GROUP_NONE, 20000);
    wait_until_idle();
    dissolved = exit_release_cycle(2);
    for (int c = 0; c <= 2; c += 2)
      foreach (core_aw_taken[c][i])
        if (core_aw_taken[c][i].addr == SAFETY_BASE + 40'h40 && core_aw_taken[c][i].at == dissolved) begin
          $display("INFO: round %0d, core %0d: safety-region AW taken in the cycle the group dissolved",
                   round, c);
          hits++;
        end
    for (int p = 0; p < NUM_CORES; p++) port_config[p].aw_mode = READY_RANDOM;
  end
  if (hits == 0) tb_error("no safety-region AW was taken in the cycle the group dissolved");
endtask

// Same-ID writes, refused then allowed, keep their B order
task automatic test_fw_same_id();
  program_set(PROG_TEST, 0, OP_WRITE, SAFETY_BASE, 3, 5);
  program_set(PROG_TEST, 1, OP_WRITE, DATA_BASE, 0, 5);
  program_set(PROG_TEST, 2, OP_WRITE, SAFETY_BASE + 40'h100, 0, 5, WO_W_FIRST);
  program_set(PROG_TEST, 3, OP_WRITE, DATA_BASE + 40'h100, 2, 5, WO_W_FIRST);
  program_set(PROG_TEST, 4, OP_FENCE);
  program_set(PROG_TEST, 5, OP_DELAY, 10);
  program_set(PROG_TEST, 6, OP_GOTO, 0);
  frame_reset();
  set_region(0, SAFETY_BASE, SAFETY_BASE + 40'hFFF, 1);
  commit_regions();
  restart_cores(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  cycles(2000);
endtask

// A window inside an enabled region is still answered locally
task automatic test_fw_window_in_region();
  program_set(PROG_TEST, 0, OP_SELFTEST, SIGNATURE, 0, 3);
  program_set(PROG_TEST, 1, OP_REQUEST, 1, 0, 4);
  program_set(PROG_TEST, 2, OP_STATUS, 0, 0, 5);
  program_set(PROG_TEST, 3, OP_FENCE);
  frame_reset();
  set_region(4, {WIN_BASE_RESET, 12'h0}, {WIN_BASE_RESET, 12'h0}, 1);
  commit_regions();
  restart_cores(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  wait_until_idle();
  for (int c = 0; c < NUM_CORES; c++) begin
    expect_answer(c, 0, TAG_SELFTEST, AXI_RESP_OKAY, 0, 0);
    expect_answer(c, 1, TAG_REQUEST, AXI_RESP_SLVERR, 0, 0);
  end
endtask

task automatic firewall_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_fw_refuse": test_fw_refuse();
    "top_fw_pending": test_fw_pending();
    "top_fw_dissolve_write": test_fw_dissolve_write();
    "top_fw_dissolve_write_sweep": test_fw_dissolve_write_sweep();
    "top_fw_same_id": test_fw_same_id();
    "top_fw_window_in_region": test_fw_window_in_region();
    default: found = 0;
  endcase
endtask
