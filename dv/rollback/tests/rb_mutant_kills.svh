// Directed tests written for planted faults that the other tests missed: stores in flight at
// an error event, and error events while a drain runs or the port unlocks

task automatic run_mutant_kill_test(string name);
  case (name)
    "unit_rb_store_at_event": test_store_at_event();
    "unit_rb_event_in_drain": test_event_in_drain();
    "unit_rb_event_in_unlock": test_event_in_unlock();
    "unit_rb_unlock_trickle": test_unlock_trickle();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask

// Buffered stores stream when the event comes, one delay per round, with full strobes and with
// a last beat without strobes. Every store of the revoked epoch is dropped, the buffer is
// empty after the discard and the next commit drains nothing of it.
task automatic test_store_at_event();
  start_unit();
  for (int unsigned round = 0; round < 32; round++) begin
    int unsigned delay;
    delay = round % 16;
    for (int unsigned l = 0; l < 30; l++) begin
      rb_write_item item;
      if (round < 16) begin
        item = make_write(MEM_BASE + 40'h4000 + delay * 40'h100 + (l % 6) * 16, 0, 4);
      end else begin
        item = make_write(MEM_BASE + 40'h4000 + delay * 40'h100 + (l % 6) * 32, 1, 4);
        item.beats[1].strb = '0;
      end
      send_write(item);
    end
    discard_round(1 + delay);
    wait_idle();
    wait_state(RB_EPOCH_REVOCABLE, 200);
    cycles(4);
    commit_expect();
  end
endtask

// Error events after the drain of a commit or of a forced drain has started: the drain
// finishes, then the buffer is discarded and requests are sunk until the group is quiet
task automatic test_event_in_drain();
  rb_write_item item;
  start_unit();
  // A commit of lines, an empty commit and a commit from FIXED, each with an event after its
  // drain started and a request right after its answer
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned delay = model.confirm_cycles; delay < model.confirm_cycles + 6; delay++) begin
      if (round == 2) do_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
      if (round != 1)
        for (int unsigned l = 0; l < 4; l++) send_write(make_write(MEM_BASE + 40'h2000 + l * 16, 0, 4));
      wait_idle();
      cycles(2);
      item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
      @(negedge clk);
      manager.write(item);
      error_event(1 + delay);
      wait_write(item);
      send_write(make_write(MEM_BASE + 40'h2400, 0, 4));
      send_read(make_read(MEM_BASE + 40'h2400, 0, 4));
      wait_idle();
      wait_state(RB_EPOCH_REVOCABLE, 200);
      cycles(4);
      if (round == 2) begin
        commit_expect();
        arm_enable(1);
      end
    end
  end
  // Two events in one commit's drain
  for (int unsigned l = 0; l < 8; l++) send_write(make_write(MEM_BASE + 40'h2800 + l * 16, 0, 4));
  wait_idle();
  item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  @(negedge clk);
  manager.write(item);
  error_event(model.confirm_cycles + 3);
  error_event(model.confirm_cycles + 6);
  wait_write(item);
  wait_idle();
  wait_state(RB_EPOCH_REVOCABLE, 200);
  reg_expect(RB_REG_ROLLBACKS, model.rollbacks);
  commit_expect();
  // An overflow's forced drain with an event once its first beat showed
  for (int w = 0; w < TB_BUFFER_WAYS; w++) do_write(make_write(set_line(9, w), 0, 4));
  send_write(make_write(set_line(9, TB_BUFFER_WAYS), 0, 4));
  while (model.pass_first_beat == NEVER || !model.pass_active) @(negedge clk);
  error_event(1);
  send_read(make_read(set_line(9, 0), 0, 4));
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 300);
  commit_expect();
endtask

// Error events around an unlock: during a commit's drain or a forced drain that the unlock
// waits for, and in each cycle around the start of the unlock's own pass, with reads of the
// drained lines still outstanding
task automatic test_event_in_unlock();
  rb_write_item item;
  start_unit();
  for (int unsigned delay = 0; delay < 24; delay++) begin
    // A commit draining when the lock drops, and an event after its drain started
    for (int unsigned l = 0; l < 12; l++) send_write(make_write(MEM_BASE + 40'h5000 + l * 16, 0, 4));
    wait_idle();
    item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    @(negedge clk);
    manager.write(item);
    error_event(model.confirm_cycles + 2 + delay % 4);
    cycles(model.confirm_cycles + delay % 6);
    pins.locked = 0;
    wait_write(item);
    send_write(make_write(MEM_BASE + 40'h5400, 0, 4));
    send_read(make_read(MEM_BASE + 40'h5400, 0, 4));
    wait_idle();
    wait_state(RB_EPOCH_FREE, 500);
    lock_port();
    arm_enable(1);
    commit_expect();
    // A forced drain when the lock drops, and an event after its drain started
    for (int unsigned l = 0; l < 12; l++) send_write(make_write(MEM_BASE + 40'h6000 + l * 16, 0, 4));
    wait_idle();
    send_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
    while (model.pass_first_beat == NEVER || !model.pass_active) @(negedge clk);
    pins.locked = 0;
    error_event(1 + delay % 3);
    wait_idle();
    wait_state(RB_EPOCH_FREE, 500);
    lock_port();
    arm_enable(1);
    commit_expect();
    // The unlock's own pass
    for (int unsigned l = 0; l < 12; l++) send_write(make_write(MEM_BASE + 40'h7000 + l * 16, 0, 4));
    wait_idle();
    memory.set_latency(20, 30);
    memory.read_at_accept = 1;
    for (int unsigned l = 0; l < 6; l++) send_read(make_read(MEM_BASE + 40'h7000 + l * 32, 0, 4));
    @(negedge clk);
    pins.locked = 0;
    error_event(1 + delay);
    wait_idle();
    wait_state(RB_EPOCH_FREE, 500);
    memory.set_latency(1, 4);
    memory.read_at_accept = 0;
    lock_port();
    arm_enable(1);
    for (int unsigned l = 0; l < 12; l++) send_write(make_write(MEM_BASE + 40'h7000 + l * 16, 0, 4));
    for (int unsigned l = 0; l < 12; l++) send_read(make_read(MEM_BASE + 40'h7000 + l * 16, 0, 4));
    wait_idle();
    commit_expect();
  end
endtask

// A buffered burst whose W beats trickle in when the lock drops, with an event in the unlock,
// for each distance of the lock drop from the burst's AW and of the event from the drop
task automatic test_unlock_trickle();
  start_unit();
  for (int unsigned round = 0; round < 32; round++) begin
    manager.w_gap_percent = 80;
    send_write(make_write(MEM_BASE + 40'h7800, 15, 4));
    cycles(1 + round / 8);
    pins.locked = 0;
    error_event(1 + round % 8);
    wait_idle();
    manager.w_gap_percent = 0;
    wait_state(RB_EPOCH_FREE, 1000);
    lock_port();
    arm_enable(1);
    commit_expect();
  end
endtask
