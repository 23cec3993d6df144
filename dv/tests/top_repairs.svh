// Directed cases of the exit, warm reset, window base and error register rules

// APB accesses and port writes seen at the pins
typedef struct packed {
  longint unsigned at;
  logic [11:0] addr;
  logic write;
  logic [31:0] data;
} repair_apb_t;

repair_apb_t repair_apb_seen[$];
pin_event_t repair_port_aw[NUM_CORES][$];
longint unsigned repair_integrity_low[NUM_CORES][$];

always @(posedge clk) begin
  if (rst_ni === 1'b1) begin
    if (apb_req.psel && apb_req.penable && apb_rsp.pready)
      repair_apb_seen.push_back('{cycle, apb_req.paddr, apb_req.pwrite,
                                  apb_req.pwrite ? apb_req.pwdata : apb_rsp.prdata});
    for (int c = 0; c < NUM_CORES; c++) begin
      if (frame_port_req[c].aw_valid && port_frame_rsp[c].aw_ready)
        repair_port_aw[c].push_back(pin_event(frame_port_req[c].aw.addr, frame_port_req[c].aw.id, 0));
      if (frame_sm_integrity[c] === 2'b00) repair_integrity_low[c].push_back(cycle);
    end
  end
end

function automatic void repair_events_clear();
  events_clear();
  repair_apb_seen.delete();
  for (int c = 0; c < NUM_CORES; c++) begin
    repair_port_aw[c].delete();
    repair_integrity_low[c].delete();
  end
endfunction

// Cycle of the access phase of the last APB transfer to addr, 0 if none
function automatic longint unsigned repair_apb_at(logic [11:0] addr, logic write);
  for (int i = repair_apb_seen.size() - 1; i >= 0; i--)
    if (repair_apb_seen[i].addr == addr && repair_apb_seen[i].write == write)
      return repair_apb_seen[i].at;
  return 0;
endfunction

// First cycle after from in which port's integrity pair shows an error, 0 if none
function automatic longint unsigned repair_integrity_from(int unsigned port, longint unsigned from);
  foreach (repair_integrity_low[port][i])
    if (repair_integrity_low[port][i] >= from) return repair_integrity_low[port][i];
  return 0;
endfunction

// Queue APB transfers behind the hold, so that the first one's access phase falls in cycle at
// and the others follow back to back. Called before the posedge that starts cycle at-1.
task automatic repair_apb_burst(pdl_apb_item items[$], longint unsigned at);
  apb_hold = 1;
  foreach (items[i]) apb_queue.push_back(items[i]);
  while (cycle + 2 < at) @(negedge clk);
  #0.2ns;
  apb_hold = 0;
  while (!items[items.size() - 1].done) @(posedge clk);
endtask

// A register write whose access phase falls in cycle at, and a read of another register
// right behind it, its access phase in at+2
task automatic repair_write_read(logic [11:0] waddr, logic [31:0] wdata, logic [11:0] raddr,
                                 longint unsigned at, output logic [31:0] rdata);
  pdl_apb_item items[$];
  pdl_apb_item item;
  item = new(waddr, 1, wdata, 4'hF);
  items.push_back(item);
  item = new(raddr, 0, 0, 0);
  items.push_back(item);
  repair_apb_burst(items, at);
  rdata = items[1].rdata;
  if (repair_apb_at(waddr, 1) != at || repair_apb_at(raddr, 0) != at + 2)
    tb_error($sformatf("APB write of %h in %0d and read of %h in %0d, planned %0d and %0d",
                       waddr, repair_apb_at(waddr, 1), raddr, repair_apb_at(raddr, 0), at,
                       at + 2));
endtask

task automatic repair_cst_wait(logic [31:0] expected, int unsigned limit = 1000);
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  do begin
    cycles(20);
    waited += 20;
    reg_read(REG_CST_STATUS, data);
  end while (data[0] && waited < limit);
  if (data != expected)
    tb_error($sformatf("CST_STATUS reads %h at the end of the self-test, expected %h", data,
                       expected));
endtask

// ------------------------------------------------------------------------------------------------
// An illegal window read at the EXIT offset is answered SLVERR and is no EXIT arrival

task automatic test_exit_illegal_read(core_mask_t members);
  int unsigned size;
  logic [31:0] locked_word;
  size = $countones(members);
  locked_word = {18'h0, 2'(size), 4'(members), 4'(GROUP_LOCKED)};
  for (int form = 0; form < 2; form++) begin
    string label;
    logic [31:0] window_kind;
    label = (form == 0) ? "AxSIZE 4" : "AxLEN 1";
    window_kind = (form == 0) ? (32'd4 << 16) : ((32'd1 << 8) | (32'd3 << 16));
    program_clear(PROG_TEST);
    program_set(PROG_TEST, 0, OP_STATUS);
    program_set(PROG_TEST, 1, OP_WINDOW, WIN_OFS_EXIT, window_kind, 4);
    program_set(PROG_TEST, 2, OP_DELAY, 60);
    program_set(PROG_TEST, 3, OP_EXIT, 0, 0, 5);
    program_set(PROG_TEST, 4, OP_FENCE);
    boot_for_join(members);
    reg_write(REG_TIMER_EXIT, 32'd32);
    cycles(50);
    join_by_apb(members, size, PROG_TEST);
    wait_group(0, GROUP_LOCKED);

    // Illegal read answered, then the group is still LOCKED with no timer running
    for (int c = 0; c < NUM_CORES; c++) if (members[c]) wait_answers(c, 2, 2000);
    cycles(10);
    reg_expect(REG_GROUP0, locked_word);
    cycles(40);
    reg_expect(REG_GROUP0, locked_word);
    reg_expect(REG_ERR_STATUS, 32'h0);

    // The legal EXIT read ends the group
    wait_group(0, GROUP_NONE, 2000);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!members[c]) continue;
      expect_answer(c, 1, TAG_WINDOW, AXI_RESP_SLVERR, 0);
      expect_answer(c, 2, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_SUCCESS);
    end
    reg_expect(REG_ERR_STATUS, 32'h0);
    tb_info($sformatf("%s: done", label));
  end
endtask

// ------------------------------------------------------------------------------------------------
// ERR_FIRST re-armed keeps source, core and stamp

task automatic test_err_first_rearm();
  logic [31:0] stamp;
  form_pair(4'b1001, PROG_LOCKED_ENDLESS);
  cycles(100);
  inject(3, INJECT_STATE, cycle + 3);
  wait_group(0, GROUP_SAFE, 2000);
  reg_expect(REG_ERR_FIRST, 32'h8000_0001);
  reg_read(REG_ERR_STAMP_LO, stamp);
  if (stamp == 0) tb_error("ERR_STAMP_LO reads 0 after the mismatch");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  cycles(4);
  reg_expect(REG_ERR_FIRST, 32'h0000_0001);
  reg_expect(REG_ERR_STAMP_LO, stamp);
endtask

// ------------------------------------------------------------------------------------------------
// ISO_RELEASE clears the released cores' SELFTEST_STATUS bits

task automatic test_iso_release_selftest();
  form_pair(4'b0101, PROG_LOCKED_ENDLESS);
  cycles(100);
  inject(2, INJECT_STATE, cycle + 3);
  wait_group(0, GROUP_SAFE, 2000);
  reg_write(REG_SAFE_RELEASE, 32'h1);
  cycles(5);
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
  reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
  plat_reset_vector[0] = program_vector(PROG_SELFTEST_OK);
  plat_reset_vector[2] = program_vector(PROG_SELFTEST_OK);
  reg_write(REG_ISO_RELEASE, 32'h5);
  wait_answers(0, 1, 400);
  wait_answers(2, 1, 400);
  cycles(10);
  reg_expect(REG_SELFTEST_STATUS, 32'h0000_0005);
  wait_until_idle();

  // Second failure of the same pair
  plat_reset_vector[0] = program_vector(PROG_JOINER);
  plat_reset_vector[2] = program_vector(PROG_JOINER);
  platform_reset(0, 2);
  platform_reset(2, 2);
  cycles(50);
  join_by_apb(4'b0101, 2, PROG_LOCKED_ENDLESS);
  wait_group(0, GROUP_LOCKED);
  cycles(100);
  inject(2, INJECT_STATE, cycle + 3);
  wait_group(0, GROUP_SAFE, 2000);
  reg_write(REG_SAFE_RELEASE, 32'h1);
  cycles(5);
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);

  // Core 0 stays quiet, core 2 writes a wrong signature after a while
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_DELAY, 400);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_DELAY, 80);
  program_set(PROG_TEST + 1, 1, OP_SELFTEST, SIGNATURE_BAD);
  plat_reset_vector[0] = program_vector(PROG_TEST);
  plat_reset_vector[2] = program_vector(PROG_TEST + 1);
  reg_write(REG_ISO_RELEASE, 32'h5);
  cycles(10);
  reg_expect(REG_SELFTEST_STATUS, 32'h0);
  wait_answers(2, 1, 400);
  cycles(10);
  reg_expect(REG_SELFTEST_STATUS, 32'h0000_0400);
endtask

// ------------------------------------------------------------------------------------------------
// CST_STATUS read two cycles after a START's access phase shows the START's outcome

task automatic test_cst_status_first_read();
  logic [31:0] data;
  longint unsigned at;

  // Accepted START after a pass and a refused START
  boot(PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS);
  reg_write(REG_CST_CTRL, 32'h101);
  repair_cst_wait(32'h2);
  reg_write(REG_CST_CTRL, 32'h107);
  cycles(4);
  reg_expect(REG_CST_STATUS, 32'hA);
  at = cycle + 6;
  repair_write_read(REG_CST_CTRL, 32'h101, REG_CST_STATUS, at, data);
  if (data != 32'h1) tb_error($sformatf("accepted START: first CST_STATUS read %h, expected 1", data));
  repair_cst_wait(32'h2);

  // Refused STARTs of cores in a join's call, then in a running pair
  boot_for_join(4'b0011);
  cycles(50);
  reg_write(REG_ELIGIBLE, 32'h3);
  set_restore(PROG_LOCKED_ENDLESS);
  reg_write(REG_JOIN_CMD, 32'd2);
  at = repair_apb_at(REG_JOIN_CMD, 1) + 6;
  repair_write_read(REG_CST_CTRL, 32'h100, REG_CST_STATUS, at, data);
  if (data != 32'h8)
    tb_error($sformatf("START of entry 0 in the join's call: first CST_STATUS read %h, expected 8",
                       data));
  wait_join_idle();
  wait_group(0, GROUP_LOCKED);
  for (int i = 0; i < 3; i++) begin
    int entry;
    entry = (i == 0) ? 0 : (i == 1) ? 1 : 3;
    at = cycle + 6;
    repair_write_read(REG_CST_CTRL, 32'h100 | 32'(entry), REG_CST_STATUS, at, data);
    if (data != 32'h8)
      tb_error($sformatf("START of entry %0d in a pair: first CST_STATUS read %h, expected 8",
                         entry, data));
  end
endtask

// ------------------------------------------------------------------------------------------------
// START of a comparator self-test for cores called but not accepted, in the join's drain

task automatic test_cst_start_drain();
  logic [31:0] data;
  int unsigned waited;
  bit locked_seen;
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_WAIT_CALL);
  program_set(PROG_TEST, 1, OP_READ, SLOW_BASE, 0, 2);
  program_set(PROG_TEST, 2, OP_JOIN);
  program_set(PROG_TEST, 3, OP_FENCE);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_WAIT_CALL);
  program_set(PROG_TEST + 1, 1, OP_DELAY, 10);
  program_set(PROG_TEST + 1, 2, OP_JOIN);
  program_set(PROG_TEST + 1, 3, OP_FENCE);
  port_config[1].slow_latency = 300;
  boot(PROG_ENDLESS, PROG_TEST, PROG_ENDLESS, PROG_TEST + 1);
  reg_write(REG_ELIGIBLE, 32'hF);
  set_restore(PROG_LOCKED_SHORT);
  reg_write(REG_JOIN_CMD, 32'd2);
  waited = 0;
  while (model.join_state != JOIN_DRAIN && waited < 400) begin
    @(negedge clk);
    waited++;
  end
  if (model.join_state != JOIN_DRAIN) begin
    tb_error("the join did not reach its drain");
    return;
  end
  cycles(4);
  reg_read(REG_JOIN_STATUS, data);
  if (data[1:0] != 2'd2 || data[7:4] != 4'h0 || data[15:12] != 4'hA)
    tb_error($sformatf("JOIN_STATUS reads %h, expected the drain with cores 1 and 3 accepted", data));
  reg_write(REG_CST_CTRL, 32'h101);
  cycles(6);
  reg_expect(REG_CST_STATUS, 32'h1);
  if (model.join_state != JOIN_DRAIN) tb_error("the drain ended before the START was checked");

  // Busy and nothing else until the pass, while the pair forms, runs its short program and
  // leaves
  locked_seen = 0;
  waited = 0;
  do begin
    for (int i = 0; i < 20; i++) begin
      cycles(1);
      if (model.group_state[0] == GROUP_LOCKED) locked_seen = 1;
    end
    waited += 20;
    reg_read(REG_CST_STATUS, data);
    if (data[0] && data != 32'h1)
      tb_error($sformatf("CST_STATUS reads %h during the self-test, expected 1", data));
  end while (data[0] && waited < 1500);
  if (data != 32'h2)
    tb_error($sformatf("CST_STATUS reads %h at the end of the self-test, expected 2", data));
  wait_join_idle();
  waited = 0;
  while (!locked_seen && waited < 400) begin
    cycles(1);
    waited++;
    if (model.group_state[0] == GROUP_LOCKED) locked_seen = 1;
  end
  if (!locked_seen) tb_error("the pair of cores 1 and 3 never showed LOCKED");
endtask

// ------------------------------------------------------------------------------------------------
// WIN_BASE written two to four cycles after slot 0 of a triple hands over a STATUS read at the
// old base: the read is still a window read, answered locally

localparam logic [31:0] REPAIR_NEW_BASE = 32'h0006_0000;
localparam logic [63:0] REPAIR_STATUS_TRIPLE_1 = 64'h10D;

task automatic test_triple_win_base_status();
  for (int d = 2; d <= 4; d++) begin
    pdl_apb_item item;
    longint unsigned handed;
    int unsigned waited;
    program_clear(PROG_TEST);
    program_set(PROG_TEST, 0, OP_DELAY, 60);
    program_set(PROG_TEST, 1, OP_STATUS, 0, 0, 6);
    program_set(PROG_TEST, 2, OP_DELAY, 40);
    form_triple(4'b1110, PROG_TEST);
    repair_events_clear();

    // The handover, seen at the edge that ends it, releases the write so that its access phase
    // falls d cycles later
    item = new(REG_WIN_BASE, 1, REPAIR_NEW_BASE, 4'hF);
    apb_hold = 1;
    apb_queue.push_back(item);
    handed = 0;
    waited = 0;
    while (handed == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
      if (core_frame_req[1].ar_valid && frame_core_rsp[1].ar_ready &&
          window_offset(core_frame_req[1].ar.addr, WIN_OFS_STATUS))
        handed = cycle;
    end
    if (handed == 0) begin
      apb_hold = 0;
      tb_error("slot 0 handed over no STATUS read");
      return;
    end
    repeat (d - 2) @(posedge clk);
    apb_hold = 0;
    while (!item.done) @(posedge clk);
    if (repair_apb_at(REG_WIN_BASE, 1) != handed + d)
      tb_error($sformatf("WIN_BASE access phase in %0d, planned %0d", repair_apb_at(REG_WIN_BASE, 1),
                         handed + d));
    cycles(40);

    for (int c = 1; c < NUM_CORES; c++) expect_answer(c, 0, TAG_STATUS, AXI_RESP_OKAY, REPAIR_STATUS_TRIPLE_1);
    foreach (port_ar_taken[1][i])
      if (port_ar_taken[1][i].addr[AXI_ADDR_W-1:12] == WIN_BASE_RESET)
        tb_error($sformatf("WIN_BASE %0d cycles after the handover in %0d: window read %h presented to the interconnect in %0d",
                           d, handed, port_ar_taken[1][i].addr, port_ar_taken[1][i].at));
  end
endtask

// ------------------------------------------------------------------------------------------------
// WIN_BASE written while a free core's writes sit in the firewall stage. One write's address is
// in the window under the old base only, the other's under the new base only, and each is routed
// by the base of its own handover cycle.

localparam logic [11:0] REPAIR_UNKNOWN_OFFSET = 12'h100;

function automatic void repair_window_writes(int unsigned index);
  program_clear(index);
  program_set(index, 0, OP_DELAY, 40);
  program_set(index, 1, OP_WRITE, {REPAIR_NEW_BASE[27:0], REPAIR_UNKNOWN_OFFSET}, 0, 3, WO_TOGETHER);
  program_set(index, 2, OP_WRITE, {WIN_BASE_RESET, REPAIR_UNKNOWN_OFFSET}, 0, 2, WO_TOGETHER);
  program_set(index, 3, OP_FENCE);
endfunction

task automatic repair_window_run(int offset, ref longint signed first_delay, output bit good);
  int unsigned errors_before;
  longint unsigned released;
  longint unsigned planned;
  longint unsigned access;
  axi_addr_t addr[2];
  axi_addr_t old_window;
  axi_addr_t new_window;
  errors_before = error_count;
  repair_window_writes(PROG_TEST);
  repair_events_clear();
  boot(PROG_TEST, PROG_IDLE, PROG_IDLE, PROG_IDLE);
  released = reset_fell[0][reset_fell[0].size() - 1];
  old_window = {WIN_BASE_RESET, 12'h0};
  new_window = {REPAIR_NEW_BASE[27:0], 12'h0};
  if (first_delay >= 0) begin
    pdl_apb_item items[$];
    pdl_apb_item item;
    planned = longint'(released) + first_delay - longint'(offset);
    tb_info($sformatf("offset %0d: core 0 released in %0d, WIN_BASE planned in %0d", offset, released,
                      planned));
    item = new(REG_WIN_BASE, 1, REPAIR_NEW_BASE, 4'hF);
    items.push_back(item);
    repair_apb_burst(items, planned);
    access = repair_apb_at(REG_WIN_BASE, 1);
  end
  wait_until_idle(2000);
  cycles(10);

  if (core_aw_taken[0].size() != 2) begin
    tb_error($sformatf("offset %0d: core 0 handed over %0d writes, expected 2", offset,
                       core_aw_taken[0].size()));
    good = 0;
    return;
  end
  if (first_delay < 0) begin
    first_delay = longint'(core_aw_taken[0][0].at) - longint'(released);
    good = error_count == errors_before;
    return;
  end
  for (int w = 0; w < 2; w++) begin
    bit under_new;
    bit local_answer;
    bit at_port;
    under_new = core_aw_taken[0][w].at > access;
    addr[w] = core_aw_taken[0][w].addr;
    local_answer = under_new ? (addr[w][AXI_ADDR_W-1:12] == new_window[AXI_ADDR_W-1:12]) :
        (addr[w][AXI_ADDR_W-1:12] == old_window[AXI_ADDR_W-1:12]);
    at_port = 0;
    foreach (repair_port_aw[0][i]) if (repair_port_aw[0][i].addr == addr[w]) at_port = 1;
    if (at_port == local_answer)
      tb_error($sformatf("write to %h handed over in %0d, WIN_BASE access phase %0d: %s, expected %s",
                         addr[w], core_aw_taken[0][w].at, access,
                         at_port ? "sent to the interconnect" : "answered locally",
                         local_answer ? "a local answer" : "the interconnect"));
  end
  tb_info($sformatf("offset %0d: handovers %0d and %0d, WIN_BASE access phase %0d", offset,
                    core_aw_taken[0][0].at, core_aw_taken[0][1].at, access));
  good = error_count == errors_before;
endtask

task automatic test_fw_win_base_write();
  longint signed first_delay;
  bit good;
  first_delay = -1;
  repair_window_run(0, first_delay, good);
  if (!good) return;
  for (int offset = -3; offset <= 3; offset++) repair_window_run(offset, first_delay, good);
endtask

// ------------------------------------------------------------------------------------------------
// Nothing is presented to a core held in warm reset, which the scoreboard checks in every cycle,
// and a member's owed local write answer is dropped at the join's reset step

localparam int unsigned REPAIR_REQUEST_ID = 3;

task automatic repair_request_join(bit take_b);
  int unsigned waited;
  longint unsigned handed;
  longint unsigned left;
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_DELAY, 30);
  program_set(PROG_TEST, 1, OP_SET, SET_BREADY, 0);
  program_set(PROG_TEST, 2, OP_REQUEST, 2, 0, REPAIR_REQUEST_ID);
  program_set(PROG_TEST, 3, OP_WAIT_CALL);
  program_set(PROG_TEST, 4, OP_DELAY, 10);
  program_set(PROG_TEST, 5, OP_JOIN);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_WAIT_CALL);
  program_set(PROG_TEST + 1, 1, OP_JOIN);
  program_clear(PROG_TEST + 2);
  program_set(PROG_TEST + 2, 0, OP_DELAY, 100);
  boot(PROG_TEST, PROG_ENDLESS, PROG_TEST + 1, PROG_ENDLESS);
  reg_write(REG_ELIGIBLE, 32'h5);
  set_restore(PROG_TEST + 2);
  repair_events_clear();

  // The REQUEST write stays owed to core 0 while its program goes on to the JOIN read
  waited = 0;
  while (!(cores[0].pc == 2 && cores[0].phase == 1 && cores[0].outstanding() == 1 &&
           cores[0].writes.size() == 1) && waited < 400) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 400) begin
    tb_error("core 0 did not hand over its REQUEST write");
    return;
  end
  cores[0].next_op();

  // Core 0's JOIN read is the second arrival, so the acceptance is in the cycle after its
  // handover, and core 0 takes the B in the cycle after that
  handed = 0;
  waited = 0;
  while (handed == 0 && waited < 400) begin
    @(posedge clk);
    waited++;
    if (core_frame_req[0].ar_valid && frame_core_rsp[0].ar_ready &&
        window_offset(core_frame_req[0].ar.addr, WIN_OFS_JOIN))
      handed = cycle;
  end
  if (handed == 0) begin
    tb_error("core 0 handed over no JOIN read");
    return;
  end
  if (take_b) begin
    @(negedge clk);
    cores[0].bready_percent = 100;
    cycles(3);
    if (cores[0].answers.size() == 0 || cores[0].answers[0].tag != TAG_REQUEST ||
        cores[0].answers[0].when != handed + 2)
      tb_error($sformatf("core 0 did not take its REQUEST B in %0d", handed + 2));
  end

  // Nothing toward core 0 in its first cycles after the group's release
  wait_group(0, GROUP_LOCKED, 400);
  left = (reset_fell[0].size() != 0) ? reset_fell[0][reset_fell[0].size() - 1] : 0;
  foreach (cores[0].answers[i])
    if (cores[0].answers[i].when >= left)
      tb_error($sformatf("core 0 took a %s answer in %0d, after its release in %0d",
                         cores[0].answers[i].tag.name(), cores[0].answers[i].when, left));
  if (cores[0].unexpected != 0 || cores[2].unexpected != 0)
    tb_error($sformatf("cores 0 and 2 took %0d and %0d responses to nothing they issued",
                       cores[0].unexpected, cores[2].unexpected));
  cycles(20);
endtask

task automatic test_reset_quiet_request();
  repair_request_join(1);
endtask

task automatic test_reset_owed_answer();
  repair_request_join(0);
endtask

// Group warm reset of pair {0,3} while the leader is offered a STATUS answer. A first run
// measures the cycle the leader takes the answer, then the owner's request is raised at each
// offset around it.
task automatic repair_quiet_group_run(int offset, int unsigned rready, bit behind_slow,
                                      ref longint signed answer_delay, output bit good);
  int unsigned errors_before;
  longint unsigned released;
  longint unsigned request_at;
  errors_before = error_count;
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_SET, SET_RREADY, rready);
  program_set(PROG_TEST, 1, OP_DELAY, 30);
  if (behind_slow) program_set(PROG_TEST, 2, OP_READ, SLOW_BASE, 0, 2);
  else program_set(PROG_TEST, 2, OP_DELAY, 1);
  program_set(PROG_TEST, 3, OP_STATUS);
  program_set(PROG_TEST, 4, OP_DELAY, 200);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_DELAY, 100);
  port_config[0].slow_latency = 40;
  form_pair(4'b1001, PROG_TEST);
  released = reset_fell[0][reset_fell[0].size() - 1];
  plat_reset_vector[0] = program_vector(PROG_TEST + 1);
  if (answer_delay < 0) begin
    int unsigned waited;
    waited = 0;
    while (!(frame_core_rsp[0].r_valid && cores[0].reads.size() != 0) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    answer_delay = longint'(cycle) - longint'(released);
    cycles(10);
    good = error_count == errors_before;
    return;
  end
  request_at = longint'(released) + answer_delay + longint'(offset);
  while (cycle < request_at) @(negedge clk);
  plat_reset_req[0] = 1;
  cycles(3);
  @(negedge clk);
  plat_reset_req[0] = 0;
  wait_group(0, GROUP_LOCKED, 400);
  cycles(10);
  tb_info($sformatf("offset %0d: request high from %0d, STATUS offered from %0d, warm reset from %0d and %0d",
                    offset, request_at, longint'(released) + answer_delay,
                    tail_reset_rose[0][tail_reset_rose[0].size() - 1],
                    tail_reset_rose[3][tail_reset_rose[3].size() - 1]));
  if (cores[0].unexpected != 0 || cores[3].unexpected != 0)
    tb_error($sformatf("cores 0 and 3 took %0d and %0d responses to nothing they issued",
                       cores[0].unexpected, cores[3].unexpected));
  good = error_count == errors_before;
endtask

// The answer offered with RREADY high, held by RREADY low, and held behind a slow read, which
// keeps the group in its quiesce step
task automatic test_reset_quiet_group();
  int offsets[$] = '{-30, -20, -10, -6, -5, -4, -3, -2, -1, 0, 1, 2};
  longint signed answer_delay;
  bit good;
  for (int variant = 0; variant < 3; variant++) begin
    int unsigned rready;
    rready = (variant == 1) ? 0 : 100;
    answer_delay = -1;
    repair_quiet_group_run(0, rready, variant == 2, answer_delay, good);
    if (!good) return;
    foreach (offsets[i])
      if (variant == 2 || offsets[i] > -10)
        repair_quiet_group_run(offsets[i], rready, variant == 2, answer_delay, good);
  end
endtask

// ------------------------------------------------------------------------------------------------
// Each member is released in the cycle after its own handshake of the EXIT answer. The port
// owner holds RREADY low for the answer's first two cycles, the other members do the same in
// their own time, and one member's RREADY flips for one cycle.

// RREADY of a core low from cycle from for count cycles, set at the falling edges before
typedef enum int {
  REPAIR_TAKE_EARLY,
  REPAIR_MISS_DUE
} repair_rready_e;

task automatic repair_rready_low(int unsigned core, longint unsigned from, int unsigned count);
  fork
    begin
      while (cycle + 1 < from) @(negedge clk);
      cores[core].rready_percent = 0;
      while (cycle + 1 < from + count) @(negedge clk);
      cores[core].rready_percent = 100;
    end
  join_none
endtask

// Cycles in which a core was shown the EXIT answer's beat
longint unsigned repair_exit_shown[NUM_CORES][$];

always @(posedge clk)
  for (int c = 0; c < NUM_CORES; c++)
    if (frame_core_rsp[c].r_valid && frame_core_rsp[c].r.id == TAIL_EXIT_ID && frame_core_reset[c] !== 1'b1)
      repair_exit_shown[c].push_back(cycle);

// The tail program with a read of ID 1 presented in the cycle each member is released
function automatic void repair_release_program(int unsigned index);
  tail_program(index);
  program_set(index, 5, OP_EXIT, 0, 32'h4, TAIL_EXIT_ID);
  program_set(index, 6, OP_READ, DATA_BASE + 40'h200, 0, 1);
  program_set(index, 7, OP_DELAY, 10);
  program_set(index, 8, OP_FENCE);
endfunction

// Group idle in WFI, woken by an interrupt at the port owner, as the exit answer cases do
task automatic repair_wake(core_mask_t members, output longint unsigned wake);
  int port;
  int unsigned waited;
  port = -1;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (members[c]) port = c;
  repair_release_program(PROG_TEST);
  u_irq.quiet_all();
  if ($countones(members) == 2) form_pair(members, PROG_TEST);
  else form_triple(members, PROG_TEST);
  waited = 0;
  while (waited < 4000) begin
    bit ready;
    ready = 1;
    for (int c = 0; c < NUM_CORES; c++)
      if (members[c] && (cores[c].pc != TAIL_WFI_STEP || cores[c].outstanding() != 0)) ready = 0;
    if (ready) break;
    @(negedge clk);
    waited++;
  end
  if (waited >= 4000) tb_error("members did not reach their WFI step");
  cycles(8);
  events_clear();
  for (int c = 0; c < NUM_CORES; c++) tail_reset_rose[c].delete();
  u_irq.drive(0, port, 1, 0.2ns);
  waited = 0;
  while (meip_rose[port].size() == 0 && waited < 20) begin
    @(negedge clk);
    waited++;
  end
  wake = (meip_rose[port].size() != 0) ? meip_rose[port][0] : cycle;
  if (meip_rose[port].size() == 0) tb_error($sformatf("interrupt did not reach core %0d", port));
endtask

task automatic repair_measure(core_mask_t members, output longint signed answer_at);
  longint unsigned wake;
  int port;
  port = -1;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (members[c]) port = c;
  repair_wake(members, wake);
  wait_group(0, GROUP_NONE, 600);
  cycles(10);
  answer_at = longint'(tail_handshake(port)) - longint'(wake);
  if (tail_handshake(port) == 0) tb_error("measure: the port owner took no SUCCESS answer");
endtask

task automatic test_exit_release_handshake(core_mask_t members, int unsigned flipped, repair_rready_e mode);
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned a;
  longint unsigned flip_at;
  longint unsigned due;
  int slot_of[NUM_CORES];
  int size;
  int n;
  size = $countones(members);
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    slot_of[c] = -1;
    if (!members[c]) continue;
    slot_of[c] = (size == 2) ? 2 * n : n;
    n++;
  end
  // The interconnect answers the owner's read of its release cycle at once
  for (int c = 0; c < NUM_CORES; c++) begin
    port_config[c].set_all(READY_ALWAYS);
    port_config[c].min_latency = 1;
    port_config[c].max_latency = 1;
  end
  repair_measure(members, answer_at);
  repair_wake(members, wake);
  for (int c = 0; c < NUM_CORES; c++) repair_exit_shown[c].delete();
  a = longint'(wake) + answer_at;
  if (a < cycle + 4) tb_error($sformatf("answer in %0d too close to the wake-up", a));

  // Every member holds RREADY low for the answer's first two cycles in its own time
  for (int c = 0; c < NUM_CORES; c++) if (members[c]) repair_rready_low(c, a + slot_of[c], 2);
  due = a + slot_of[flipped] + 2;
  flip_at = (mode == REPAIR_TAKE_EARLY) ? a + slot_of[flipped] : due;
  inject(flipped, INJECT_RREADY, flip_at);

  for (int i = 0; i < 600 && !(model.group_state[0] inside {GROUP_NONE, GROUP_SAFE}); i++)
    @(negedge clk);
  cycles(40);

  for (int c = 0; c < NUM_CORES; c++) begin
    longint unsigned took;
    longint unsigned rose;
    logic [63:0] code;
    int count;
    bit held;
    if (!members[c]) continue;
    count = race_exit_answers(c, took, code);
    held = race_reset_rose(c, a, rose);
    tb_info($sformatf("core %0d: %0d EXIT answers, first %0d in %0d, held %b in %0d, answer due in %0d",
                      c, count, code, took, held, rose, a + slot_of[c] + 2));
    if (cores[c].unexpected != 0)
      tb_error($sformatf("core %0d took %0d R or B beats of no request of its own", c, cores[c].unexpected));
    if (count > 1) tb_error($sformatf("core %0d took %0d EXIT answers", c, count));
    if (count == 1) begin
      foreach (repair_exit_shown[c][i])
        if (repair_exit_shown[c][i] > took && repair_exit_shown[c][i] <= took + 8)
          tb_error($sformatf("core %0d took the EXIT answer in %0d and was shown it again in %0d",
                             c, took, repair_exit_shown[c][i]));
    end
    foreach (core_r_taken[c][i])
      if (core_r_taken[c][i].at > a && core_r_taken[c][i].id != TAIL_EXIT_ID &&
          (count == 0 || core_r_taken[c][i].at <= took))
        tb_error($sformatf("core %0d took an R beat with ID %0d in %0d before its EXIT answer",
                           c, core_r_taken[c][i].id, core_r_taken[c][i].at));
    if (c == flipped && mode == REPAIR_TAKE_EARLY) begin
      if (count != 1 || code != WIN_CODE_SUCCESS || took != flip_at)
        tb_error($sformatf("core %0d with RREADY high in %0d took %0d answers, first %0d in %0d",
                           c, flip_at, count, code, took));
      if (held) tb_error($sformatf("core %0d took the answer in %0d and was held in %0d", c, took, rose));
    end else if (c == flipped) begin
      // Taken in the judgment cycle and released, or held
      if (count == 1 && (code != WIN_CODE_SUCCESS || took != due + 1))
        tb_error($sformatf("core %0d with RREADY low in %0d took answer %0d in %0d", c, due, code,
                           took));
      if (count == 0 && !held)
        tb_error($sformatf("core %0d took no EXIT answer and was not held", c));
      if (count == 1 && held)
        tb_error($sformatf("core %0d took the answer in %0d and was held in %0d", c, took, rose));
    end else begin
      if (count != 1 || code != WIN_CODE_SUCCESS || took != a + slot_of[c] + 2)
        tb_error($sformatf("core %0d took %0d answers, first %0d in %0d, due SUCCESS in %0d", c,
                           count, code, took, a + slot_of[c] + 2));
      if (held) tb_error($sformatf("core %0d released in %0d was held in %0d", c, took + 1, rose));
    end
  end
  if (size == 3 && mode == REPAIR_TAKE_EARLY) begin
    reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
    reg_expect(REG_ISOLATED, 32'h0, 32'hF);
  end else if (size == 2) reg_expect(REG_ERR_STATUS, 32'(1 << ERR_MISMATCH));
endtask

// ------------------------------------------------------------------------------------------------
// Exit-tail outvote of a member that took the answer and was released: the pins light on the
// ports of the cores the group had in the cycle before the judgment

task automatic test_tail_outvote_released();
  core_mask_t members;
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned a;
  longint unsigned pins_at;
  longint unsigned took;
  longint unsigned rose;
  logic [63:0] code;
  members = 4'b0111;
  case_measure(members, answer_at);
  case_wake(members, wake);
  a = longint'(wake) + answer_at;
  repair_events_clear();

  // Member 1 takes the answer in a+1 and flips its halt output in its own cycle a-1, so it is
  // judged in a+2 and the pins show it in a+3
  inject(1, INJECT_HALTED, a - 1);
  pins_at = a + 3;
  wait_group(0, GROUP_NONE, 600);
  cycles(30);

  if (race_exit_answers(1, took, code) != 1 || code != WIN_CODE_SUCCESS || took != a + 1)
    tb_error($sformatf("core 1 took its answer in %0d, due in %0d", took, a + 1));
  if (race_reset_rose(1, a, rose)) tb_error($sformatf("released core 1 was held in %0d", rose));
  for (int p = 0; p < 3; p++) begin
    longint unsigned lit;
    lit = repair_integrity_from(p, a);
    if (p == 0 && lit != 0)
      tb_error($sformatf("integrity pins of port 0 show an error in %0d, its core was released in %0d",
                         lit, a + 1));
    if (p != 0 && lit != pins_at)
      tb_error($sformatf("integrity pins of port %0d show an error in %0d, expected %0d", p, lit,
                         pins_at));
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ERR_PORT, 32'h0000_0006);
  reg_expect(REG_ISOLATED, 32'h0, 32'hF);
endtask

// ------------------------------------------------------------------------------------------------
// A triple divergence driven just before the owner's warm reset request is judged and named

task automatic test_triple_outvote_warm_reset();
  longint unsigned u;
  longint unsigned lit;
  form_triple(4'b1110, PROG_LOCKED_ENDLESS);
  cycles(100);
  repair_events_clear();

  // Slot 1 flips its halt output in its cycle u, slot-0 cycle t = u-1, and the owner's request
  // is sampled in u+1
  u = cycle + 10;
  inject(2, INJECT_HALTED, u);
  while (cycle < u + 1) @(negedge clk);
  plat_reset_req[1] = 1;
  cycles(4);
  @(negedge clk);
  plat_reset_req[1] = 0;
  cycles(60);

  wait_group(0, GROUP_LOCKED, 400);
  lit = repair_integrity_from(2, u);
  if (lit != u + 4)
    tb_error($sformatf("integrity pins of port 2 show an error in %0d, expected ERR_OUTVOTE in %0d",
                       lit, u + 4));
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ERR_FIRST, 32'h8000_0200 | 32'(ERR_OUTVOTE));
  reg_expect(REG_ISOLATED, 32'h4, 32'hF);
  reg_expect(REG_GROUP0, 32'h0000_13A1, 32'h0000_33F7);
endtask

task automatic repair_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_exit_illegal_read_pair": test_exit_illegal_read(4'b0011);
    "top_exit_illegal_read_triple": test_exit_illegal_read(4'b0111);
    "top_err_first_rearm": test_err_first_rearm();
    "top_iso_release_selftest": test_iso_release_selftest();
    "top_cst_status_first_read": test_cst_status_first_read();
    "top_cst_start_drain": test_cst_start_drain();
    "top_triple_win_base_status": test_triple_win_base_status();
    "top_fw_win_base_write": test_fw_win_base_write();
    "top_reset_quiet_request": test_reset_quiet_request();
    "top_reset_quiet_group": test_reset_quiet_group();
    "top_reset_owed_answer": test_reset_owed_answer();
    "top_exit_release_checker_early": test_exit_release_handshake(4'b0011, 1, REPAIR_TAKE_EARLY);
    "top_exit_release_checker_late": test_exit_release_handshake(4'b0011, 1, REPAIR_MISS_DUE);
    "top_exit_release_triple_early": test_exit_release_handshake(4'b0111, 1, REPAIR_TAKE_EARLY);
    "top_tail_outvote_released": test_tail_outvote_released();
    "top_triple_outvote_warm_reset": test_triple_outvote_warm_reset();
    default: found = 0;
  endcase
endtask
