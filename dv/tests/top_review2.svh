// Cases of the second design review

// Released triple owner on a zero-latency port
//
// The owner takes its EXIT answer and hands a request to its own port in its release cycle or up
// to three cycles later, while the other two members are still in the group. Its RREADY and
// BREADY are high throughout, or high in 30 percent of the cycles so that the port's answer can
// meet a low RREADY. A beat the voted view takes from the free port, or one the free core loses,
// shows as a stray or missing response at the cores, now or in the next triple. A free port's
// write passes the firewall stage first, so its B cannot come back inside the window; the
// write runs check the request timing and that nothing is lost.
task automatic test_r1_release(core_mask_t members, bit write);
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
task automatic test_r3_timer_exit();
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

// Values held by force, kept static so that the force follows a variable that stays
obs_seq_t forced_expire;
core_mask_t forced_cores;
fw_set_t forced_set;

// Reset and release timers: the sequencer leaves either step well before the minimum limit, so
// only a stuck sequencer lets them expire. We force the observer's expiry pulse for group 0 in
// the middle of the reset step or in the first cycle of the release step instead.
task automatic test_r3_timer_group(bit release_step);
  seq_stat_t state;
  longint unsigned expiry;
  err_src_e source;
  source = release_step ? ERR_TIMER_RELEASE : ERR_TIMER_RESET;
  boot_for_join(4'b0011);
  cycles(50);
  reg_write(REG_ELIGIBLE, 32'h3);
  set_restore(PROG_LOCKED_ENDLESS);
  reg_write(REG_JOIN_CMD, 32'h2);
  wait_reset_state(0, 1'b1);
  @(negedge clk);
  if (release_step) begin
    wait_reset_state(0, 1'b0);
    @(negedge clk);
  end else begin
    cycles(6);
    @(negedge clk);
  end
  state = `PDL_NET_SEQ_STAT;
  if (state.table_q.group[0].state != (release_step ? GROUP_RELEASE : GROUP_RESET))
    tb_error($sformatf("group 0 is in state %s when its expiry is forced",
                       state.table_q.group[0].state.name()));
  expiry = cycle;
  model.internal_fault(source, 4'b0011, expiry, expiry + 5);
  forced_expire = '0;
  forced_expire.group_expire = 2'b01;
  force `PDL_NET_OBSERVER_EXPIRE = forced_expire;
  @(negedge clk);
  release `PDL_NET_OBSERVER_EXPIRE;
  wait_group(0, GROUP_SAFE, 100);
  cycles(4);
  for (int c = 0; c < 2; c++) begin
    if (frame_core_reset[c] !== 1'b1) tb_error($sformatf("core %0d not held by the safe state", c));
    model.reset_pin[c].set(1'b1);
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0300);
  reg_expect(REG_ERR_FIRST, error_record(source, 0));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Errors raised by a forced internal net
typedef enum int {
  FAULT_DELAY_PARITY,
  FAULT_RAIL,
  FAULT_BUFFER_PARITY,
  FAULT_BUFFER_INDEX,
  FAULT_FW_PARITY,
  FAULT_FW_COPY,
  FAULT_SEQ_COPY,
  FAULT_VOTER_COPY
} fault_e;

localparam int unsigned FAULT_SETTLE_CYCLES = 8;

// Hold a forced error output for two cycles
// The bound checkers state that these nets never carry an error, so they are turned off
// while the fault is forced and until its effects have left the pipelines.
task automatic force_flag(fault_e kind, core_mask_t cores);
  @(negedge clk);
  $assertoff(0, pdl_frame_tb.u_frame);
  forced_cores = cores;
  case (kind)
    FAULT_DELAY_PARITY: force `PDL_NET_DELAY_PARITY = forced_cores;
    FAULT_RAIL: force `PDL_NET_RAIL = forced_cores;
    FAULT_BUFFER_PARITY: force `PDL_NET_BUFFER_PARITY = 1'b1;
    FAULT_BUFFER_INDEX: force `PDL_NET_BUFFER_INDEX = 1'b1;
    FAULT_SEQ_COPY: force `PDL_NET_SEQ_COPY_B = `PDL_NET_SEQ_COPY_A;
    default: force `PDL_NET_VOTER_SELECT_N = `PDL_NET_VOTER_SELECT;
  endcase
  cycles(2);
  @(negedge clk);
  case (kind)
    FAULT_DELAY_PARITY: release `PDL_NET_DELAY_PARITY;
    FAULT_RAIL: release `PDL_NET_RAIL;
    FAULT_BUFFER_PARITY: release `PDL_NET_BUFFER_PARITY;
    FAULT_BUFFER_INDEX: release `PDL_NET_BUFFER_INDEX;
    FAULT_SEQ_COPY: release `PDL_NET_SEQ_COPY_B;
    default: release `PDL_NET_VOTER_SELECT_N;
  endcase
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
endtask

function automatic logic [31:0] error_record(err_src_e source, int unsigned core);
  return 32'h8000_0000 | (32'(core) << 8) | 32'(source);
endfunction

task automatic clear_errors();
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  cycles(4);
endtask

// Delay-line parity or rail error: reported only on a free core, safe state in a pair
task automatic test_r3_fault_input(fault_e kind);
  err_src_e source;
  longint unsigned now;
  source = (kind == FAULT_RAIL) ? ERR_RAIL : ERR_PAR_DELAY;
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  cycles(40);

  // Free core 3
  now = cycle + 1;
  model.internal_fault(source, 4'b1000, now, now + 5);
  force_flag(kind, 4'b1000);
  cycles(10);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0008);
  reg_expect(REG_ERR_FIRST, error_record(source, 3));
  if (model.group_state[0] != GROUP_LOCKED) tb_error("an error on a free core moved the group");
  if (frame_core_reset[3] !== 1'b0) tb_error("free core put in warm reset by a reported error");
  clear_errors();

  // Checker of the pair
  now = cycle + 1;
  model.internal_fault(source, 4'b0010, now, now + 5);
  force_flag(kind, 4'b0010);
  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0003);
  reg_expect(REG_ERR_FIRST, error_record(source, 1));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Voted buffer parity or index error: safe state, all members named
task automatic test_r3_fault_buffer(fault_e kind);
  err_src_e source;
  longint unsigned now;
  source = (kind == FAULT_BUFFER_INDEX) ? ERR_BUF_INDEX : ERR_PAR_BUFFER;
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(60);
  now = cycle + 1;
  model.internal_fault(source, 4'b0111, now, now + 5);
  force_flag(kind, '0);
  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0007);
  reg_expect(REG_ERR_FIRST, error_record(source, 0));
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Voted AR entries pushed with all-zero parity: the buffer finds them when they reach its head.
// The port's own parity check can see the same entry in that cycle, so ERR_PAR_PORT may be set
// beside ERR_PAR_BUFFER, which has the lower number and is recorded first.
task automatic test_r3_fault_buffer_push_parity();
  longint unsigned now;
  logic [31:0] data;
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(60);
  @(negedge clk);
  now = cycle;
  model.errors_loose = 1;
  model.internal_fault(ERR_PAR_BUFFER, 4'b0111, now, now + 40);
  force `PDL_NET_BUFFER_PUSH_PARITY = '0;
  cycles(6);
  @(negedge clk);
  release `PDL_NET_BUFFER_PUSH_PARITY;
  wait_group(0, GROUP_SAFE, 200);
  reg_read(REG_ERR_STATUS, data);
  if (!data[ERR_PAR_BUFFER] || (data & ~(32'(1 << ERR_PAR_BUFFER) | 32'(1 << ERR_PAR_PORT))) != 0)
    tb_error($sformatf("ERR_STATUS %h after bad parity was pushed into the AR buffer", data));
  reg_expect(REG_ERR_PORT, 32'h0000_0007);
  reg_expect(REG_ERR_FIRST, error_record(ERR_PAR_BUFFER, 0));
  model.sticky[ERR_PAR_PORT] = data[ERR_PAR_PORT];
  model.errors_loose = 0;
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Control copy disagreement in the sequencer (two pairs) or the voter (a triple): every port
// shows the error and every group enters the safe state
task automatic test_r3_fault_copy(fault_e kind);
  longint unsigned now;
  if (kind == FAULT_SEQ_COPY) begin
    boot(PROG_JOINER, PROG_JOINER, PROG_JOINER, PROG_JOINER);
    cycles(40);
    join_by_apb(4'b0011, 2, PROG_LOCKED_ENDLESS);
    wait_group(0, GROUP_LOCKED);
    join_by_apb(4'b1100, 2, PROG_LOCKED_ENDLESS);
    wait_group(1, GROUP_LOCKED);
  end else begin
    form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  end
  cycles(60);
  now = cycle + 1;
  model.internal_fault(ERR_CTRL_COPY, '1, now, now + 5);
  force_flag(kind, '0);
  wait_group(0, GROUP_SAFE, 100);
  if (kind == FAULT_SEQ_COPY) wait_group(1, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CTRL_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CTRL_COPY, 0));
  if (kind == FAULT_SEQ_COPY) begin
    recover(0, 4'b0011, PROG_SELFTEST_OK);
    recover(1, 4'b1100, PROG_SELFTEST_OK);
  end else begin
    recover(0, 4'b0111, PROG_SELFTEST_OK);
  end
  wait_until_idle();
endtask

// Free cores 2 and 3 stay quiet while a firewall fault comes and goes, write during it, and
// write again once they see msip after the fault is gone, so that no write is decided on an
// edge of the fault
task automatic fault_writer_program(int unsigned index);
  program_clear(index);
  program_set(index, 0, OP_DELAY, 100);
  program_set(index, 1, OP_TRAFFIC, 24, TF_WRITES | TF_DENSE);
  program_set(index, 2, OP_FENCE);
  program_set(index, 3, OP_WAIT_CALL);
  program_set(index, 4, OP_TRAFFIC, 24, TF_WRITES | TF_DENSE);
  program_set(index, 5, OP_FENCE);
endtask

task automatic restart_free(int unsigned program_index);
  @(negedge clk);
  plat_reset_vector[2] = program_vector(program_index);
  plat_reset_vector[3] = program_vector(program_index);
  plat_reset_req[2] <= 1;
  plat_reset_req[3] <= 1;
  cycles(3);
  plat_reset_req[2] <= 0;
  plat_reset_req[3] <= 0;
  wait_reset_state(2, 1'b0);
  wait_reset_state(3, 1'b0);
endtask

task automatic wait_writers(core_mask_t writers, int unsigned step);
  int unsigned waited;
  waited = 0;
  for (int c = 2; c < NUM_CORES; c++)
    while (writers[c] && cores[c].pc < step && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
  if (waited >= 4000) tb_error("the writing cores did not get through their first writes");
endtask

function automatic int unsigned port_writes_passed(core_mask_t writers);
  int unsigned count;
  count = 0;
  if (writers[2]) count += gen_core[2].u_memory.aw_count;
  if (writers[3]) count += gen_core[3].u_memory.aw_count;
  return count;
endfunction

task automatic wake_writers(core_mask_t writers);
  for (int c = 2; c < NUM_CORES; c++) if (writers[c]) u_irq.drive(2, c, 1, 0.2ns);
  cycles(20);
  for (int c = 2; c < NUM_CORES; c++) if (writers[c]) u_irq.drive(2, c, 0, 0.2ns);
endtask

// Firewall parity: every free port's writes refused until the next copy, the pair untouched
task automatic test_r3_fault_fw_parity();
  fw_set_t corrupted;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_STATUS);
  program_set(PROG_TEST + 1, 1, OP_TRAFFIC, 120, TF_MIXED);
  program_set(PROG_TEST + 1, 2, OP_FENCE);
  program_set(PROG_TEST + 1, 3, OP_EXIT);
  program_set(PROG_TEST + 1, 4, OP_FENCE);
  form_pair(4'b0011, PROG_TEST + 1);
  restart_free(PROG_TEST);
  model.fw_parity_fault(cycle + 30);
  cycles(29);
  @(negedge clk);
  corrupted = `PDL_NET_FW_ACTIVE;
  corrupted.region[5].limit[17] = ~corrupted.region[5].limit[17];
  model.raise(ERR_FW_PARITY, '1, cycle, cycle + 5);
  forced_set = corrupted;
  force `PDL_NET_FW_ACTIVE = forced_set;
  @(negedge clk);
  release `PDL_NET_FW_ACTIVE;
  passed_before = port_writes_passed(4'b1100);
  wait_writers(4'b1100, 3);
  if (port_writes_passed(4'b1100) != passed_before)
    tb_error("a free port passed a write while the active set had a parity error");
  reg_expect(REG_FW_STATUS, 32'h2);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_PARITY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_PARITY, 0));
  if (model.group_state[0] == GROUP_SAFE || frame_core_reset[0] !== 1'b0)
    tb_error("firewall parity error moved the group");

  // The copy at the exit's last release rewrites the parity
  reg_write(REG_FW_CTRL, 32'h1);
  wait_group(0, GROUP_NONE, 20000);
  cycles(10);
  reg_expect(REG_FW_STATUS, 32'h0);
  passed_before = port_writes_passed(4'b1100);
  wake_writers(4'b1100);
  wait_until_idle();
  if (port_writes_passed(4'b1100) == passed_before) tb_error("no write passed after the copy");
endtask

// Firewall copy: a stuck decision copy on port 2 refuses its writes and names core 2
task automatic test_r3_fault_fw_copy();
  longint unsigned from;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  boot(PROG_TRAFFIC, PROG_TRAFFIC, PROG_TEST, PROG_IDLE);
  @(negedge clk);
  from = cycle + 30;
  model.fw_copy_fault(2, from, '1);
  while (cycle < from) @(negedge clk);
  model.raise(ERR_FW_COPY, 4'b0100, from + 60, from + 200);
  force `PDL_NET_FW_DECISION(2) = 1'b0;
  passed_before = port_writes_passed(4'b0100);
  wait_writers(4'b0100, 3);
  cycles(10);
  release `PDL_NET_FW_DECISION(2);
  model.fw_copy_until = cycle;
  if (port_writes_passed(4'b0100) != passed_before)
    tb_error($sformatf("%0d writes of port 2 passed a stuck decision copy",
                       port_writes_passed(4'b0100) - passed_before));
  cycles(20);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_0004);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_COPY, 2));
  passed_before = port_writes_passed(4'b0100);
  wake_writers(4'b0100);
  wait_until_idle();
  if (port_writes_passed(4'b0100) == passed_before)
    tb_error("port 2 passes no write after the fault was removed");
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
task automatic test_r3_join_contention();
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

task automatic test_r3_bursts();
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
task automatic test_r4_degraded_second_divergence();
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

task automatic review2_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_r1_release_read_port0": test_r1_release(4'b0111, 0);
    "top_r1_release_read_port1": test_r1_release(4'b1110, 0);
    "top_r1_release_write_port0": test_r1_release(4'b0111, 1);
    "top_r1_release_write_port1": test_r1_release(4'b1110, 1);
    "top_r3_timer_exit": test_r3_timer_exit();
    "top_r3_timer_reset": test_r3_timer_group(0);
    "top_r3_timer_release": test_r3_timer_group(1);
    "top_r3_fault_delay_parity": test_r3_fault_input(FAULT_DELAY_PARITY);
    "top_r3_fault_rail": test_r3_fault_input(FAULT_RAIL);
    "top_r3_fault_buffer_parity": test_r3_fault_buffer(FAULT_BUFFER_PARITY);
    "top_r3_fault_buffer_index": test_r3_fault_buffer(FAULT_BUFFER_INDEX);
    "top_r3_fault_buffer_push_parity": test_r3_fault_buffer_push_parity();
    "top_r3_fault_fw_parity": test_r3_fault_fw_parity();
    "top_r3_fault_fw_copy": test_r3_fault_fw_copy();
    "top_r3_fault_seq_copy": test_r3_fault_copy(FAULT_SEQ_COPY);
    "top_r3_fault_voter_copy": test_r3_fault_copy(FAULT_VOTER_COPY);
    "top_r3_join_contention": test_r3_join_contention();
    "top_r3_bursts": test_r3_bursts();
    "top_r4_degraded_second_divergence": test_r4_degraded_second_divergence();
    default: found = 0;
  endcase
endtask
