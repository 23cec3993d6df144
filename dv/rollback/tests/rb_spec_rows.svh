// Rows of the epoch table outside the software protocol: overflows during a commit and in UNLOCK

function automatic axi_addr_t byte_address(axi_addr_t beat_addr, int unsigned lane);
  return {beat_addr[AXI_ADDR_W-1:RB_OFFSET_W], RB_OFFSET_W'(lane)};
endfunction

// Every byte that the write's beats strobe must be in memory
function automatic void expect_in_memory(rb_write_item item, string when);
  foreach (item.beats[k]) begin
    axi_addr_t addr;
    addr = beat_address(item.aw, k);
    for (int b = 0; b < AXI_STRB_W; b++)
      if (item.beats[k].strb[b] &&
          memory.byte_value(byte_address(addr, b)) != item.beats[k].data[b*8+:8])
        tb_error($sformatf("memory at %h holds %h %s, the write to %h gave %h", byte_address(addr, b),
                           memory.byte_value(byte_address(addr, b)), when, item.aw.addr,
                           item.beats[k].data[b*8+:8]));
  end
endfunction

function automatic bit line_written(axi_addr_t addr);
  return memory.lines.exists(line_of(addr));
endfunction

task automatic expect_epoch(rb_epoch_state_e state, bit overflow_seen, string when);
  logic [31:0] data;
  rb_status_t word;
  reg_read(RB_REG_EPOCH, data);
  word = {32'h0, data};
  if (word.state != state || word.overflow_seen != overflow_seen)
    tb_error($sformatf("EPOCH %s shows state %s overflow_seen %0d, expected %s and %0d", when,
                       word.state.name(), word.overflow_seen, state.name(), overflow_seen));
  if (state == RB_EPOCH_FREE) return;
  read_status(word);
  if (word.state != state || word.overflow_seen != overflow_seen)
    tb_error($sformatf("STATUS %s shows state %s overflow_seen %0d, expected %s and %0d", when,
                       word.state.name(), word.overflow_seen, state.name(), overflow_seen));
endtask

// The ways of one set are filled with dirty lines, then a write to a new line of that set and
// a COMMIT are handed over with the new line's W beat in the cycle before the COMMIT's
// handshake. The controller takes the COMMIT first and the overflow during its drain. With
// aw_first the W beats wait until both AWs are taken. Lines counts the dirty lines that the
// commit drains.
task automatic commit_overflow_round(int unsigned set, bit aw_first, int unsigned lines,
                                     ref rb_write_item written[$]);
  rb_write_item fill[TB_BUFFER_WAYS];
  rb_write_item late;
  rb_write_item commit_item;
  logic [31:0] overflows;
  longint unsigned handshake;
  int unsigned waited;

  reg_read(RB_REG_OVERFLOWS, overflows);
  for (int w = 0; w < TB_BUFFER_WAYS; w++) begin
    fill[w] = make_write(set_line(set, w), 0, 4);
    do_write(fill[w]);
    written.push_back(fill[w]);
  end
  late = make_write(set_line(set, TB_BUFFER_WAYS), 0, 4);
  written.push_back(late);
  commit_item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  late.w_held = aw_first;
  @(negedge clk);
  manager.write(late);
  manager.write(commit_item);
  if (aw_first) begin
    waited = 0;
    while (!commit_item.aw_done && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    late.w_held = 0;
  end

  wait_write(commit_item);
  handshake = commit_item.aw_cycle > commit_item.last_w_cycle ? commit_item.aw_cycle :
      commit_item.last_w_cycle;
  if (late.w_sent != 1 || late.last_w_cycle + 1 != handshake)
    tb_error($sformatf("test stimulus: the overflowing beat was taken in %0d, not in the cycle before the COMMIT handshake in %0d",
                       late.last_w_cycle, handshake));
  if (commit_item.resp != AXI_RESP_OKAY)
    tb_error($sformatf("COMMIT with an overflowing earlier beat answered %0d, expected OKAY",
                       commit_item.resp));
  // The drain does not wait for the overflowing beat, so the commit bound holds
  if (commit_item.b_cycle > handshake + model.confirm_cycles + lines + 16)
    tb_error($sformatf("COMMIT of %0d lines with an overflowing earlier beat answered %0d cycles after its handshake, the bound is %0d",
                       lines, commit_item.b_cycle - handshake, model.confirm_cycles + lines + 16));

  expect_epoch(RB_EPOCH_FIXED, 1, "after a commit during which an earlier beat overflowed");
  reg_expect(RB_REG_OVERFLOWS, overflows + 1);
  reg_expect(RB_REG_IRQ_STATUS, 32'h1 << RB_IRQ_OVERFLOW, 32'h1 << RB_IRQ_OVERFLOW);
  reg_write(RB_REG_IRQ_STATUS, 32'h1 << RB_IRQ_OVERFLOW);

  // The commit drained the set, and the overflowing beat is stored after it
  foreach (fill[w]) expect_in_memory(fill[w], "after the commit");
  if (line_written(late.aw.addr))
    tb_error($sformatf("the overflowing beat of line %h reached memory with the commit that it met",
                       line_of(late.aw.addr)));
  wait_write(late);
  if (late.resp != AXI_RESP_OKAY)
    tb_error($sformatf("overflowing write answered %0d, expected OKAY", late.resp));
  wait_idle();
  if (rb_frame_empty != 2'b01)
    tb_error($sformatf("empty pair %b with the overflowing beat stored after the commit", rb_frame_empty));
endtask

// Rounds from REVOCABLE and from FIXED, then a commit that takes the stored beats to memory
task automatic test_commit_overflow();
  rb_write_item written[$];
  start_unit();
  commit_overflow_round(21, 0, TB_BUFFER_WAYS, written);
  commit_overflow_round(37, 1, TB_BUFFER_WAYS + 1, written);
  commit_expect();
  wait_state(RB_EPOCH_REVOCABLE, 50);
  expect_epoch(RB_EPOCH_REVOCABLE, 0, "after the next commit");
  foreach (written[i]) expect_in_memory(written[i], "after the next commit");
endtask

// A beat owed to an AW taken before the lock drops finds its set full in UNLOCK. The unlock's
// pass drains the set, then the beat is stored and drained in a pass of its own, and the port
// returns to free.
task automatic test_unlock_overflow();
  rb_write_item fill[TB_BUFFER_WAYS];
  rb_write_item late;
  rb_write_item after;
  logic [31:0] overflows;
  longint unsigned dropped;
  bit drained;
  int unsigned waited;

  start_unit();
  reg_read(RB_REG_OVERFLOWS, overflows);
  for (int w = 0; w < TB_BUFFER_WAYS; w++) begin
    fill[w] = make_write(set_line(44, w), 0, 4);
    do_write(fill[w]);
  end
  late = make_write(set_line(44, TB_BUFFER_WAYS), 0, 4);
  late.w_held = 1;
  send_write(late);
  waited = 0;
  while (!late.aw_done && waited < 200) begin
    @(negedge clk);
    waited++;
  end
  @(negedge clk);
  pins.locked = 0;
  dropped = cycle;
  wait_state(RB_EPOCH_UNLOCK, 20);
  late.w_held = 0;

  // The line of the overflowing beat is drained only after every line of its set
  drained = 0;
  waited = 0;
  while ((!late.done || model.path != PATH_FREE) && waited < 3000) begin
    if (rb_port_req.aw_valid && line_of(rb_port_req.aw.addr) == line_of(late.aw.addr) && !drained) begin
      drained = 1;
      foreach (fill[w])
        if (!line_written(fill[w].aw.addr))
          tb_error($sformatf("line %h of the overflowing beat drained before line %h of its set",
                             line_of(late.aw.addr), line_of(fill[w].aw.addr)));
    end
    @(negedge clk);
    waited++;
  end
  if (!late.done) tb_error("the write whose beat overflowed in UNLOCK got no B");
  else if (late.resp != AXI_RESP_OKAY)
    tb_error($sformatf("write whose beat overflowed in UNLOCK answered %0d, expected OKAY", late.resp));
  if (late.w_sent != 1 || late.last_w_cycle <= dropped + 1)
    tb_error($sformatf("test stimulus: the overflowing beat was taken in %0d, before the lock pair showed free from %0d",
                       late.last_w_cycle, dropped + 1));
  if (!drained) tb_error("the line of the beat that overflowed in UNLOCK was never drained");
  if (model.path != PATH_FREE) tb_error("the port did not return to free after an overflow in UNLOCK");

  foreach (fill[w]) expect_in_memory(fill[w], "after the unlock");
  expect_in_memory(late, "after the unlock");
  expect_epoch(RB_EPOCH_FREE, 0, "after the unlock");
  reg_expect(RB_REG_OVERFLOWS, overflows + 1);

  // Pass-through again
  after = make_write(set_line(44, TB_BUFFER_WAYS + 1), 0, 4);
  do_write(after);
  expect_in_memory(after, "after a write on the free port");
  do_read(make_read(set_line(44, TB_BUFFER_WAYS), 0, 4));
endtask
