// Locked port: buffer and merge, commits, the window, discards, irrevocable accesses,
// overflows, drain bus errors, the rollback limit, lock and unlock, pin codes and reset

// Every size, burst kind, narrow and unaligned write and sparse strobe, read back merged
task automatic test_buffer_merge();
  start_unit();
  memory.set_latency(1, 12);
  random_traffic(200, MEM_BASE, 4096, 4, 0, 0, 50);
  wait_idle();
  for (int unsigned line = 0; line < 256; line += 1 + stimulus.below(3))
    send_read(make_read(MEM_BASE + line * 16, 0, 4));
  send_read(make_read(MEM_BASE, 15, 4, AXI_BURST_INCR));
  send_read(make_read(MEM_BASE + 40'h104, 7, 2, AXI_BURST_WRAP));
  send_read(make_read(MEM_BASE + 40'h203, 3, 0, AXI_BURST_FIXED));
  wait_idle();
  commit_expect();
  for (int unsigned line = 0; line < 256; line += 2) send_read(make_read(MEM_BASE + line * 16, 0, 4));
  random_traffic(100, MEM_BASE, 4096, 4, 0, 0, 50);
  wait_idle();
  commit_expect();
  wait_idle();
endtask

// Commits of 0 to 60 lines from FIXED and from REVOCABLE, with the bound of the specification
int unsigned commit_sizes[5] = '{0, 1, 5, 17, 60};

task automatic test_commit();
  rb_status_t word;
  targets.require("commit_cycles_less_lines");
  start_unit(1, 0);
  // The interconnect of the specification's commit table: always ready, B in the next cycle
  memory.set_latency(0, 0);
  scoreboard.measure = 1;
  commit_expect();
  wait_state(RB_EPOCH_REVOCABLE, 20);
  foreach (commit_sizes[i]) begin
    // The third commit starts from FIXED, after a device write
    if (i == 2) do_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
    for (int unsigned l = 0; l < commit_sizes[i]; l++)
      send_write(make_write(MEM_BASE + 40'h1000 * i + l * 16, 0, 4, AXI_BURST_INCR, CACHE_MEMORY, 0,
                            0, 60));
    wait_idle();
    commit_expect();
    read_status(word);
    if (word.state != RB_EPOCH_REVOCABLE || !word.revocable)
      tb_error($sformatf("STATUS after a commit shows %p", word));
    if (i == 3) begin
      arm_enable(1);
      cycles(4);
    end
  end
  reg_expect(RB_REG_COMMITS, 6);
  scoreboard.measure = 0;
endtask

// STATUS and every illegal window access, in FIXED and in REVOCABLE
task automatic test_window();
  rb_status_t word;
  start_unit(1, 0);
  for (int round = 0; round < 2; round++) begin
    read_status(word);
    send_read(make_read(window_addr(12'h00C), 0, 2));
    send_read(make_read(window_addr(RB_WIN_OFS_STATUS), 1, 3));
    send_read(make_read(window_addr(RB_WIN_OFS_STATUS), 0, 4));
    send_read(make_read(window_addr(12'h010), 0, 3));
    send_read(make_read(window_addr(RB_WIN_OFS_COMMIT), 0, 3));
    send_read(make_read(window_addr(12'hFF8), 3, 3, AXI_BURST_WRAP));
    send_write(make_write(window_addr(RB_WIN_OFS_STATUS), 0, 3));
    send_write(make_write(window_addr(RB_WIN_OFS_COMMIT), 1, 3));
    send_write(make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 4));
    send_write(make_write(window_addr(12'h100), 2, 2, AXI_BURST_FIXED));
    wait_idle();
    commit_expect();
    arm_enable(1);
  end
  if (memory.ar_count != 0 || memory.aw_count != 0)
    tb_error("a window access on the locked port reached the interconnect");
  // A window at another base
  reg_write(RB_REG_WIN_BASE, 32'h0000_1234);
  cycles(2);
  read_status(word);
  commit_expect();
  send_read(make_read(40'hFF_FFFF_E008, 0, 3));
  wait_idle();
endtask

// Error events in FIXED and REVOCABLE: memory returns to the checkpoint, requests are sunk
task automatic test_discard();
  start_unit();
  random_traffic(60, MEM_BASE, 2048, 2, 0, 0, 30);
  wait_idle();
  error_event(1);
  cycles(2);
  wait_state(RB_EPOCH_DISCARD, 20);
  // Requests during the discard are answered locally
  send_write(make_write(MEM_BASE + 40'h40, 1, 4));
  send_write(make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3));
  send_read(make_read(MEM_BASE + 40'h40, 0, 4));
  send_read(make_read(window_addr(RB_WIN_OFS_STATUS), 0, 3));
  wait_idle();
  wait_state(RB_EPOCH_REVOCABLE, 100);
  reg_expect(RB_REG_ROLLBACKS, 1);
  // A second event while discarding restarts the quiet count
  random_traffic(30, MEM_BASE, 2048, 2);
  wait_idle();
  error_event(6);
  discard_round(1);
  commit_expect();
  // In FIXED, after a device write: no count
  do_write(make_write(DEVICE_BASE, 0, 2, AXI_BURST_INCR, CACHE_DEVICE));
  wait_state(RB_EPOCH_FIXED, 100);
  random_traffic(40, MEM_BASE, 2048, 2);
  wait_idle();
  discard_round(2);
  wait_state(RB_EPOCH_FIXED, 100);
  reg_expect(RB_REG_ROLLBACKS, 2);
  commit_expect();
  wait_idle();
endtask

// An event in each cycle from the COMMIT handshake to the end of its drain
task automatic test_commit_event();
  start_unit();
  for (int delay = 0; delay < model.confirm_cycles + 9; delay++) begin
    rb_write_item item;
    for (int unsigned l = 0; l < 6; l++) send_write(make_write(MEM_BASE + 40'h2000 + l * 16, 0, 4));
    wait_idle();
    cycles(2);
    item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    @(negedge clk);
    manager.write(item);
    // The COMMIT is presented in the next cycle and taken there
    error_event(1 + delay);
    wait_write(item);
    tb_info($sformatf("COMMIT taken at %0d, event planned %0d cycles later, answered %0d",
                      item.last_w_cycle, delay, item.resp));
    if (item.resp != (delay < model.confirm_cycles ? AXI_RESP_SLVERR : AXI_RESP_OKAY))
      tb_error($sformatf("COMMIT with an event %0d cycles after it answered %0d", delay, item.resp));
    wait_idle();
    cycles(30);
    wait_state(RB_EPOCH_REVOCABLE, 200);
  end
  commit_expect();
endtask

// Device and exclusive accesses in FIXED and REVOCABLE, with and without dirty lines, and
// events before and after the forced drain starts
task automatic test_irrevocable();
  rb_read_item read;
  rb_write_item write;
  start_unit(1, 0);
  // FIXED without dirty lines: each waits for its confirmation only
  do_read(make_read(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  do_write(make_write(DEVICE_BASE + 8, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  do_read(make_read(MEM_BASE + 40'h80, 0, 3, AXI_BURST_INCR, CACHE_MEMORY, 1));
  do_write(make_write(MEM_BASE + 40'h80, 0, 3, AXI_BURST_INCR, CACHE_MEMORY, 1));
  // FIXED with dirty lines: forced drain
  random_traffic(20, MEM_BASE, 1024, 2);
  wait_idle();
  do_write(make_write(DEVICE_BASE, 3, 2, AXI_BURST_INCR, CACHE_DEVICE));
  commit_expect();
  arm_enable(1);
  // REVOCABLE: forced drain, also when empty
  do_read(make_read(DEVICE_BASE, 0, 2, AXI_BURST_INCR, CACHE_DEVICE));
  commit_expect();
  random_traffic(20, MEM_BASE, 1024, 2);
  wait_idle();
  do_write(make_write(DEVICE_BASE, 1, 3, AXI_BURST_INCR, CACHE_DEVICE));
  wait_state(RB_EPOCH_FIXED, 100);
  commit_expect();
  // Event before the forced drain starts: discard, counted, the access answered SLVERR
  random_traffic(20, MEM_BASE, 1024, 2);
  wait_idle();
  write = make_write(DEVICE_BASE + 16, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  send_write(write);
  error_event(2);
  wait_write(write);
  if (write.resp != AXI_RESP_SLVERR) tb_error($sformatf("revoked device write answered %0d", write.resp));
  wait_state(RB_EPOCH_REVOCABLE, 200);
  reg_expect(RB_REG_ROLLBACKS, 1);
  // Event after the forced drain started: it finishes, then the discard, not counted
  for (int unsigned l = 0; l < 40; l++) send_write(make_write(MEM_BASE + 40'h3000 + l * 16, 0, 4));
  wait_idle();
  read = make_read(DEVICE_BASE + 32, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  send_read(read);
  while (model.pass_first_beat == NEVER || !model.pass_active) @(negedge clk);
  error_event(1);
  wait_read(read);
  wait_state(RB_EPOCH_FIXED, 300);
  reg_expect(RB_REG_ROLLBACKS, 1);
  // A device access during a commit waits for its end
  commit_expect();
  for (int unsigned l = 0; l < 20; l++) send_write(make_write(MEM_BASE + 40'h3000 + l * 16, 0, 4));
  wait_idle();
  write = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  send_write(write);
  cycles(3);
  send_read(make_read(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  wait_idle();
  commit_expect();
endtask

// A set with every way dirty overflows, alone and in the middle of a burst
task automatic test_overflow();
  logic [31:0] data;
  start_unit();
  reg_write(RB_REG_IRQ_ENABLE, 32'h1);
  for (int w = 0; w < TB_BUFFER_WAYS; w++) do_write(make_write(set_line(5, w), 0, 4));
  do_write(make_write(set_line(5, TB_BUFFER_WAYS), 0, 4));
  wait_state(RB_EPOCH_FIXED, 200);
  reg_expect(RB_REG_OVERFLOWS, 1);
  reg_expect(RB_REG_IRQ_STATUS, 1);
  reg_write(RB_REG_IRQ_STATUS, 1);
  commit_expect();
  // The fourth beat of an eight-line burst finds its set full
  for (int w = 0; w < TB_BUFFER_WAYS; w++) do_write(make_write(set_line(19, w + 1), 0, 4));
  do_write(make_write(set_line(16, 0), 7, 4));
  for (int unsigned l = 0; l < 8; l++) send_read(make_read(set_line(16 + l, 0), 0, 4));
  wait_idle();
  reg_expect(RB_REG_OVERFLOWS, 2);
  commit_expect();
  // An event while the overflowing beat waits: the beat is sunk
  for (int w = 0; w < TB_BUFFER_WAYS; w++) do_write(make_write(set_line(40, w), 0, 4));
  send_write(make_write(set_line(40, 7), 0, 4));
  error_event(3);
  wait_idle();
  wait_state(RB_EPOCH_REVOCABLE, 200);
  commit_expect();
endtask

// Drain writes answered SLVERR and DECERR: the drain goes on and the error is recorded
task automatic test_drain_slverr();
  start_unit();
  reg_write(RB_REG_IRQ_ENABLE, 32'h2);
  for (int unsigned l = 0; l < 8; l++) do_write(make_write(MEM_BASE + l * 16, 0, 4));
  memory.write_error[line_of(MEM_BASE + 48)] = AXI_RESP_SLVERR;
  commit_expect(AXI_RESP_SLVERR);
  wait_state(RB_EPOCH_FIXED, 50);
  reg_expect(RB_REG_COMMITS, 1);
  reg_expect(RB_REG_BUS_ERR_LO, MEM_BASE[31:0] + 48);
  reg_expect(RB_REG_BUS_ERR_INFO, 32'h8000_0002);
  reg_expect(RB_REG_IRQ_STATUS, 32'h2);
  // The record keeps the first error until it is re-armed
  memory.write_error[line_of(MEM_BASE + 80)] = AXI_RESP_DECERR;
  for (int unsigned l = 0; l < 8; l++) do_write(make_write(MEM_BASE + l * 16, 0, 4));
  do_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  reg_expect(RB_REG_BUS_ERR_LO, MEM_BASE[31:0] + 48);
  reg_write(RB_REG_BUS_ERR_INFO, 32'h8000_0000);
  reg_write(RB_REG_IRQ_STATUS, 32'h7);
  memory.write_error.delete();
  memory.write_error[line_of(MEM_BASE + 80)] = AXI_RESP_DECERR;
  for (int unsigned l = 0; l < 8; l++) do_write(make_write(MEM_BASE + l * 16, 0, 4));
  commit_expect(AXI_RESP_SLVERR);
  reg_expect(RB_REG_BUS_ERR_LO, MEM_BASE[31:0] + 80);
  reg_expect(RB_REG_BUS_ERR_INFO, 32'h8000_0003);
  memory.write_error.delete();
  commit_expect();
endtask

// The rollback count against ROLLBACK_LIMIT 2, 1 and 0
int unsigned limits[3] = '{2, 1, 0};

task automatic test_rollback_limit();
  start_unit();
  foreach (limits[i]) begin
    int unsigned limit;
    limit = limits[i];
    reg_write(RB_REG_ROLLBACK_LIMIT, limit);
    commit_expect();
    for (int round = 0; round < 3; round++) begin
      do_write(make_write(MEM_BASE + 16 * round, 0, 4));
      cycles(8);
      if (model.armed() != (round < limit && model.state == RB_EPOCH_REVOCABLE))
        tb_error($sformatf("after %0d rollbacks with limit %0d the model shows armed %0d", round,
                           limit, model.armed()));
      discard_round(1);
      wait_state(RB_EPOCH_REVOCABLE, 100);
    end
  end
  reg_write(RB_REG_ROLLBACK_LIMIT, 2);
  commit_expect();
endtask

// Lock with reads outstanding on the pass-through, unlock with dirty lines, relock, an unlock
// during a commit and a lock drop in the cycle of an event
task automatic test_lock_unlock();
  start_unit(0);
  memory.set_latency(5, 40);
  random_traffic(40, MEM_BASE, 4096, 4, 10, 5);
  pins.locked = 1;
  random_traffic(20, MEM_BASE, 4096, 4);
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 200);
  arm_enable(1);
  commit_expect();
  random_traffic(60, MEM_BASE, 4096, 4, 0, 0, 40);
  wait_idle();
  unlock_port();
  random_traffic(40, MEM_BASE, 4096, 4);
  wait_idle();
  lock_port();
  random_traffic(40, MEM_BASE, 4096, 4);
  wait_idle();
  // Unlock while a commit drains
  for (int unsigned l = 0; l < 30; l++) send_write(make_write(MEM_BASE + l * 16, 0, 4));
  wait_idle();
  send_write(make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3));
  cycles(4);
  unlock_port();
  lock_port();
  commit_expect();
  // Lock drop and event in one cycle
  random_traffic(30, MEM_BASE, 4096, 4);
  wait_idle();
  @(negedge clk);
  pins.locked = 0;
  error_event(1);
  cycles(2);
  wait_state(RB_EPOCH_FREE, 500);
  random_traffic(30, MEM_BASE, 4096, 4);
  wait_idle();
endtask

// Bad lock and event codes and phase faults: own errors, integrity pair and interrupt
rb_pin_fault_e pin_faults[7] = '{PIN_LOCK_CODE_00, PIN_LOCK_CODE_11, PIN_EVENT_CODE_00,
                                 PIN_EVENT_CODE_11, PIN_PHASE_STUCK, PIN_PHASE_00, PIN_PHASE_11};

task automatic test_pin_codes();
  start_unit();
  reg_write(RB_REG_IRQ_ENABLE, 32'h4);
  foreach (pin_faults[i]) begin
    rb_pin_fault_e kind;
    kind = pin_faults[i];
    do_write(make_write(MEM_BASE + 16 * i, 0, 4));
    // A bad lock code is an own error only, the others count as events too
    if (kind inside {PIN_LOCK_CODE_00, PIN_LOCK_CODE_11}) begin
      error_event(2, kind);
      cycles(20);
    end else discard_round(2, kind);
    wait_idle();
    reg_expect(RB_REG_ERR_FIRST, 32'h8000_0000, 32'h8000_0000);
    reg_write(RB_REG_ERR_STATUS, 32'hFFF);
    reg_write(RB_REG_ERR_FIRST, 32'h8000_0000);
    reg_write(RB_REG_IRQ_STATUS, 32'h7);
    cycles(4);
    wait_state(RB_EPOCH_REVOCABLE, 100);
    commit_expect();
  end
  // Two own errors in one cycle: the lower source is recorded first
  error_event(2, PIN_LOCK_CODE_11);
  discard_round(2, PIN_EVENT_CODE_00);
  reg_expect(RB_REG_ERR_FIRST, 32'h8000_0000 | RB_ERR_LOCK_CODE);
  reg_expect(RB_REG_ERR_STATUS, (1 << RB_ERR_LOCK_CODE) | (1 << RB_ERR_EVENT_CODE));
  reg_write(RB_REG_ERR_STATUS, 32'hFFF);
  reg_write(RB_REG_ERR_FIRST, 32'h8000_0000);
  cycles(20);
endtask

// Reset in the middle of locked traffic: nothing of the epoch reaches memory
task automatic test_reset_traffic();
  start_unit();
  memory.set_latency(1, 20);
  for (int round = 0; round < 3; round++) begin
    random_traffic(40, MEM_BASE, 4096, 4);
    cycles(stimulus.below(8));
    unit_reset(2 + stimulus.below(3));
    cycles(4);
    scoreboard.check_image("reset");
    wait_state(RB_EPOCH_FIXED, 50);
    arm_enable(1);
    commit_expect();
  end
  random_traffic(40, MEM_BASE, 4096, 4);
  wait_idle();
  commit_expect();
endtask

// A buffered write taken behind the hold of a forced drain of an empty buffer waits in the
// front until the drain ends, and the empty pair shows not empty meanwhile
task automatic test_empty_held();
  rb_read_item device;
  start_unit();
  for (int round = 0; round < 4; round++) begin
    device = make_read(DEVICE_BASE + 16 * round, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
    @(negedge clk);
    manager.read(device);
    // The stores follow the device read by 0 to 3 cycles
    cycles(round);
    manager.write(make_write(MEM_BASE + 40'h100 * round, 0, 4));
    manager.write(make_write(MEM_BASE + 40'h100 * round + 16, 0, 4));
    wait_read(device);
    wait_idle();
    commit_expect();
    arm_enable(1);
    wait_state(RB_EPOCH_REVOCABLE, 50);
  end
endtask

// The cycles of the specification's commit table, with the interconnect always ready and each
// B in the cycle after its beat: the COMMIT B in h+12+L, or h+10 without a line, which a
// longer detection bound delays by as many cycles
int unsigned timed_commit_lines[4] = '{0, 1, 4, 9};

task automatic test_commit_timing();
  start_unit();
  memory.set_latency(0, 0);
  foreach (timed_commit_lines[i]) begin
    rb_write_item item;
    int unsigned lines;
    int unsigned drained;
    longint unsigned h;
    longint unsigned expected;
    lines = timed_commit_lines[i];
    for (int unsigned l = 0; l < lines; l++) send_write(make_write(MEM_BASE + 40'h100 * i + l * 16, 0, 4));
    wait_idle();
    cycles(10);
    drained = scoreboard.drain_writes;
    item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    do_write(item);
    h = item.aw_cycle > item.last_w_cycle ? item.aw_cycle : item.last_w_cycle;
    expected = h + (lines == 0 ? 10 : 12 + lines) + model.confirm_cycles - RB_CONFIRM_CYCLES;
    tb_info($sformatf("COMMIT of %0d lines: handshake %0d, B %0d, %0d drain writes", lines, h,
                      item.b_cycle, scoreboard.drain_writes - drained));
    if (item.b_cycle != expected)
      tb_error($sformatf("COMMIT of %0d lines answered in h+%0d, the commit table gives h+%0d",
                         lines, item.b_cycle - h, expected - h));
    wait_state(RB_EPOCH_REVOCABLE, 50);
  end
endtask

// A bad phase code counts as one event: the next value, which differs from it, is healthy.
// The discard it causes lasts as long as the one of a plain event, seen on the arm pair once
// ERR_STATUS is cleared during the discard.
rb_pin_fault_e phase_faults[3] = '{PIN_EVENT, PIN_PHASE_11, PIN_PHASE_00};

task automatic test_phase_code();
  longint unsigned delay[3];
  start_unit();
  reg_write(RB_REG_ROLLBACK_LIMIT, 32'hF);
  foreach (phase_faults[i]) begin
    longint unsigned at;
    int unsigned ahead;
    // The faulty cycle is followed by the healthy value whose true rail equals the fault's
    // rail [1], the case a decoder comparing rail [1] with its last sample takes for stuck
    @(negedge clk);
    ahead = 1;
    if (phase_faults[i] == PIN_PHASE_11 && frame_rb_phase == 2'b01) ahead = 2;
    if (phase_faults[i] == PIN_PHASE_00 && frame_rb_phase == 2'b10) ahead = 2;
    at = cycle + ahead;
    error_event(ahead, phase_faults[i]);
    cycles(ahead + 3);
    reg_write(RB_REG_ERR_STATUS, 32'hFFF);
    while (rb_frame_arm != 2'b10 && cycle < at + 100) @(negedge clk);
    delay[i] = cycle - at;
    tb_info($sformatf("%s at %0d: armed again %0d cycles later", phase_faults[i].name(), at,
                      delay[i]));
    wait_state(RB_EPOCH_REVOCABLE, 50);
    reg_write(RB_REG_ERR_FIRST, 32'h8000_0000);
    reg_write(RB_REG_IRQ_STATUS, 32'h7);
    cycles(10);
    if (i != 0 && delay[i] != delay[0])
      tb_error($sformatf("the discard after %s ended %0d cycles after it, after a plain event %0d",
                         phase_faults[i].name(), delay[i], delay[0]));
  end
endtask

// Cells of the specification's table of epoch events that the other tests seldom reach:
// own errors in FIXED, COMMIT, FORCE and UNLOCK, overflows in FIXED and FORCE, a COMMIT met
// by FORCE and by an unlock, an irrevocable read sorted in UNLOCK and a drain bus error in
// UNLOCK
task automatic own_error_now();
  error_event(1, PIN_LOCK_CODE_00);
  cycles(8);
  reg_write(RB_REG_ERR_STATUS, 32'hFFF);
  reg_write(RB_REG_ERR_FIRST, 32'h8000_0000);
  reg_write(RB_REG_IRQ_STATUS, 32'h7);
endtask

task automatic dirty_lines(int unsigned count, axi_addr_t base);
  for (int unsigned l = 0; l < count; l++) send_write(make_write(base + l * 16, 0, 4));
  wait_idle();
endtask

task automatic test_event_table();
  rb_write_item commit_item;
  start_unit(1, 0);
  memory.set_latency(4, 8);

  // Own errors in FIXED, COMMIT and FORCE
  own_error_now();
  dirty_lines(24, MEM_BASE);
  commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  send_write(commit_item);
  wait_state(RB_EPOCH_COMMIT, 20);
  own_error_now();
  wait_write(commit_item);
  wait_state(RB_EPOCH_REVOCABLE, 50);
  arm_enable(1);
  dirty_lines(24, MEM_BASE + 40'h400);
  send_read(make_read(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  wait_state(RB_EPOCH_FORCE, 20);
  own_error_now();
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 100);

  // Overflow in FIXED
  for (int w = 0; w <= TB_BUFFER_WAYS; w++) do_write(make_write(set_line(30, w), 0, 4));
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 200);
  commit_expect();
  arm_enable(1);

  // Overflow and COMMIT met by FORCE: a device read, a store into a full set and a COMMIT
  // presented together
  for (int w = 0; w < TB_BUFFER_WAYS; w++) do_write(make_write(set_line(40, w), 0, 4));
  @(negedge clk);
  manager.read(make_read(DEVICE_BASE + 40'h10, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  manager.write(make_write(set_line(40, TB_BUFFER_WAYS), 0, 4));
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 200);
  commit_expect();
  arm_enable(1);
  // A COMMIT presented with the device read, then one presented a cycle after it
  for (int skew = 0; skew < 2; skew++) begin
    @(negedge clk);
    manager.read(make_read(DEVICE_BASE + 40'h20, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
    cycles(skew);
    commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    manager.write(commit_item);
    wait_write(commit_item);
    wait_idle();
    // The COMMIT first leaves FIXED after the read, the FORCE first leaves REVOCABLE
    while (!(model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE})) @(negedge clk);
    cycles(20);
    if (model.state != RB_EPOCH_REVOCABLE) commit_expect();
    arm_enable(1);
  end

  // A COMMIT whose beat comes in UNLOCK: the W channel stalls while the lock drops
  manager.w_gap_percent = 100;
  send_write(make_write(MEM_BASE + 40'h800, 0, 4));
  commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  send_write(commit_item);
  cycles(4);
  @(negedge clk);
  pins.locked = 0;
  wait_state(RB_EPOCH_UNLOCK, 20);
  own_error_now();
  manager.w_gap_percent = 0;
  wait_write(commit_item);
  wait_idle();
  wait_state(RB_EPOCH_FREE, 500);
  lock_port();
  arm_enable(1);
  commit_expect();

  // An irrevocable read sorted in UNLOCK, behind a passed read the interconnect holds
  memory.ar_mode = READY_STALL;
  send_read(make_read(MEM_BASE + 40'h900, 0, 4));
  send_read(make_read(DEVICE_BASE + 40'h30, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  cycles(4);
  @(negedge clk);
  pins.locked = 0;
  wait_state(RB_EPOCH_UNLOCK, 20);
  cycles(2);
  memory.ar_mode = READY_ALWAYS;
  wait_idle();
  wait_state(RB_EPOCH_FREE, 500);
  lock_port();
  arm_enable(1);
  commit_expect();

  // A drain bus error in UNLOCK
  dirty_lines(8, MEM_BASE + 40'hA00);
  memory.write_error[line_of(MEM_BASE + 40'hA30)] = AXI_RESP_SLVERR;
  unlock_port();
  memory.write_error.delete();
  wait_idle();
endtask

// An irrevocable burst whose beats were all confirmed before an event, but not yet presented
// because the interconnect holds WREADY low: the beats keep their data
task automatic test_irrevocable_late_event();
  rb_write_item device;
  start_unit(1, 0);
  memory.w_mode = READY_STALL;
  device = make_write(DEVICE_BASE + 40'h40, 7, 4, AXI_BURST_INCR, CACHE_DEVICE);
  send_write(device);
  while (device.w_sent < device.beats.size()) @(negedge clk);
  cycles(model.confirm_cycles + RB_ARM_SETTLE_CYCLES + 4);
  error_event(1);
  cycles(4);
  memory.w_mode = READY_ALWAYS;
  wait_write(device);
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 100);
endtask

// An irrevocable burst of ten beats behind a W channel the interconnect holds: eight beats
// wait in the confirmation delay line and two in the W input register. All were confirmed
// before the event, so every beat keeps its data.
task automatic test_irrevocable_waiting_beats();
  rb_write_item device;
  start_unit(1, 0);
  memory.w_mode = READY_STALL;
  device = make_write(DEVICE_BASE + 40'h100, RB_HOLD_W_DEPTH + 1, 4, AXI_BURST_INCR,
                      CACHE_DEVICE);
  send_write(device);
  while (device.w_sent < device.beats.size()) @(negedge clk);
  cycles(model.confirm_cycles + RB_ARM_SETTLE_CYCLES + 4);
  error_event(1);
  cycles(4);
  memory.w_mode = READY_ALWAYS;
  wait_write(device);
  wait_idle();
  for (int k = 0; k < device.beats.size(); k++)
    for (int b = 0; b < AXI_STRB_W; b++)
      if (device.beats[k].strb[b] &&
          memory.byte_value(beat_address(device.aw, k) + b) != device.beats[k].data[b*8+:8]) begin
        tb_error($sformatf("beat %0d of a device burst confirmed before the event did not reach memory",
                           k));
        break;
      end
  wait_state(RB_EPOCH_FIXED, 100);
endtask

// An irrevocable write presented at the manager port while earlier buffered writes still
// owe their beats, one of which then overflows: the unit must not hold the overflowing beat
// behind a drain that waits for the irrevocable write's B, whose beats wait behind it
task automatic test_irrevocable_overflow();
  rb_write_item device;
  start_unit(1, 0);
  manager.w_gap_percent = 100;
  for (int w = 0; w <= TB_BUFFER_WAYS; w++) send_write(make_write(set_line(50, w), 0, 4));
  // More beats than the W input register holds between the overflowing beat and the device's
  send_write(make_write(set_line(51, 0), 2, 4));
  device = make_write(DEVICE_BASE + 40'h80, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  send_write(device);
  cycles(model.confirm_cycles + RB_ARM_SETTLE_CYCLES + 6);
  manager.w_gap_percent = 0;
  wait_write(device, 2000);
  wait_idle(2000);
endtask

// An irrevocable read sorted in FIXED while only W beats without strobes are on their way
// waits for its confirmation alone: nothing is on its way into the buffer
task automatic test_irrevocable_empty_beats();
  rb_write_item empty;
  start_unit(1, 0);
  for (int round = 0; round < 3; round++) begin
    empty = make_write(MEM_BASE + 40'h100 * round, 7, 4, AXI_BURST_INCR, CACHE_MEMORY, 0, 0, 0);
    send_write(empty);
    cycles(1 + round);
    send_read(make_read(DEVICE_BASE + 16 * round, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
    wait_idle();
    cycles(10);
  end
endtask
