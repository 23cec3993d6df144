// Error events around the confirmation of a COMMIT, with and without a store that holds the
// commit's drain back, and drains that follow a revoked write

task automatic run_confirm_test(string name);
  case (name)
    "unit_rb_commit_confirm_late": test_commit_confirm_late();
    "unit_rb_commit_confirm_edge": test_commit_confirm_edge();
    "unit_rb_commit_confirm_fenced": test_commit_confirm_fenced();
    "unit_rb_commit_confirm_two_events": test_commit_confirm_two_events();
    "unit_rb_commit_confirm_fixed": test_commit_confirm_fixed();
    "unit_rb_drain_after_revoked_write": test_drain_after_revoked_write(0);
    "unit_rb_drain_after_sunk_write": test_drain_after_revoked_write(1);
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask

// Latency of the read that keeps a drained line as a clean copy
localparam int unsigned SLOW_READ_CYCLES = 240;

// Drain writes and the empty pair, sampled in the middle of each cycle. With the interconnect
// always ready a drain's AW and W are taken in the cycle they are presented.
bit confirm_watch;
axi_ax_t watched_drain_aw[$];
axi_w_t watched_drain_w[$];
longint unsigned watched_drain_cycle[$];
logic [1:0] watched_empty[longint unsigned];

always @(negedge clk) begin
  if (confirm_watch && rst_ni === 1'b1) begin
    watched_empty[cycle] = rb_frame_empty;
    if (rb_port_req.aw_valid && port_rb_rsp.aw_ready && rb_port_req.aw.id == RB_DRAIN_ID) begin
      if (!(rb_port_req.w_valid && port_rb_rsp.w_ready))
        tb_error($sformatf("drain AW of %h taken without its W beat", rb_port_req.aw.addr));
      watched_drain_aw.push_back(rb_port_req.aw);
      watched_drain_w.push_back(rb_port_req.w);
      watched_drain_cycle.push_back(cycle);
    end
  end
end

function automatic void watch_clear();
  watched_drain_aw.delete();
  watched_drain_w.delete();
  watched_drain_cycle.delete();
  watched_empty.delete();
endfunction

// Reset, the port locked, CTRL 0x21 and a limit that never disarms the unit here
task automatic confirm_setup(bit first_commit);
  start_unit(1, 0);
  reg_write(RB_REG_CTRL, 32'h21);
  reg_write(RB_REG_ROLLBACK_LIMIT, 32'd15);
  if (first_commit) begin
    commit_expect();
    wait_state(RB_EPOCH_REVOCABLE, 50);
  end
  confirm_watch = 1;
endtask

// Line X is written and drained, by a commit or by a forced drain for a device write, while a
// read of another line stays outstanding at the manager port, so X stays a clean copy
task automatic hold_clean_copy(axi_addr_t x, bit forced, output rb_write_item first,
                               output rb_read_item slow);
  axi_addr_t other;
  other = x + 40'h4_0000 + 40'h40;
  first = make_write(x, 0, 4);
  do_write(first);
  memory.slow_read[line_of(other)] = SLOW_READ_CYCLES;
  slow = make_read(other, 0, 4);
  send_read(slow);
  while (!memory.ar_cycle_of.exists(other)) @(negedge clk);
  if (forced) begin
    do_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
    wait_state(RB_EPOCH_FIXED, 100);
  end else begin
    commit_expect();
    wait_state(RB_EPOCH_REVOCABLE, 50);
  end
  if (slow.done) tb_error("stimulus: the slow read returned before X was drained");
endtask

// A new store of X and a COMMIT right behind it, with no fence, and error events planned at
// these offsets from the COMMIT's handshake h. The store is taken in h-1.
task automatic store_then_commit(axi_addr_t x, int offsets[$], output rb_write_item store,
                                 output rb_write_item commit_item, output longint unsigned h);
  store = make_store(x, 3, {stimulus.next(), stimulus.next()});
  commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  @(negedge clk);
  manager.write(store);
  manager.write(commit_item);
  h = cycle + 2;
  foreach (offsets[i]) error_event(2 + offsets[i]);
  cycles(3);
  if (!store.aw_done || store.aw_cycle != h - 1 || store.w_sent != 1 || store.last_w_cycle != h - 1 ||
      !commit_item.aw_done || commit_item.aw_cycle != h || commit_item.w_sent != 1 ||
      commit_item.last_w_cycle != h)
    tb_error($sformatf("stimulus: store taken in %0d/%0d and COMMIT in %0d/%0d, planned %0d and %0d",
                       store.aw_cycle, store.last_w_cycle, commit_item.aw_cycle,
                       commit_item.last_w_cycle, h - 1, h));
endtask

// Drain writes of one line seen from a cycle on
function automatic int drain_of(axi_addr_t addr, longint unsigned from);
  int found;
  found = -1;
  foreach (watched_drain_aw[i])
    if (found < 0 && watched_drain_cycle[i] >= from && line_of(watched_drain_aw[i].addr) == line_of(addr))
      found = i;
  return found;
endfunction

function automatic int drains_since(longint unsigned from);
  int total;
  total = 0;
  foreach (watched_drain_cycle[i]) if (watched_drain_cycle[i] >= from) total++;
  return total;
endfunction

// The drain write must carry exactly the store's bytes, with the attributes of a drain
function automatic void check_drain_write(int index, rb_write_item store);
  axi_ax_t aw;
  axi_w_t beat;
  aw = watched_drain_aw[index];
  beat = watched_drain_w[index];
  if (aw.addr != {store.aw.addr[AXI_ADDR_W-1:RB_OFFSET_W], RB_OFFSET_W'(0)} || aw.len != 0 ||
      aw.size != 4 || aw.burst != AXI_BURST_INCR || aw.cache != RB_DRAIN_CACHE || aw.lock ||
      aw.prot != 3'h2)
    tb_error($sformatf("drain AW addr %h len %0d size %0d burst %0d cache %b lock %0d prot %0d",
                       aw.addr, aw.len, aw.size, aw.burst, aw.cache, aw.lock, aw.prot));
  if (beat.strb != store.beats[0].strb || !beat.last)
    tb_error($sformatf("drain W of %h strobes %h last %0d, the store strobed %h", aw.addr, beat.strb,
                       beat.last, store.beats[0].strb));
  for (int b = 0; b < AXI_STRB_W; b++)
    if (store.beats[0].strb[b] && beat.data[b*8+:8] != store.beats[0].data[b*8+:8])
      tb_error($sformatf("drain W of %h byte %0d is %h, the store wrote %h", aw.addr, b,
                         beat.data[b*8+:8], store.beats[0].data[b*8+:8]));
endfunction

// The empty pair must show not empty while the store waits, from a few cycles after its beat
// until its drain write
function automatic void check_not_empty(longint unsigned first, longint unsigned last);
  for (longint unsigned c = first; c <= last; c++)
    if (!watched_empty.exists(c) || watched_empty[c] != 2'b01) begin
      tb_error($sformatf("empty pair %b in %0d while a taken beat waited to be stored (until %0d)",
                         watched_empty.exists(c) ? watched_empty[c] : 2'bxx, c, last));
      return;
    end
endfunction

// Memory must hold the bytes of these writes that no later one overwrote
function automatic void check_memory(rb_write_item writes[$], string when);
  logic [7:0] expected[longint unsigned];
  foreach (writes[i])
    foreach (writes[i].beats[k]) begin
      axi_addr_t addr;
      addr = beat_address(writes[i].aw, k);
      for (int b = 0; b < AXI_STRB_W; b++)
        if (writes[i].beats[k].strb[b]) expected[line_of(addr) * 16 + b] = writes[i].beats[k].data[b*8+:8];
    end
  foreach (expected[addr])
    if (memory.byte_value(axi_addr_t'(addr)) != expected[addr])
      tb_error($sformatf("memory at %h holds %h %s, expected %h", addr,
                         memory.byte_value(axi_addr_t'(addr)), when, expected[addr]));
endfunction

// After the COMMIT's answer the unit must pass through DISCARD and settle. EPOCH is polled
// over APB, then STATUS is read at the window.
task automatic expect_discard_then(rb_epoch_state_e state, int unsigned count, logic [31:0] commits,
                                   string when, int unsigned limit = 400);
  logic [31:0] data;
  rb_status_t word;
  rb_read_item item;
  bit seen;
  int unsigned waited;
  seen = 0;
  waited = 0;
  do begin
    reg_read(RB_REG_EPOCH, data);
    word = {32'h0, data};
    if (word.state == RB_EPOCH_DISCARD) seen = 1;
    waited++;
  end while ((!seen || word.state == RB_EPOCH_DISCARD) && waited < limit);
  if (!seen) tb_error($sformatf("no discard %s (EPOCH shows %s)", when, word.state.name()));
  item = make_read(window_addr(RB_WIN_OFS_STATUS), 0, 3);
  do_read(item);
  if (item.beats.size() == 0) return;
  word = item.beats[0].data[63:0];
  if (item.beats[0].resp != AXI_RESP_OKAY || word.state != state || word.count != count ||
      word.commits != commits[15:0] || !word.empty || word.revocable != (state == RB_EPOCH_REVOCABLE))
    tb_error($sformatf("STATUS %s: resp %0d state %s count %0d commits %0d empty %0d, expected %s, %0d, %0d and empty",
                       when, item.beats[0].resp, word.state.name(), word.count, word.commits,
                       word.empty, state.name(), count, commits[15:0]));
  reg_expect(RB_REG_COMMITS, commits);
endtask

// Case of the late event: X is a clean copy, its new store waits for the copy to retire, and
// every event planned comes after the COMMIT is confirmed. The drain waits for the store,
// writes X, the COMMIT is answered OKAY, and the buffer is then discarded with every event
// counted.
task automatic late_event_round(axi_addr_t x, bit forced, int offsets[$]);
  rb_write_item first;
  rb_write_item store;
  rb_write_item commit_item;
  rb_write_item written[$];
  rb_read_item slow;
  longint unsigned h;
  longint unsigned slow_at_port;
  longint unsigned bound;
  logic [31:0] commits;
  logic [31:0] rollbacks;
  int drain;

  hold_clean_copy(x, forced, first, slow);
  reg_read(RB_REG_COMMITS, commits);
  reg_read(RB_REG_ROLLBACKS, rollbacks);
  slow_at_port = memory.ar_cycle_of[slow.ar.addr];
  store_then_commit(x, offsets, store, commit_item, h);
  wait_write(commit_item, SLOW_READ_CYCLES + 200);
  wait_read(slow);
  tb_info($sformatf("COMMIT h %0d, events at h+%0d.., answered %0d in %0d, slow read back in %0d",
                    h, offsets[0], commit_item.resp, commit_item.b_cycle, slow.beat_cycles[$]));

  if (commit_item.resp != AXI_RESP_OKAY)
    tb_error($sformatf("COMMIT confirmed before the event at h+%0d answered %0d", offsets[0],
                       commit_item.resp));
  if (!store.done || store.resp != AXI_RESP_OKAY || store.b_cycle > commit_item.b_cycle)
    tb_error($sformatf("store of X answered %0d in %0d (done %0d), the COMMIT in %0d", store.resp,
                       store.b_cycle, store.done, commit_item.b_cycle));

  // The store waits for the clean copy, so the drain of X and the answer follow the slow read
  drain = drain_of(x, h);
  if (drain < 0) tb_error("no drain write of X after the COMMIT");
  else begin
    check_drain_write(drain, store);
    if (watched_drain_cycle[drain] <= slow_at_port + SLOW_READ_CYCLES)
      tb_error($sformatf("drain write of X in %0d, before the slow read that holds its clean copy returned",
                         watched_drain_cycle[drain]));
    if (drains_since(h) != 1) tb_error($sformatf("%0d drain writes after the COMMIT, expected 1", drains_since(h)));
  end
  check_not_empty(h + 5, drain >= 0 ? watched_drain_cycle[drain] : commit_item.b_cycle);
  bound = (slow.beat_cycles[$] > h ? slow.beat_cycles[$] : h) + model.confirm_cycles + 1 + 16;
  if (commit_item.b_cycle > bound)
    tb_error($sformatf("COMMIT answered in %0d, later than %0d", commit_item.b_cycle, bound));

  expect_discard_then(RB_EPOCH_REVOCABLE, offsets.size(), commits + 1, "after the late event");
  reg_expect(RB_REG_ROLLBACKS, rollbacks + offsets.size());
  if (rb_frame_empty != 2'b10) tb_error($sformatf("empty pair %b after the discard", rb_frame_empty));
  written.push_back(first);
  written.push_back(store);
  check_memory(written, "after the committed store of X");
endtask

task automatic test_commit_confirm_late();
  int offsets[$];
  confirm_setup(1);
  offsets.push_back(model.confirm_cycles);
  late_event_round(set_line(5, 0), 0, offsets);
  wait_idle();
  commit_expect();
endtask

task automatic test_commit_confirm_two_events();
  int offsets[$];
  confirm_setup(1);
  offsets.push_back(model.confirm_cycles);
  offsets.push_back(model.confirm_cycles + 3);
  late_event_round(set_line(6, 0), 0, offsets);
  wait_idle();
  commit_expect();
endtask

// The first commit after the lock, entered from FIXED: a forced drain made X the clean copy
task automatic test_commit_confirm_fixed();
  int offsets[$];
  confirm_setup(0);
  offsets.push_back(model.confirm_cycles);
  late_event_round(set_line(7, 0), 1, offsets);
  wait_idle();
  commit_expect();
endtask

// The twin of the late case with the event in the last cycle of the confirmation window: the
// commit is abandoned, the new store of X is dropped and memory keeps the checkpoint
task automatic test_commit_confirm_edge();
  rb_write_item first;
  rb_write_item store;
  rb_write_item commit_item;
  rb_write_item written[$];
  rb_read_item slow;
  int offsets[$];
  longint unsigned h;
  logic [31:0] commits;
  logic [31:0] rollbacks;
  axi_addr_t x;

  confirm_setup(1);
  x = set_line(5, 0);
  hold_clean_copy(x, 0, first, slow);
  reg_read(RB_REG_COMMITS, commits);
  reg_read(RB_REG_ROLLBACKS, rollbacks);
  offsets.push_back(model.confirm_cycles - 1);
  store_then_commit(x, offsets, store, commit_item, h);
  wait_write(commit_item, 200);
  tb_info($sformatf("COMMIT h %0d, event at h+%0d, answered %0d in %0d", h, offsets[0],
                    commit_item.resp, commit_item.b_cycle));
  if (commit_item.resp != AXI_RESP_SLVERR)
    tb_error($sformatf("COMMIT with an event at h+%0d answered %0d", offsets[0], commit_item.resp));
  if (commit_item.b_cycle > h + model.confirm_cycles + 1 + 16)
    tb_error($sformatf("abandoned COMMIT answered in h+%0d", commit_item.b_cycle - h));
  if (!store.done || store.resp != AXI_RESP_OKAY)
    tb_error($sformatf("dropped store of X answered %0d (done %0d)", store.resp, store.done));
  expect_discard_then(RB_EPOCH_REVOCABLE, 1, commits, "after the event in the window");
  reg_expect(RB_REG_ROLLBACKS, rollbacks + 1);

  // Nothing of the abandoned epoch reaches memory, also once the clean copy retires
  wait_read(slow, SLOW_READ_CYCLES + 200);
  cycles(20);
  if (drains_since(h) != 0) tb_error($sformatf("%0d drain writes after the abandoned COMMIT", drains_since(h)));
  written.push_back(first);
  check_memory(written, "after the abandoned commit");
  commit_expect();
  cycles(20);
  if (drains_since(h) != 0) tb_error("the dropped store of X was drained by the next commit");
  check_memory(written, "after the next commit");
endtask

// Three buffered writes and a fence before the COMMIT, an event just after the confirmation
// window and then one in its last cycle
task automatic test_commit_confirm_fenced();
  rb_write_item writes[$];
  rb_write_item commit_item;
  logic [127:0] kept[$];
  longint unsigned h;
  logic [31:0] commits;
  logic [31:0] rollbacks;

  confirm_setup(1);
  for (int round = 0; round < 2; round++) begin
    bit late;
    late = round == 0;
    writes.delete();
    for (int unsigned l = 0; l < 3; l++) writes.push_back(make_write(MEM_BASE + 40'h2000 + round * 40'h100 + l * 16, 0, 4));
    foreach (writes[i]) send_write(writes[i]);
    foreach (writes[i]) wait_write(writes[i]);
    cycles(2);
    reg_read(RB_REG_COMMITS, commits);
    reg_read(RB_REG_ROLLBACKS, rollbacks);
    kept.delete();
    foreach (writes[i]) kept.push_back(memory.line_value(line_of(writes[i].aw.addr)));
    commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
    @(negedge clk);
    manager.write(commit_item);
    h = cycle + 1;
    error_event(1 + (late ? model.confirm_cycles : model.confirm_cycles - 1));
    wait_write(commit_item, 200);
    if (commit_item.aw_cycle != h || commit_item.last_w_cycle != h)
      tb_error($sformatf("stimulus: COMMIT taken in %0d/%0d, planned %0d", commit_item.aw_cycle,
                         commit_item.last_w_cycle, h));
    tb_info($sformatf("COMMIT h %0d, event at h+%0d, answered %0d in %0d", h,
                      late ? model.confirm_cycles : model.confirm_cycles - 1, commit_item.resp,
                      commit_item.b_cycle));
    if (commit_item.resp != (late ? AXI_RESP_OKAY : AXI_RESP_SLVERR))
      tb_error($sformatf("COMMIT with an event at h+%0d answered %0d",
                         late ? model.confirm_cycles : model.confirm_cycles - 1, commit_item.resp));
    if (commit_item.b_cycle > h + model.confirm_cycles + 3 + 16)
      tb_error($sformatf("COMMIT answered in h+%0d", commit_item.b_cycle - h));
    if (drains_since(h) != (late ? 3 : 0))
      tb_error($sformatf("%0d drain writes after the COMMIT, expected %0d", drains_since(h), late ? 3 : 0));
    foreach (writes[i]) begin
      int drain;
      drain = drain_of(writes[i].aw.addr, h);
      if (late && drain >= 0) check_drain_write(drain, writes[i]);
    end
    expect_discard_then(RB_EPOCH_REVOCABLE, 1, late ? commits + 1 : commits,
                        late ? "after the event past the window" : "after the event in the window");
    reg_expect(RB_REG_ROLLBACKS, rollbacks + 1);
    if (late) check_memory(writes, "after the commit");
    else
      foreach (writes[i])
        if (memory.line_value(line_of(writes[i].aw.addr)) != kept[i])
          tb_error($sformatf("line %h changed in memory after the abandoned commit", writes[i].aw.addr));
    // An empty commit, so the next round starts with the count at 0
    commit_expect();
    wait_state(RB_EPOCH_REVOCABLE, 50);
  end
endtask

// A store revoked by an event in its window is discarded, or, with sunk set, taken while a
// discard sinks, and a device read in REVOCABLE then starts a forced drain of the empty
// buffer. No write is left to confirm, so that drain may start.
task automatic test_drain_after_revoked_write(bit sunk);
  rb_write_item item;
  start_unit();
  if (sunk) begin
    error_event(1);
    cycles(2);
    wait_state(RB_EPOCH_DISCARD, 20);
    cycles(2);
  end
  item = make_write(MEM_BASE + 40'h40, 0, 4);
  @(negedge clk);
  manager.write(item);
  error_event(3);
  wait_write(item);
  if (!sunk) wait_state(RB_EPOCH_DISCARD, 40);
  wait_state(RB_EPOCH_REVOCABLE, 200);
  cycles(4);
  tb_info("device read in REVOCABLE after the discard");
  do_read(make_read(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  wait_idle();
  wait_state(RB_EPOCH_FIXED, 200);
  commit_expect();
endtask
