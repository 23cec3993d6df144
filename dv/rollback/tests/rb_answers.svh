// Beats without strobes, a STATUS read at an event in UNLOCK, a phase code in a commit's
// drain, and the latency of reads behind the merge tracker and behind an irrevocable read

// Cycles from a read's handshake at the group side to its AR at the manager port
function automatic longint unsigned port_delay(rb_read_item item);
  if (!item.ar_done || !memory.ar_cycle_of.exists(item.ar.addr)) return NEVER;
  return memory.ar_cycle_of[item.ar.addr] - item.ar_cycle;
endfunction

bit empty_pair_watch;
longint unsigned empty_pair_low;

always @(negedge clk) if (empty_pair_watch && rb_frame_empty != 2'b10 && empty_pair_low == NEVER)
  empty_pair_low = cycle;

// Buffered writes whose beats carry no strobe, single beats and a 4-beat burst, alone and with
// a device read 0 to 3 cycles behind them: the empty pair stays empty and the read waits for
// its confirmation only, as a device read sorted in FIXED with an empty buffer does
task automatic test_empty_strobeless();
  rb_read_item device;
  longint unsigned reference;
  start_unit(1, 0);
  device = make_read(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  do_read(device);
  reference = port_delay(device);
  tb_info($sformatf("a device read alone reaches the manager port %0d cycles after its handshake",
                    reference));
  for (int round = 0; round < 10; round++) begin
    bit burst;
    int read_after;
    burst = round % 2;
    read_after = round < 2 ? -1 : (round - 2) / 2;
    cycles(10);
    empty_pair_low = NEVER;
    empty_pair_watch = 1;
    @(negedge clk);
    if (burst) manager.write(make_write(MEM_BASE + 40'h100 * round, 3, 4, AXI_BURST_INCR,
                                        CACHE_MEMORY, 0, 0, 0));
    else
      for (int unsigned k = 0; k < 4; k++)
        manager.write(make_write(MEM_BASE + 40'h100 * round + 40'h10 * k, 0, 4, AXI_BURST_INCR,
                                 CACHE_MEMORY, 0, 0, 0));
    if (read_after >= 0) begin
      cycles(read_after);
      device = make_read(DEVICE_BASE + 40'h10 * round, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
      manager.read(device);
    end
    wait_idle();
    cycles(8);
    empty_pair_watch = 0;
    if (empty_pair_low != NEVER)
      tb_error($sformatf("%s without strobes%s: the empty pair shows not empty in %0d",
                         burst ? "a 4-beat burst" : "4 single beats",
                         read_after >= 0 ? $sformatf(", a device read %0d cycles behind", read_after) : "",
                         empty_pair_low));
    if (read_after >= 0 && port_delay(device) != reference)
      tb_error($sformatf("%s without strobes, a device read %0d cycles behind: the read reaches the manager port %0d cycles after its handshake, alone %0d",
                         burst ? "a 4-beat burst" : "4 single beats", read_after,
                         port_delay(device), reference));
  end
endtask

// A STATUS read that waits behind a slow read while the lock drops, then an event in UNLOCK
task automatic test_status_unlock_event();
  rb_read_item slow;
  rb_read_item status;
  start_unit(1, 0);
  slow = make_read(MEM_BASE + 40'h500, 0, 4);
  memory.slow_read[line_of(slow.ar.addr)] = 60;
  status = make_read(window_addr(RB_WIN_OFS_STATUS), 0, 3, AXI_BURST_INCR, CACHE_MEMORY, 0, 2);
  send_read(slow);
  send_read(status);
  cycles(6);
  @(negedge clk);
  pins.locked = 0;
  wait_state(RB_EPOCH_UNLOCK, 20);
  error_event(2);
  wait_read(status, 500);
  if (status.done && (status.beats[0].resp != AXI_RESP_SLVERR || status.beats[0].data != 0))
    tb_error($sformatf("STATUS read waiting at an event in UNLOCK answered %0d with data %h, expected SLVERR and 0",
                       status.beats[0].resp, status.beats[0].data));
  wait_idle();
  wait_state(RB_EPOCH_FREE, 500);
endtask

// A phase pair of 00 in place of 10, and of 11 in place of 01, in a commit's drain: one
// rollback is counted for each
rb_pin_fault_e drain_phase_faults[2] = '{PIN_PHASE_00, PIN_PHASE_11};

task automatic test_phase_code_drain();
  start_unit();
  reg_write(RB_REG_ROLLBACK_LIMIT, 32'hF);
  foreach (drain_phase_faults[i]) begin
    rb_write_item commit_item;
    logic [31:0] rollbacks_before;
    int unsigned ahead;
    reg_read(RB_REG_ROLLBACKS, rollbacks_before);
    for (int unsigned l = 0; l < 40; l++) send_write(make_write(MEM_BASE + 40'h1000 * i + l * 16, 0, 4));
    wait_idle();
    commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    send_write(commit_item);
    while (model.pass_first_beat == NEVER || !model.pass_active) @(negedge clk);
    @(negedge clk);
    ahead = 1;
    if (drain_phase_faults[i] == PIN_PHASE_11 && frame_rb_phase == 2'b01) ahead = 2;
    if (drain_phase_faults[i] == PIN_PHASE_00 && frame_rb_phase == 2'b10) ahead = 2;
    error_event(ahead, drain_phase_faults[i]);
    wait_write(commit_item);
    wait_state(RB_EPOCH_DISCARD, 100);
    wait_state(RB_EPOCH_REVOCABLE, 200);
    reg_write(RB_REG_ERR_STATUS, 32'hFFF);
    reg_write(RB_REG_ERR_FIRST, 32'h8000_0000);
    reg_write(RB_REG_IRQ_STATUS, 32'h7);
    cycles(5);
    reg_expect(RB_REG_ROLLBACKS, rollbacks_before + 1);
    commit_expect();
  end
endtask

// Reads back to back to an interconnect that answers after 40, 9 and 17 cycles, then 8-beat
// bursts: each read reaches the manager port in the cycle after its handshake
int unsigned tracker_latencies[3] = '{40, 9, 17};

task automatic test_read_tracker_full();
  start_unit(1, 0);
  foreach (tracker_latencies[i]) begin
    rb_read_item items[$];
    memory.set_latency(tracker_latencies[i], tracker_latencies[i]);
    @(negedge clk);
    for (int unsigned r = 0; r < 40; r++) begin
      items.push_back(make_read(MEM_BASE + 40'h1000 * i + 40'h10 * r, 0, 4));
      manager.read(items[r]);
    end
    wait_idle();
    foreach (items[r])
      if (port_delay(items[r]) > 1) begin
        tb_error($sformatf("read %0d of 40, answered after %0d cycles: at the manager port %0d cycles after its handshake",
                           r, tracker_latencies[i], port_delay(items[r])));
        break;
      end
  end
  begin
    rb_read_item items[$];
    memory.set_latency(4, 4);
    @(negedge clk);
    for (int unsigned r = 0; r < 24; r++) begin
      items.push_back(make_read(MEM_BASE + 40'h8000 + 40'h80 * r, 7, 4));
      manager.read(items[r]);
    end
    wait_idle();
    foreach (items[r])
      if (port_delay(items[r]) > 1) begin
        tb_error($sformatf("8-beat read %0d of 24: at the manager port %0d cycles after its handshake",
                           r, port_delay(items[r])));
        break;
      end
  end
endtask

// A slow read, then a device read and a normal read of other IDs: the normal read is taken
// once the device read's answer has been handed over, with an empty buffer and with a dirty
// line
task automatic test_read_after_irrevocable();
  start_unit(1, 0);
  for (int dirty = 0; dirty < 2; dirty++) begin
    rb_read_item slow;
    rb_read_item device;
    rb_read_item normal;
    if (dirty) do_write(make_write(MEM_BASE + 40'h700, 0, 4));
    memory.set_latency(2, 2);
    slow = make_read(MEM_BASE + 40'h900 + 40'h1000 * dirty, 0, 4, AXI_BURST_INCR, CACHE_MEMORY, 0, 3);
    memory.slow_read[line_of(slow.ar.addr)] = 400;
    device = make_read(DEVICE_BASE + 40'h60 + 40'h10 * dirty, 0, 3, AXI_BURST_INCR, CACHE_DEVICE, 0, 0);
    normal = make_read(MEM_BASE + 40'hA00 + 40'h1000 * dirty, 0, 4, AXI_BURST_INCR, CACHE_MEMORY, 0, 1);
    @(negedge clk);
    manager.read(slow);
    manager.read(device);
    manager.read(normal);
    wait_read(device, 1000);
    wait_read(normal, 1000);
    if (device.done && normal.ar_done && normal.ar_cycle > device.beat_cycles[$] + 3)
      tb_error($sformatf("%s: a normal read taken %0d cycles after the device read's answer",
                         dirty ? "one dirty line" : "empty buffer",
                         normal.ar_cycle - device.beat_cycles[$]));
    wait_idle();
    if (dirty) commit_expect();
  end
endtask
