// Exit cases the specification decides: warm reset of a degraded triple, outvote of the last
// unreleased member, an EXIT retry right after a BUSY answer, and a comparator self-test against
// a held compare entry

localparam int unsigned CASE_EXIT_ID = 5;
localparam int unsigned CASE_RETRY_ID = 9;

// R beats shown to each core, first cycle of each
pin_event_t core_r_shown[NUM_CORES][$];
core_mask_t case_r_waiting;

always @(posedge clk) begin
  for (int c = 0; c < NUM_CORES; c++) begin
    if (frame_core_rsp[c].r_valid === 1'b1 && !case_r_waiting[c])
      core_r_shown[c].push_back(pin_event(0, frame_core_rsp[c].r.id, frame_core_rsp[c].r.data[63:0]));
    case_r_waiting[c] = frame_core_rsp[c].r_valid === 1'b1 && core_frame_req[c].r_ready !== 1'b1;
  end
end

// First cycle the EXIT answer was shown to a core since the wake-up
function automatic longint unsigned exit_shown_at(int unsigned core);
  foreach (core_r_shown[core][i]) if (core_r_shown[core][i].id == TAIL_EXIT_ID) return core_r_shown[core][i].at;
  return 0;
endfunction


// ---------------------------------------------------------------------------------------------
// The owner of a degraded triple was isolated, and its platform warm reset request still starts
// the group warm reset, because the group runs on its port under its hart ID

task automatic test_exit_warm_reset_isolated_owner();
  longint unsigned sampled;
  longint unsigned rose[NUM_CORES];
  logic [31:0] value;
  int unsigned waited;

  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 0, TF_MIXED);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_STATUS, 0, 0, 4);
  program_set(PROG_TEST + 1, 1, OP_TRAFFIC, 60, TF_MIXED);
  program_set(PROG_TEST + 1, 2, OP_FENCE);
  program_set(PROG_TEST + 1, 3, OP_EXIT, 0, 0, CASE_EXIT_ID);
  program_set(PROG_TEST + 1, 4, OP_TRAFFIC, 10, TF_MIXED);
  program_set(PROG_TEST + 1, 5, OP_FENCE);
  form_triple(4'b0111, PROG_TEST);
  cycles(60);

  // Owner outvoted: isolated, the group goes on as a voted pair on port 0
  inject(0, INJECT_HALTED, cycle + 3);
  wait_reset_state(0, 1'b1, 20);
  cycles(20);
  reg_expect(REG_GROUP0, 32'h0000_0361, 32'h0000_37F7);
  reg_expect(REG_ISOLATED, 32'h0000_0001, 32'h0000_0F0F);
  if (sm_view.locked[0] !== 1'b1) tb_error("port 0 lock dropped while it carries the group");

  // Request of the isolated owner, first sampled at the edge that ends cycle sampled
  @(negedge clk);
  plat_reset_vector[0] = program_vector(PROG_TEST + 1);
  plat_reset_req[0] <= 1;
  sampled = cycle;
  for (int c = 0; c < NUM_CORES; c++) rose[c] = 0;
  waited = 0;
  while (waited < 12) begin
    @(negedge clk);
    for (int c = 1; c <= 2; c++) if (rose[c] == 0 && frame_core_reset[c] === 1'b1) rose[c] = cycle;
    waited++;
  end
  plat_reset_req[0] <= 0;
  reg_read(REG_GROUP0, value);
  tb_info($sformatf("owner request sampled at the end of %0d, members 1 and 2 held from %0d and %0d",
                    sampled, rose[1], rose[2]));

  // As for a free core, the warm reset shows in the second cycle after the sampling edge at the
  // earliest, and the reaction has four more cycles
  for (int c = 1; c <= 2; c++)
    if (rose[c] == 0 || rose[c] < sampled + 2 || rose[c] > sampled + 6)
      tb_error($sformatf("member %0d warm reset rose in %0d, expected %0d to %0d after the request",
                         c, rose[c], sampled + 2, sampled + 6));
  if (value[2:0] inside {3'(GROUP_LOCKED), 3'(GROUP_NONE), 3'(GROUP_SAFE)}) begin
    tb_error($sformatf("GROUP0 %h: no group warm reset after the owner's request", value));
    return;
  end

  // Reset step and staggered release of slots 1 and 2 with the owner's vector and hart ID, the
  // isolated owner held throughout
  fork
    wait_group(0, GROUP_LOCKED, 400);
    begin
      for (int i = 0; i < 120; i++) begin
        @(negedge clk);
        if (frame_core_reset[0] !== 1'b1) begin
          tb_error("isolated owner left warm reset during the group warm reset");
          break;
        end
      end
    end
  join
  if (reset_fell[1].size() == 0 || reset_fell[2].size() == 0)
    tb_error("members 1 and 2 did not leave the group warm reset");
  else if (reset_fell[2][reset_fell[2].size() - 1] != reset_fell[1][reset_fell[1].size() - 1] + 1)
    tb_error($sformatf("slots 1 and 2 left warm reset in %0d and %0d, not one cycle apart",
                       reset_fell[1][reset_fell[1].size() - 1], reset_fell[2][reset_fell[2].size() - 1]));
  wait_answers(1, 1, 400);
  wait_answers(2, 1, 400);
  expect_answer(1, 0, TAG_STATUS, AXI_RESP_OKAY, 64'h0000_0000_0000_0310, 0);
  if (cores[1].answers[0].data[63:0] !== cores[2].answers[0].data[63:0])
    tb_error("members 1 and 2 read different STATUS words after the group warm reset");

  // The degraded triple leaves by an ordinary exit, and the owner comes back after it
  wait_group(0, GROUP_NONE, 20000);
  for (int c = 1; c <= 2; c++) begin
    logic [63:0] code;
    if (!took_exit_answer(c, code) || code != WIN_CODE_SUCCESS)
      tb_error($sformatf("core %0d did not leave the degraded triple with SUCCESS", c));
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  recover_isolated(4'b0001);
  wait_until_idle();
endtask

// ---------------------------------------------------------------------------------------------
// Full triple in its exit tail: slots 0 and 1 take the SUCCESS answer and are released, slot 2
// refuses the answer with a low RREADY, which the voter judges against the answer cycles of the
// others and outvotes after both were released. The member is isolated and the group dissolves.

task automatic test_exit_tail_last_outvoted(core_mask_t members);
  int core_of[MAX_SLOTS];
  int slot_of[NUM_CORES];
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned answer;
  longint unsigned pins_at;
  int last;
  int unsigned hold;
  bit good;
  bit ok;
  logic [31:0] value;
  error_limit = 100;
  race_slots(members, core_of, slot_of);
  last = core_of[2];
  hold = 12;

  // Measure the slot-0 answer cycle
  answer_at = 0;
  race_run(members, RACE_MEASURE, 0, 0, 0, INJECT_NONE, -1, answer_at, good);
  if (!good) return;

  race_wake(members, -1, "last outvoted", wake, ok);
  if (!ok) return;
  for (int c = 0; c < NUM_CORES; c++) core_r_shown[c].delete();
  answer = wake + answer_at;
  pins_at = answer + 5;

  // Slot 2 holds RREADY low from the cycle the answer is shown to it
  for (longint unsigned t = answer + 2; t < answer + 2 + hold; t++) begin
    while (cycle + 1 < t) @(negedge clk);
    if (cycle + 1 != t) tb_error($sformatf("RREADY flip for %0d scheduled too late", t));
    inject(last, INJECT_RREADY, t);
    @(negedge clk);
  end
  wait_group(0, GROUP_NONE, 200);
  cycles(20);
  race_armed = 0;

  // The stimulus landed: answer shown to slot 2 in its answer cycle and refused
  begin
    bit shown;
    shown = 0;
    foreach (core_r_taken[last][i])
      if (core_r_taken[last][i].id == TAIL_EXIT_ID)
        tb_error($sformatf("core %0d took the EXIT answer in %0d", last, core_r_taken[last][i].at));
    for (int c = 0; c < NUM_CORES; c++) begin
      longint unsigned at;
      logic [63:0] code;
      if (!members[c] || c == last) continue;
      if (race_exit_answers(c, at, code) != 1 || code != WIN_CODE_SUCCESS ||
          at != answer + slot_of[c])
        tb_error($sformatf("core %0d took the answer in %0d, due in %0d", c, at,
                           answer + slot_of[c]));
      if (race_reset_rose(c, wake, at))
        tb_error($sformatf("released core %0d was put back in warm reset in %0d", c, at));
    end
    if (exit_shown_at(last) != answer + 2)
      tb_error($sformatf("EXIT answer shown to core %0d in %0d, expected %0d", last,
                         exit_shown_at(last), answer + 2));
  end

  // Outvote of slot 2, shown in t+5 of its answer cycle, after slot 1's release in answer+2
  if (race_integrity_low[last] != pins_at)
    tb_error($sformatf("port %0d integrity pins show the error in %0d, expected %0d", last,
                       race_integrity_low[last], pins_at));
  begin
    longint unsigned rose;
    if (!race_reset_rose(last, wake, rose) || rose > pins_at + 3)
      tb_error($sformatf("core %0d not held by %0d (warm reset rose in %0d)", last, pins_at + 3, rose));
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ERR_FIRST, 32'h8000_0000 | (32'(last) << 8) | 32'(ERR_OUTVOTE));
  reg_read(REG_ERR_PORT, value);
  if (!value[last] || (value & ~32'(members)) != 0)
    tb_error($sformatf("ERR_PORT %h, expected bit %0d within %b", value, last, members));
  reg_expect(REG_ISOLATED, 32'(1 << last), 32'h0000_0F0F);
  reg_expect(REG_GROUP0, 32'h0, 32'h7);
  reg_read(REG_GROUP_STATUS, value);
  for (int c = 0; c < NUM_CORES; c++)
    if (value[8*c]) tb_error($sformatf("GROUP_STATUS %h: core %0d still a member", value, c));
  if (sm_view.locked != 4'b0000) tb_error($sformatf("lock pins %b after the group dissolved", sm_view.locked));
  if (frame_core_reset[last] !== 1'b1) tb_error($sformatf("core %0d is not held", last));

  // The isolated member comes back
  recover_isolated(core_mask_t'(1 << last));
  wait_until_idle();
endtask

// ---------------------------------------------------------------------------------------------
// EXIT retried in the cycle after each member took its BUSY answer: the retry is counted, and
// the group leaves with SUCCESS without waiting for its exit timer

task automatic test_exit_busy_retry_next(core_mask_t members);
  int core_of[MAX_SLOTS];
  int slot_of[NUM_CORES];
  longint unsigned busy_at[NUM_CORES];
  longint unsigned retry_at[NUM_CORES];
  int unsigned waited;
  logic [31:0] value;
  race_slots(members, core_of, slot_of);
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 30, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_READ, SLOW_BASE, 0, 3);
  program_set(PROG_TEST, 4, OP_EXIT, 0, 0, CASE_EXIT_ID);
  program_set(PROG_TEST, 5, OP_TRAFFIC, 10, TF_MIXED);
  program_set(PROG_TEST, 6, OP_FENCE);
  port_config[core_of[0]].slow_latency = 60;
  u_irq.quiet_all();
  if ($countones(members) == 2) form_pair(members, PROG_TEST);
  else form_triple(members, PROG_TEST);
  events_clear();
  for (int c = 0; c < NUM_CORES; c++) begin
    busy_at[c] = 0;
    retry_at[c] = 0;
  end

  // Each member's BUSY handshake, and a retry presented in the next cycle
  waited = 0;
  while (waited < 3000) begin
    bit all;
    @(negedge clk);
    waited++;
    all = 1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!members[c]) continue;
      if (busy_at[c] == 0 && frame_core_rsp[c].r_valid === 1'b1 && core_frame_req[c].r_ready === 1'b1 &&
          frame_core_rsp[c].r.id == CASE_EXIT_ID && frame_core_rsp[c].r.data[63:0] == WIN_CODE_BUSY) begin
        busy_at[c] = cycle;
        case (c)
          0: gen_core[0].u_core.schedule(INJECT_EXIT, cycle + 1);
          1: gen_core[1].u_core.schedule(INJECT_EXIT, cycle + 1);
          2: gen_core[2].u_core.schedule(INJECT_EXIT, cycle + 1);
          default: gen_core[3].u_core.schedule(INJECT_EXIT, cycle + 1);
        endcase
      end
      if (busy_at[c] == 0) all = 0;
    end
    if (all) break;
  end
  if (waited >= 3000) begin
    tb_error("members took no BUSY answer");
    return;
  end
  wait_group(0, GROUP_NONE, 2000);
  cycles(20);

  // The retries were handed over in the cycle after each BUSY handshake, and answered SUCCESS
  for (int c = 0; c < NUM_CORES; c++) begin
    bit success;
    if (!members[c]) continue;
    foreach (core_ar_taken[c][i])
      if (core_ar_taken[c][i].id == CASE_RETRY_ID && window_offset(core_ar_taken[c][i].addr, WIN_OFS_EXIT) &&
          retry_at[c] == 0)
        retry_at[c] = core_ar_taken[c][i].at;
    if (retry_at[c] != busy_at[c] + 1)
      tb_error($sformatf("core %0d: retry handed over in %0d, BUSY taken in %0d", c, retry_at[c],
                         busy_at[c]));
    if (busy_at[c] != busy_at[core_of[0]] + slot_of[c])
      tb_error($sformatf("core %0d took BUSY in %0d, slot 0 in %0d", c, busy_at[c],
                         busy_at[core_of[0]]));
    success = 0;
    foreach (core_r_taken[c][i])
      if (core_r_taken[c][i].id == CASE_RETRY_ID && core_r_taken[c][i].data == WIN_CODE_SUCCESS)
        success = 1;
    if (!success) tb_error($sformatf("core %0d: retry not answered SUCCESS", c));
    tb_info($sformatf("core %0d: BUSY taken in %0d, retry handed over in %0d", c, busy_at[c],
                      retry_at[c]));
  end
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_expect(REG_GROUP0, 32'h0, 32'h7);
  port_config[core_of[0]].slow_latency = 400;
  wait_until_idle();
endtask

// ---------------------------------------------------------------------------------------------
// A pair leader diverges two cycles before the answer, so the mismatch is judged in a+1, after
// the answer was decided. The leader leaves before the judgment, and the checker, due in a+2,
// takes its answer in the open window and is released. Both then join a new pair, which must
// show nothing of the old one.

task automatic test_dissolve_open_window();
  longint signed answer_at;
  core_mask_t isolated;
  core_mask_t released;
  bit good;
  int unsigned seed;
  inject_e kind;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  kind = seed[0] ? INJECT_WFI : INJECT_HALTED;
  answer_at = 0;
  race_run(4'b0101, RACE_MEASURE, 0, 0, 0, kind, -1, answer_at, good);
  if (!good) return;
  race_run(4'b0101, RACE_ONE, 0, 0, -2, kind, -1, answer_at, good);
  if (!good) return;

  isolated = 0;
  released = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    if (c != 0 && c != 2) continue;
    if (model.isolated[c]) isolated[c] = 1;
    else released[c] = 1;
  end
  if (!released[2]) begin
    tb_error("the checker was held, so no core was released in the open window");
    return;
  end
  tb_info($sformatf("released %b, isolated %b after the race", released, isolated));
  dissolve_programs(0);
  rejoin_after_dissolve(isolated, released, 0, 1);
endtask

// ---------------------------------------------------------------------------------------------
// A triple degraded to slots 0 and 1 still compares its answer cycles in the cycle after it
// dissolves, so a comparator self-test of its entry started in the dissolve cycle or the next
// is refused, and one started a cycle later runs

longint unsigned case_cst_access;

always @(posedge clk)
  if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_req.paddr == REG_CST_CTRL)
    case_cst_access = cycle;

task automatic test_exit_cst_held_entry();
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned dissolve_at;
  logic [31:0] status;
  bit good;
  bit ok;
  answer_at = 0;
  race_run(4'b0111, RACE_MEASURE, 0, 0, 0, INJECT_NONE, 2, answer_at, good);
  if (!good) return;
  for (int k = -1; k <= 2; k++) begin
    longint unsigned target;
    pdl_apb_item item;
    string label;
    label = $sformatf("START %0d cycles after the dissolve", k);
    race_wake(4'b0111, 2, label, wake, ok);
    if (!ok) return;

    // Slot 1 takes the answer one cycle after slot 0 and is released in the next
    dissolve_at = longint'(wake) + answer_at + 2;
    target = longint'(dissolve_at) + longint'(k);
    case_cst_access = 0;
    while (cycle + 2 < target) @(negedge clk);
    if (cycle + 2 != target) tb_error($sformatf("%s: START scheduled too late", label));
    #0.1ns;
    item = new(REG_CST_CTRL, 1, 32'h0000_0100, 4'hF);
    apb_queue.push_back(item);
    while (!item.done) @(posedge clk);
    wait_group(0, GROUP_NONE, 200);
    race_armed = 0;
    if (exit_release_cycle(1) != dissolve_at)
      tb_error($sformatf("%s: core 1 released in %0d, expected %0d", label, exit_release_cycle(1),
                         dissolve_at));
    if (case_cst_access != target)
      tb_error($sformatf("%s: access phase in %0d, expected %0d", label, case_cst_access, target));
    // Read past the model's settling time after the dissolve, so that it checks the value too
    cycles(8);
    reg_read(REG_CST_STATUS, status);
    if (k <= 1 && status[3:0] != 4'b1000)
      tb_error($sformatf("%s: CST_STATUS %h, expected refused", label, status));
    if (k > 1 && status[3:0] != 4'b0001)
      tb_error($sformatf("%s: CST_STATUS %h, expected busy", label, status));
    if (k > 1) begin
      cycles(720);
      reg_expect(REG_CST_STATUS, 32'h2, 32'hF);
    end
    reg_expect(REG_ERR_STATUS, 32'h0);
    tb_info($sformatf("%s: access phase in %0d, dissolve in %0d, CST_STATUS %h", label,
                      case_cst_access, dissolve_at, status));
  end
  wait_until_idle();
endtask

task automatic exit_case_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_exit_warm_reset_isolated_owner": test_exit_warm_reset_isolated_owner();
    "top_exit_tail_last_outvoted": test_exit_tail_last_outvoted(4'b0111);
    "top_exit_tail_last_outvoted_port1": test_exit_tail_last_outvoted(4'b1110);
    "top_exit_busy_retry_pair": test_exit_busy_retry_next(4'b0101);
    "top_exit_busy_retry_triple": test_exit_busy_retry_next(4'b0111);
    "top_dissolve_open_window": test_dissolve_open_window();
    "top_exit_cst_held_entry": test_exit_cst_held_entry();
    default: found = 0;
  endcase
endtask
