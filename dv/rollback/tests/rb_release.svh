// Release of irrevocable writes behind buffered writes that still owe beats, and the beats of
// an irrevocable burst at an event

// A set with every way dirty, then a buffered burst whose first beat overflows that set, then a
// device write, all before any W beat. The group hands over the beats once the device write is
// confirmed, when a unit that does not hold it presents its AW. The burst puts 0 to 3 buffered
// beats between the overflowing beat and the device write's beat.
task automatic test_overflow_release();
  for (int unsigned between = 0; between < 4; between++) begin
    rb_write_item device;
    int unsigned port_aws;
    int unsigned waited;
    start_unit(1, 0);
    manager.w_gap_percent = 100;
    port_aws = memory.aw_count;
    @(negedge clk);
    for (int w = 0; w < TB_BUFFER_WAYS; w++) manager.write(make_write(set_line(50, w), 0, 4));
    manager.write(make_write(set_line(50, TB_BUFFER_WAYS), between, 4));
    device = make_write(DEVICE_BASE + 40'h80, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
    manager.write(device);
    waited = 0;
    while (memory.aw_count == port_aws && waited < model.confirm_cycles + RB_ARM_SETTLE_CYCLES + 12) begin
      @(negedge clk);
      waited++;
    end
    manager.w_gap_percent = 0;
    wait_write(device, 3000);
    wait_idle(3000);
    if (!device.done) begin
      tb_error($sformatf("%0d buffered beats between the overflowing beat and the device write: no answer",
                         between));
      continue;
    end
    commit_expect();
  end
endtask

// A 4-beat buffered write and a later device or exclusive write of the same ID to the burst's
// last line, then a fence and a COMMIT: memory keeps the later write's bytes
task automatic test_same_id_order();
  for (int variant = 0; variant < 4; variant++) begin
    bit exclusive;
    bit revocable;
    axi_addr_t base;
    rb_write_item burst;
    rb_write_item late;
    exclusive = variant[0];
    revocable = variant[1];
    base = MEM_BASE + 40'h2000 + 40'h100 * variant;
    start_unit(1, revocable);
    burst = make_write(base, 3, 4, AXI_BURST_INCR, CACHE_MEMORY, 0, 1);
    late = make_write(base + 40'h30, 0, 4, AXI_BURST_INCR, exclusive ? CACHE_MEMORY : CACHE_DEVICE,
                      exclusive, 1);
    @(negedge clk);
    manager.write(burst);
    manager.write(late);
    wait_write(burst);
    wait_write(late);
    commit_expect();
    for (int b = 0; b < AXI_STRB_W; b++)
      if (late.beats[0].strb[b] && memory.byte_value(base + 40'h30 + b) != late.beats[0].data[b*8+:8]) begin
        tb_error($sformatf("%s write after a buffered burst of its ID, %s: memory at %h holds %h, the later write wrote %h",
                           exclusive ? "exclusive" : "device", revocable ? "REVOCABLE" : "FIXED",
                           base + 40'h30 + b, memory.byte_value(base + 40'h30 + b),
                           late.beats[0].data[b*8+:8]));
        break;
      end
    wait_idle();
  end
endtask

// A 4-beat device write whose AW and first beat are taken together in cycle a, its later beats
// held back by the group, and an event in a + CONFIRM_CYCLES: beat 0 was confirmed and leaves
// with its data, the beats taken after the event leave empty
task automatic test_irrevocable_confirmed_beat();
  rb_write_item device;
  longint unsigned taken;
  axi_addr_t addr;
  start_unit(1, 0);
  addr = DEVICE_BASE + 40'h40;
  device = make_write(addr, 3, 4, AXI_BURST_INCR, CACHE_DEVICE);
  device.beats[0].strb = '1;
  @(negedge clk);
  manager.write(device);
  // The AW and beat 0 are presented in this cycle
  @(negedge clk);
  manager.w_gap_percent = 100;
  while (!device.aw_done) @(negedge clk);
  taken = device.aw_cycle;
  if (device.w_sent != 1 || device.last_w_cycle != taken)
    tb_error("test stimulus: the AW and beat 0 were not taken in one cycle");
  pins.at(taken + model.confirm_cycles, PIN_EVENT);
  cycles(model.confirm_cycles + 12);
  manager.w_gap_percent = 0;
  wait_write(device);
  wait_idle();
  for (int b = 0; b < AXI_STRB_W; b++)
    if (memory.byte_value(addr + b) != device.beats[0].data[b*8+:8]) begin
      tb_error($sformatf("beat 0 of a device write, confirmed before the event in h+%0d: memory at %h holds %h, the beat carried %h",
                         model.confirm_cycles, addr + b, memory.byte_value(addr + b),
                         device.beats[0].data[b*8+:8]));
      break;
    end
  wait_state(RB_EPOCH_FIXED, 200);
endtask
