// Cases that the epoch model found: an error event after a failed commit that arrives before
// the arm settle has passed, and an irrevocable access met by an unlock

// A commit whose drain meets SLVERR ends in FIXED and drops the arm pair. An event shown in
// the first two cycles after the pair fell answers a judgment the frame may have made while
// armed, so it counts as a rollback, and the discard still ends in FIXED. One cycle later it
// does not count.
task automatic test_model_failed_commit_event();
  rb_write_item item;
  rb_status_t word;
  logic [31:0] rollbacks;
  start_unit();
  memory.set_latency(1, 4);
  rollbacks = 0;
  for (int unsigned delay = 1; delay <= 3; delay++) begin
    bit counts;
    axi_addr_t base;
    counts = delay <= 2;
    base = MEM_BASE + 40'h1000 * delay;
    dirty_lines(6, base);
    memory.write_error[line_of(base + 32)] = AXI_RESP_SLVERR;
    item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    send_write(item);

    // Armed through the commit, then not armed as the state leaves COMMIT
    wait_state(RB_EPOCH_COMMIT, 20);
    while (rb_frame_arm == 2'b10 && !item.done) @(negedge clk);
    if (model.state == RB_EPOCH_COMMIT) wait_state(RB_EPOCH_FIXED, 20);
    error_event(delay);
    wait_write(item);
    if (item.resp != AXI_RESP_SLVERR)
      tb_error($sformatf("COMMIT with a failed drain write answered %0d", item.resp));
    wait_state(RB_EPOCH_DISCARD, 20);
    wait_state(RB_EPOCH_FIXED, 200);
    memory.write_error.delete();

    if (counts) rollbacks++;
    reg_expect(RB_REG_ROLLBACKS, rollbacks);
    read_status(word);
    if (word.state != RB_EPOCH_FIXED || word.count != (counts ? 1 : 0) || !word.bus_error)
      tb_error($sformatf("STATUS after an event %0d cycles after the arm pair fell shows state %s count %0d bus error %0d",
                         delay, word.state.name(), word.count, word.bus_error));
    reg_write(RB_REG_IRQ_STATUS, 32'h7);
    commit_expect();
    wait_state(RB_EPOCH_REVOCABLE, 50);
  end
endtask

// An irrevocable access taken as the lock drops is handled in UNLOCK: passed after the unlock
// drain, or answered SLVERR when an event comes before it is presented, with and without
// dirty lines
task automatic unlock_behind(rb_read_item read, rb_write_item write, int unsigned event_delay);
  @(negedge clk);
  pins.locked = 0;
  if (read != null) send_read(read);
  if (write != null) send_write(write);
  if (event_delay != 0) error_event(event_delay);
endtask

task automatic test_model_unlock_irrevocable();
  rb_read_item read;
  rb_write_item write;
  bit unlock_pass;
  start_unit();
  memory.set_latency(4, 10);

  // Passed once the unlock drain has ended
  dirty_lines(12, MEM_BASE + 40'h200);
  read = make_read(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  unlock_behind(read, null, 0);
  unlock_pass = 0;
  while (!read.done) begin
    if (model.pass_active && model.pass_kind == RB_DRAIN_UNLOCK) unlock_pass = 1;
    if (rb_port_req.ar_valid && rb_port_req.ar.addr == read.ar.addr && model.pass_active)
      tb_error("irrevocable read presented while the unlock drain runs");
    if (cycle > read.ar_cycle + 2000) break;
    @(negedge clk);
  end
  wait_read(read);
  if (!unlock_pass) tb_error("no unlock drain ran ahead of the irrevocable read");
  if (read.beats.size() == 0 || read.beats[0].resp != AXI_RESP_OKAY)
    tb_error("irrevocable read taken before the unlock not passed");
  wait_state(RB_EPOCH_FREE, 500);
  lock_port();
  arm_enable(1);
  commit_expect();

  // An event before the access is presented, with an empty buffer: SLVERR
  write = make_write(DEVICE_BASE + 16, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  unlock_behind(null, write, 3);
  wait_write(write);
  if (write.resp != AXI_RESP_SLVERR)
    tb_error($sformatf("irrevocable write revoked in UNLOCK answered %0d", write.resp));
  wait_state(RB_EPOCH_FREE, 500);
  lock_port();
  arm_enable(1);
  commit_expect();

  read = make_read(DEVICE_BASE + 32, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  unlock_behind(read, null, 3);
  wait_read(read);
  if (read.beats.size() == 0 || read.beats[0].resp != AXI_RESP_SLVERR)
    tb_error("irrevocable read revoked in UNLOCK not answered SLVERR");
  wait_state(RB_EPOCH_FREE, 500);
  lock_port();
  arm_enable(1);
  commit_expect();

  // An event during the unlock drain: the lines and the access are dropped at its end
  dirty_lines(12, MEM_BASE + 40'h400);
  write = make_write(DEVICE_BASE + 48, 0, 3, AXI_BURST_INCR, CACHE_DEVICE);
  unlock_behind(null, write, 0);
  while (!model.pass_active && model.state != RB_EPOCH_FREE) @(negedge clk);
  error_event(1);
  wait_write(write);
  if (write.resp != AXI_RESP_SLVERR)
    tb_error($sformatf("irrevocable write revoked during the unlock drain answered %0d", write.resp));
  wait_state(RB_EPOCH_FREE, 500);
  lock_port();
  wait_idle();
endtask
