// Group cases: exits, warm resets, stalled ports, releases, join contention and bursts

// Triple exit with a read and a write handed over right after EXIT, then one right before it
task automatic test_triple_exit_tail();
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
task automatic test_group_w_before_aw();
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
task automatic test_triple_outvote_owner();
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
task automatic test_cst_join();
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
task automatic test_group_warm_reset();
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
task automatic test_barrier_reset();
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
task automatic test_pair_stale_payload();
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
task automatic test_triple_second_divergence();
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
task automatic test_pair_first_fetch();
  form_pair(4'b0110, PROG_FIRST_READ);
  cycles(100);
  wait_until_idle();
endtask

// A store handed over after the JOIN read completes before the group forms
task automatic test_store_after_join();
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
task automatic test_pair_exit_tail_divergence();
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
task automatic test_stall(int unsigned scenario);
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
task automatic test_lock_decode();
  form_pair(4'b1010, PROG_LOCKED);
  if (sm_view.locked !== 4'b1010) tb_error($sformatf("lock pins %b, expected 1010", sm_view.locked));
  wait_group(0, GROUP_NONE, 20000);
  cycles(4);
  if (sm_view.locked !== 4'b0000) tb_error($sformatf("lock pins %b after exit", sm_view.locked));
  wait_until_idle();
endtask

// Platform reset of an accepted core during the drain abandons the join
task automatic test_join_abandon();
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
task automatic test_triple_outvote_member0_exit();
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

// Released triple owner on a zero-latency port
//
// The owner takes its EXIT answer and hands a request to its own port in its release cycle or up
// to three cycles later, while the other two members are still in the group. Its RREADY and
// BREADY are high throughout, or high in 30 percent of the cycles so that the port's answer can
// meet a low RREADY. A beat the voted view takes from the free port, or one the free core loses,
// shows as a stray or missing response at the cores, now or in the next triple. A free port's
// write passes the firewall stage first, so its B cannot come back inside the window; the
// write runs check the request timing and that nothing is lost.
task automatic test_owner_release(core_mask_t members, bit write);
  int unsigned owner;
  int unsigned hits[2];
  int unsigned held_hits;
  owner = members[0] ? 0 : 1;
  hits = '{0, 0};
  held_hits = 0;
  for (int run = 0; run < 4; run++) begin
    int unsigned variant;
    int unsigned ready;
    variant = run % 2;
    ready = (run < 2) ? 100 : 30;
    for (int offset = 0; offset < 4; offset++) begin
      int unsigned step;
      longint unsigned released;
      axi_id_t id;
      bit hit;
      id = variant ? 14 : 13;
      program_clear(PROG_TEST);
      program_set(PROG_TEST, 0, OP_TRAFFIC, 30, TF_MIXED);
      program_set(PROG_TEST, 1, OP_FENCE);
      program_set(PROG_TEST, 2, OP_SET, SET_RREADY, ready);
      program_set(PROG_TEST, 3, OP_SET, SET_BREADY, ready);
      program_set(PROG_TEST, 4, OP_EXIT, 0, 4);
      step = 5;
      if (offset > 0) program_set(PROG_TEST, step++, OP_DELAY, offset - 1);
      case ({write, variant[0]})
        2'b00: program_set(PROG_TEST, step++, OP_READ, DATA_BASE + 40'h4000, 1, id);
        2'b01: program_set(PROG_TEST, step++, OP_STATUS, 0, 0, id);
        2'b10: program_set(PROG_TEST, step++, OP_WRITE, DATA_BASE + 40'h4000, 1, id, WO_TOGETHER);
        default: program_set(PROG_TEST, step++, OP_SELFTEST, SIGNATURE, 0, id, WO_TOGETHER);
      endcase
      program_set(PROG_TEST, step, OP_FENCE);

      // Without a frame reset between runs, so a beat left in a voted buffer meets the next triple
      if (run == 0 && offset == 0) form_triple(members, PROG_TEST);
      else rejoin(members, 3, PROG_TEST);
      port_config[owner].min_latency = 0;
      port_config[owner].max_latency = 0;
      port_config[owner].set_all(READY_ALWAYS);
      events_clear();
      wait_group(0, GROUP_NONE, 20000);
      wait_until_idle();

      // The request must have left in the release window, and its answer come back in it
      released = exit_release_cycle(owner);
      if (released == 0) begin
        tb_error($sformatf("core %0d took no EXIT SUCCESS answer", owner));
        continue;
      end
      hit = 0;
      if (!write) begin
        foreach (core_ar_taken[owner][i])
          if (core_ar_taken[owner][i].id == id && core_ar_taken[owner][i].at != released + offset)
            tb_error($sformatf("offset %0d: read handed over in cycle %0d, release in %0d", offset,
                               core_ar_taken[owner][i].at, released));
        if (variant == 0) begin
          foreach (port_r_taken[owner][i])
            if (port_r_taken[owner][i].id == id && port_r_taken[owner][i].at >= released &&
                port_r_taken[owner][i].at <= released + 2)
              hit = 1;
          foreach (port_r_held[owner][i])
            if (port_r_held[owner][i].id == id && port_r_held[owner][i].at >= released &&
                port_r_held[owner][i].at <= released + 2)
              held_hits++;
        end else begin
          foreach (core_r_taken[owner][i])
            if (core_r_taken[owner][i].id == id && core_r_taken[owner][i].at >= released &&
                core_r_taken[owner][i].at <= released + 2)
              hit = 1;
        end
      end else begin
        foreach (core_aw_shown[owner][i])
          if (core_aw_shown[owner][i].id == id) begin
            if (core_aw_shown[owner][i].at != released + offset)
              tb_error($sformatf("offset %0d: write presented in cycle %0d, release in %0d", offset,
                                 core_aw_shown[owner][i].at, released));
            else if (offset <= 2) hit = 1;
          end
      end
      tb_info($sformatf("owner %0d variant %0d ready %0d offset %0d: release %0d, hit %0d", owner,
                        variant, ready, offset, released, hit));
      if (hit) hits[variant]++;
    end
  end
  rejoin(members, 3, PROG_LOCKED);
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  for (int variant = 0; variant < 2; variant++)
    if (hits[variant] == 0)
      tb_error($sformatf("variant %0d: no answer or request fell in the two cycles after the release",
                         variant));
  if (!write && held_hits == 0)
    tb_error("no read data met a low RREADY in the two cycles after the release");
endtask

// A new group of the same cores, formed from running cores without a frame reset
task automatic rejoin(core_mask_t members, int unsigned size, int unsigned restore_program);
  for (int c = 0; c < NUM_CORES; c++)
    if (members[c]) begin
      plat_reset_vector[c] = program_vector(PROG_JOINER);
      platform_reset(c, 2);
    end
  cycles(60);
  join_by_apb(members, size, restore_program);
  wait_group(0, GROUP_LOCKED);
endtask

// Exit timer: a slow read ahead of the EXIT reads holds the answer past the limit
task automatic test_timer_exit();
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 30, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_READ, SLOW_BASE, 0, 3);
  program_set(PROG_TEST, 4, OP_EXIT);
  program_set(PROG_TEST, 5, OP_FENCE);
  port_config[0].slow_latency = 300;
  form_pair(4'b0101, PROG_TEST);
  events_clear();
  reg_write(REG_TIMER_EXIT, 32'd0);
  wait_group(0, GROUP_SAFE, 2000);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_TIMER_EXIT));
  reg_expect(REG_ERR_PORT, 32'h0000_0500);
  reg_expect(REG_ERR_FIRST, 32'h8000_0000 | 32'(ERR_TIMER_EXIT));
  for (int c = 0; c <= 2; c += 2) begin
    bit arrived;
    arrived = 0;
    foreach (core_ar_taken[c][i]) if (window_offset(core_ar_taken[c][i].addr, WIN_OFS_EXIT)) arrived = 1;
    if (!arrived) tb_error($sformatf("core %0d never handed over its EXIT read", c));
    foreach (cores[c].answers[i])
      if (cores[c].answers[i].tag == TAG_EXIT) tb_error($sformatf("core %0d got an EXIT answer", c));
  end
  recover(0, 4'b0101, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Contention of join requests
//
// A run boots the cores, hands over an APB JOIN_CMD of size 2 and a trigger edge (size 3) at
// the given cycles after the cores leave warm reset, and lets core 0 (and core 1) write
// REQUEST of size 2 at once. A negative cycle leaves that source out.
task automatic contention_run(int apb_at, int trigger_at, int requesters, output logic [1:0] resp[2],
                              output logic [31:0] status);
  longint unsigned base;
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_REQUEST, 2, 0, 4, WO_TOGETHER);
  for (int c = 0; c < NUM_CORES; c++)
    plat_reset_vector[c] = program_vector(c < requesters ? PROG_TEST : PROG_IDLE);
  frame_reset();
  reg_write(REG_JOIN_CFG, 32'h13);
  wait_cores_running();
  base = cycle;
  fork
    if (apb_at >= 0) begin
      while (cycle < base + apb_at) @(negedge clk);
      reg_write(REG_JOIN_CMD, 32'h2);
    end
    if (trigger_at >= 0) begin
      while (cycle < base + trigger_at) @(negedge clk);
      u_irq.pulse_trigger(4, 0.3ns);
    end
  join
  cycles(30);
  reg_read(REG_JOIN_STATUS, status);
  for (int c = 0; c < 2; c++) begin
    resp[c] = 2'bxx;
    foreach (cores[c].answers[i]) if (cores[c].answers[i].tag == TAG_REQUEST) resp[c] = cores[c].answers[i].resp;
  end
  tb_info($sformatf("contention apb %0d trigger %0d requesters %0d: resp %0d %0d, status %h",
                    apb_at, trigger_at, requesters, resp[0], resp[1], status));
endtask

// A sweep moves one source a cycle at a time across another. The runs are identical but for
// that offset, so the last run the earlier source wins next to the first it loses is exactly
// the run in which both met in one cycle.
task automatic test_join_contention();
  logic [1:0] resp[2];
  logic [31:0] status;
  bit won[$];
  int same_apb_request;
  int same_trigger_request;
  int same_apb_trigger;

  // APB against REQUEST: APB wins in the same cycle
  same_apb_request = -1;
  for (int d = 0; d < 16; d++) begin
    contention_run(d, -1, 1, resp, status);
    won.push_back(resp[0] == AXI_RESP_SLVERR);
    if (!(resp[0] inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})) tb_error("REQUEST write not answered");
    if (d > 0 && won[d-1] && !won[d]) same_apb_request = d - 1;
    if (d > 0 && !won[d-1] && won[d]) tb_error("APB won again after losing to a later position");
  end
  if (same_apb_request < 0) tb_error("APB and REQUEST never met in one cycle");
  else begin
    contention_run(same_apb_request, -1, 1, resp, status);
    if (resp[0] != AXI_RESP_SLVERR) tb_error("REQUEST opened over a JOIN_CMD of the same cycle");
    if (status[25:24] != 2'b10 || status[17:16] != 2'd2)
      tb_error($sformatf("JOIN_STATUS %h after APB took the cycle", status));
  end

  // REQUEST against the trigger: REQUEST wins in the same cycle
  won.delete();
  same_trigger_request = -1;
  for (int d = 0; d < 16; d++) begin
    contention_run(-1, d, 1, resp, status);
    won.push_back(resp[0] == AXI_RESP_SLVERR);
    if (d > 0 && won[d-1] && !won[d] && same_trigger_request < 0) same_trigger_request = d;
    if (d > 0 && !won[d-1] && won[d]) tb_error("trigger won again after losing to a later position");
  end
  if (same_trigger_request < 0) tb_error("trigger and REQUEST never met in one cycle");
  else begin
    contention_run(-1, same_trigger_request, 1, resp, status);
    if (resp[0] != AXI_RESP_OKAY) tb_error("trigger opened over a REQUEST of the same cycle");
    if (status[24] != 1'b1 || status[17:16] != 2'd2)
      tb_error($sformatf("JOIN_STATUS %h after REQUEST took the cycle", status));
  end

  // APB against the trigger: APB wins in the same cycle, told apart by the size
  won.delete();
  same_apb_trigger = -1;
  for (int d = 0; d < 16; d++) begin
    contention_run(8, d, 0, resp, status);
    won.push_back(status[17:16] == 2'd3);
    if (d > 0 && won[d-1] && !won[d] && same_apb_trigger < 0) same_apb_trigger = d;
  end
  if (same_apb_trigger < 0) tb_error("APB and trigger never met in one cycle");
  else begin
    contention_run(8, same_apb_trigger, 0, resp, status);
    if (status[17:16] != 2'd2 || status[24] != 1'b1)
      tb_error($sformatf("JOIN_STATUS %h after APB and trigger met", status));
  end

  // Two REQUEST writes: port order
  events_clear();
  contention_run(-1, -1, 2, resp, status);
  if (core_aw_taken[0].size() == 0 || core_aw_taken[1].size() == 0 ||
      core_aw_taken[0][0].at != core_aw_taken[1][0].at)
    tb_error("the two REQUEST writes were not handed over in one cycle");
  if (resp[0] != AXI_RESP_OKAY || resp[1] != AXI_RESP_SLVERR)
    tb_error($sformatf("REQUEST answers %0d and %0d, expected port 0 to open", resp[0], resp[1]));

  // All of them in one cycle: APB opens
  if (same_apb_request >= 0 && same_trigger_request >= 0) begin
    contention_run(same_apb_request, same_trigger_request, 2, resp, status);
    if (resp[0] != AXI_RESP_SLVERR || resp[1] != AXI_RESP_SLVERR || status[17:16] != 2'd2 ||
        status[24] != 1'b1)
      tb_error($sformatf("all sources in one cycle: REQUEST %0d %0d, JOIN_STATUS %h", resp[0],
                         resp[1], status));
  end
endtask

// FIXED and WRAP bursts through a free port, a pair leader's port and a voted port
task automatic burst_program(int unsigned index, bit exit);
  program_clear(index);
  program_set(index, 0, OP_SET, SET_BURST, AXI_BURST_FIXED);
  program_set(index, 1, OP_READ, DATA_BASE + 40'h100, 3, 3);
  program_set(index, 2, OP_WRITE, DATA_BASE + 40'h200, 3, 4, WO_AW_FIRST);
  program_set(index, 3, OP_SET, SET_BURST, AXI_BURST_WRAP);
  program_set(index, 4, OP_READ, DATA_BASE + 40'h330, 3, 5);
  program_set(index, 5, OP_WRITE, DATA_BASE + 40'h470, 7, 6, WO_W_FIRST);
  program_set(index, 6, OP_TRAFFIC, 60, TF_MIXED);
  program_set(index, 7, OP_SET, SET_BURST, AXI_BURST_FIXED);
  program_set(index, 8, OP_TRAFFIC, 60, TF_MIXED);
  program_set(index, 9, OP_SET, SET_BURST, AXI_BURST_INCR);
  program_set(index, 10, OP_FENCE);
  if (exit) begin
    program_set(index, 11, OP_EXIT);
    program_set(index, 12, OP_FENCE);
  end
endtask

task automatic expect_bursts(int unsigned port, string where);
  if (port_bursts[port][AXI_BURST_FIXED] < 2 || port_bursts[port][AXI_BURST_WRAP] < 2)
    tb_error($sformatf("%s: port %0d carried %0d FIXED and %0d WRAP bursts", where, port,
                       port_bursts[port][AXI_BURST_FIXED], port_bursts[port][AXI_BURST_WRAP]));
endtask

task automatic test_bursts();
  burst_program(PROG_TEST, 0);
  burst_program(PROG_TEST + 1, 1);
  boot(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  events_clear();
  wait_until_idle();
  for (int p = 0; p < NUM_CORES; p++) expect_bursts(p, "free");

  form_pair(4'b0110, PROG_TEST + 1);
  events_clear();
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  expect_bursts(1, "pair leader");

  form_triple(4'b1110, PROG_TEST + 1);
  events_clear();
  wait_group(0, GROUP_NONE, 20000);
  wait_until_idle();
  expect_bursts(1, "triple");
endtask

// A second member diverges within the detection window of the first in a triple already
// degraded to two voting members
task automatic test_triple_degraded_second_divergence();
  longint unsigned first;
  longint unsigned second;
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(100);
  inject(1, INJECT_WFI, cycle + 3);
  cycles(40);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  if (!model.group_degraded[0] || model.group_state[0] != GROUP_LOCKED)
    tb_error("the triple did not go on degraded");
  events_clear();
  inject(2, INJECT_WFI, cycle + 6);
  gen_core[0].u_core.schedule(INJECT_HALTED, cycle + 5);
  wait_group(0, GROUP_SAFE, 400);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE) | 32'(1 << ERR_NO_MAJORITY));
  check_second_divergence(0, 2);
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Both departures seen at the pins, the second before the first can show (t+5, in slot-0 time)
function automatic void check_second_divergence(int unsigned core_a, int unsigned core_b);
  longint signed a;
  longint signed b;
  if (flag_rose[core_a].size() == 0 || flag_rose[core_b].size() == 0) begin
    tb_error($sformatf("divergence of core %0d or %0d not seen at the pins", core_a, core_b));
    return;
  end
  a = longint'(flag_rose[core_a][0]) - longint'(core_a);
  b = longint'(flag_rose[core_b][0]) - longint'(core_b);
  if (a - b > 4 || b - a > 4)
    tb_error($sformatf("second divergence %0d cycles after the first, outside the window",
                       (a > b) ? a - b : b - a));
endfunction

task automatic group_case_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_triple_exit_tail": test_triple_exit_tail();
    "top_group_w_before_aw": test_group_w_before_aw();
    "top_triple_outvote_owner": test_triple_outvote_owner();
    "top_cst_join": test_cst_join();
    "top_group_warm_reset": test_group_warm_reset();
    "top_barrier_reset": test_barrier_reset();
    "top_pair_stale_payload": test_pair_stale_payload();
    "top_triple_second_divergence": test_triple_second_divergence();
    "top_pair_first_fetch": test_pair_first_fetch();
    "top_store_after_join": test_store_after_join();
    "top_pair_exit_tail_divergence": test_pair_exit_tail_divergence();
    "top_stall_free_reset": test_stall(0);
    "top_stall_mismatch": test_stall(1);
    "top_stall_exit_hold": test_stall(2);
    "top_stall_voted_flush": test_stall(3);
    "top_lock_decode": test_lock_decode();
    "top_join_abandon": test_join_abandon();
    "top_triple_outvote_member0_exit": test_triple_outvote_member0_exit();
    "top_owner_release_read_port0": test_owner_release(4'b0111, 0);
    "top_owner_release_read_port1": test_owner_release(4'b1110, 0);
    "top_owner_release_write_port0": test_owner_release(4'b0111, 1);
    "top_owner_release_write_port1": test_owner_release(4'b1110, 1);
    "top_timer_exit": test_timer_exit();
    "top_join_contention": test_join_contention();
    "top_bursts": test_bursts();
    "top_triple_degraded_second_divergence": test_triple_degraded_second_divergence();
    default: found = 0;
  endcase
endtask
