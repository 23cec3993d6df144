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
bit repair_quiet_check;
int unsigned repair_quiet_errors;

always @(posedge clk) begin
  if (rst_ni === 1'b1) begin
    if (apb_req.psel && apb_req.penable && apb_rsp.pready)
      repair_apb_seen.push_back('{cycle, apb_req.paddr, apb_req.pwrite,
                                  apb_req.pwrite ? apb_req.pwdata : apb_rsp.prdata});
    for (int c = 0; c < NUM_CORES; c++) begin
      if (frame_port_req[c].aw_valid && port_frame_rsp[c].aw_ready)
        repair_port_aw[c].push_back(pin_event(frame_port_req[c].aw.addr, frame_port_req[c].aw.id, 0));
      if (frame_sm_integrity[c] === 2'b00) repair_integrity_low[c].push_back(cycle);

      // No valid or ready toward a core held in warm reset
      if (repair_quiet_check && frame_core_reset[c] === 1'b1 &&
          (frame_core_rsp[c].aw_ready || frame_core_rsp[c].w_ready || frame_core_rsp[c].ar_ready ||
           frame_core_rsp[c].r_valid || frame_core_rsp[c].b_valid)) begin
        repair_quiet_errors++;
        if (repair_quiet_errors <= 8)
          tb_error($sformatf({"core %0d in warm reset sees AWREADY %b WREADY %b ARREADY %b ",
                              "RVALID %b (ID %0d) BVALID %b (ID %0d) in %0d"}, c,
                             frame_core_rsp[c].aw_ready, frame_core_rsp[c].w_ready,
                             frame_core_rsp[c].ar_ready, frame_core_rsp[c].r_valid,
                             frame_core_rsp[c].r.id, frame_core_rsp[c].b_valid,
                             frame_core_rsp[c].b.id, cycle));
      end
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
  items.push_back(new(waddr, 1, wdata, 4'hF));
  items.push_back(new(raddr, 0, 0, 0));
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
  repair_cst_wait(32'h2);
  wait_group(0, GROUP_LOCKED, 2000);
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
    default: found = 0;
  endcase
endtask
