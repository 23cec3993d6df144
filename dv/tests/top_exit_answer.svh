// Exit answer cases: outvotes and warm resets against the decision, BUSY retries, RREADY and late stores

localparam int unsigned CASE_SLOW_LATENCY = 27;

// Group formed with the tail program, idle in WFI and woken by an interrupt, so that its EXIT
// answer lands at a fixed offset from the wake-up
task automatic case_wake(core_mask_t members, output longint unsigned wake);
  int port;
  int unsigned waited;
  port = -1;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (members[c]) port = c;
  tail_program(PROG_TEST);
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

// Cycle of the port owner's SUCCESS handshake without any flip, as an offset from the wake-up
task automatic case_measure(core_mask_t members, output longint signed answer_at);
  longint unsigned wake;
  int port;
  port = -1;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (members[c]) port = c;
  case_wake(members, wake);
  wait_group(0, GROUP_NONE, 600);
  cycles(10);
  answer_at = longint'(tail_handshake(port)) - longint'(wake);
  if (tail_handshake(port) == 0) tb_error("measure: the port owner took no SUCCESS answer");
  tb_info($sformatf("measure: SUCCESS taken %0d cycles after the wake-up", answer_at));
endtask

// Full triple of cores 0 to 2. The member of slot flips its WFI output at slot-0 time a+offset,
// where a is the SUCCESS handshake of slot 0. The voter judges it in a+offset+4, so offset -4
// is judged in a and -3 in a+1. The member may still take its answer in its usual cycle but
// is never released: it ends isolated and held, and the other two leave with SUCCESS in their
// usual cycles.
task automatic test_exit_outvote(int unsigned slot, int offset);
  core_mask_t members;
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned answer;
  longint unsigned flip_at;
  longint unsigned pins_at;
  logic [31:0] value;
  members = 4'b0111;
  case_measure(members, answer_at);

  case_wake(members, wake);
  answer = longint'(wake) + answer_at;
  flip_at = longint'(answer) + offset;
  pins_at = flip_at + 5;
  if (flip_at + slot < cycle + 2) tb_error($sformatf("flip at %0d scheduled too late", flip_at));
  inject(slot, INJECT_WFI, flip_at + slot);
  wait_group(0, GROUP_NONE, 600);
  cycles(30);

  for (int c = 0; c < 3; c++) begin
    longint unsigned at;
    longint unsigned rose;
    logic [63:0] code;
    int count;
    count = race_exit_answers(c, at, code);
    if (c == slot) begin
      if (count > 1 || (count == 1 && at != answer + c))
        tb_error($sformatf("outvoted core %0d took %0d EXIT answers, first in %0d, due in %0d", c,
                           count, at, answer + c));
      if (!race_reset_rose(c, wake, rose) || rose > pins_at + 3)
        tb_error($sformatf("outvoted core %0d not held by %0d", c, pins_at + 3));
      if (frame_core_reset[c] !== 1'b1)
        tb_error($sformatf("outvoted core %0d left warm reset after its group dissolved", c));
    end else begin
      if (count != 1 || code != WIN_CODE_SUCCESS || at != answer + c)
        tb_error($sformatf("core %0d took %0d answers, first %0d in %0d, due SUCCESS in %0d", c,
                           count, code, at, answer + c));
      if (race_reset_rose(c, wake, rose))
        tb_error($sformatf("core %0d released in %0d was put in warm reset in %0d", c, at + 1,
                           rose));
    end
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_OUTVOTE));
  reg_expect(REG_ERR_FIRST, 32'h8000_0000 | (32'(slot) << 8) | 32'(ERR_OUTVOTE));
  reg_expect(REG_GROUP0, 32'h0, 32'h7);
  reg_expect(REG_ISOLATED, 32'(1 << slot), 32'hF);

  // Its port carries no group any more, so the core comes back through ISO_RELEASE
  reg_write(REG_ISO_RELEASE, 32'(1 << slot));
  cycles(6);
  reg_read(REG_ISOLATED, value);
  if (value[slot]) tb_error($sformatf("ISO_RELEASE of core %0d refused after the dissolve", slot));
endtask

// Pair of cores 0 and 2 with TIMER_EXIT at its minimum. The EXIT reads wait behind a slow read,
// are answered BUSY, and the leader reads EXIT again in the cycle after the BUSY handshake. The
// wait is shorter than the limit, so the retried exit must complete without ERR_TIMER_EXIT.
task automatic test_exit_busy_retry_timer();
  longint unsigned first_read;
  longint unsigned busy_at;
  longint unsigned retry_at;
  longint unsigned last_release;
  int unsigned seen;
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_STATUS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  program_set(PROG_TEST, 3, OP_SET, SET_RREADY, 100);
  program_set(PROG_TEST, 4, OP_DELAY, 40);
  program_set(PROG_TEST, 5, OP_READ, SLOW_BASE, 0, 3);
  program_set(PROG_TEST, 6, OP_EXIT, 0, EXIT_RETRY_AT_ONCE, TAIL_EXIT_ID);
  program_set(PROG_TEST, 7, OP_STATUS);
  program_set(PROG_TEST, 8, OP_FENCE);
  port_config[0].slow_latency = CASE_SLOW_LATENCY;
  form_pair(4'b0101, PROG_TEST);
  reg_write(REG_TIMER_EXIT, 32'd0);
  events_clear();
  wait_group(0, GROUP_NONE, 2000);
  cycles(20);
  port_config[0].slow_latency = 400;

  expect_answer(0, 1, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_BUSY);
  expect_answer(0, 2, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_SUCCESS);
  expect_answer(2, 1, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_BUSY);
  expect_answer(2, 2, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_SUCCESS);
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_expect(REG_GROUP0, 32'h0, 32'h7);

  // The case must be hit: retry in b+1, BUSY wait below the limit, whole exit above it
  first_read = 0;
  retry_at = 0;
  seen = 0;
  foreach (core_ar_taken[0][i])
    if (window_offset(core_ar_taken[0][i].addr, WIN_OFS_EXIT)) begin
      if (seen == 0) first_read = core_ar_taken[0][i].at;
      else if (seen == 1) retry_at = core_ar_taken[0][i].at;
      seen++;
    end
  busy_at = (cores[0].answers.size() > 1) ? cores[0].answers[1].when : 0;
  last_release = exit_release_cycle(2);
  tb_info($sformatf("first EXIT %0d, BUSY taken %0d, retry %0d, checker released %0d", first_read,
                    busy_at, retry_at, last_release));
  if (seen != 2 || retry_at != busy_at + 1)
    tb_error($sformatf("case not hit: %0d EXIT reads, retry in %0d after BUSY in %0d", seen,
                       retry_at, busy_at));
  if (busy_at - first_read >= 32 || last_release - first_read < 33)
    tb_error($sformatf("case not hit: BUSY wait %0d, whole exit %0d cycles", busy_at - first_read,
                       last_release - first_read));
endtask

// Pair of cores 0 and 2. The leader holds RREADY low when its SUCCESS answer is first presented
// (cycle p) and takes it about five cycles later. A leader divergence judged between p and the
// handshake comes after the answer was decided in p, so the beat stays presented and the leader
// takes it, while the checker is released or held. Once presented, the beat must stay until
// its handshake or a warm reset of the leader.
task automatic test_exit_leader_rready();
  core_mask_t members;
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned present_at;
  longint unsigned flip_at;
  longint unsigned took_at;
  logic [63:0] code;
  bit presented;
  members = 4'b0101;
  case_measure(members, answer_at);

  case_wake(members, wake);
  present_at = longint'(wake) + answer_at;
  fork
    begin
      // Same RREADY on both members, the checker two cycles behind
      while (cycle < present_at - 2) @(negedge clk);
      cores[0].rready_percent = 0;
      cycles(2);
      cores[2].rready_percent = 0;
      cycles(3);
      cores[0].rready_percent = 100;
      cycles(2);
      cores[2].rready_percent = 100;
    end
    begin
      // Presented beat held until taken or reset
      presented = 0;
      for (int i = 0; i < 40; i++) begin
        @(posedge clk);
        #0.1ns;
        if (frame_core_rsp[0].r_valid && frame_core_rsp[0].r.id == TAIL_EXIT_ID) presented = 1;
        else if (presented && frame_core_reset[0] !== 1'b1)
          tb_error($sformatf("EXIT answer withdrawn from core 0 in %0d before its handshake",
                             cycle));
        if (presented && core_frame_req[0].r_ready) presented = 0;
      end
    end
  join_none
  flip_at = present_at - 1;
  inject(0, INJECT_WFI, flip_at);

  // The checker, due after the judgment, is released or held in the safe state
  for (int i = 0; i < 600 && !(model.group_state[0] inside {GROUP_NONE, GROUP_SAFE}); i++)
    @(negedge clk);
  cycles(40);

  if (race_exit_answers(0, took_at, code) != 1 || code != WIN_CODE_SUCCESS)
    tb_error("leader took no SUCCESS answer that was presented before the judgment");
  else if (took_at <= present_at)
    tb_error($sformatf("case not hit: leader took the answer in %0d, presented in %0d", took_at,
                       present_at));
  else if (took_at < flip_at + 3)
    tb_error($sformatf("case not hit: handshake %0d before the judgment %0d", took_at,
                       flip_at + 3));
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_MISMATCH));
endtask

// Pair of cores 0 and 2. The owner's platform warm reset request is raised at offset d from the
// SUCCESS handshake a, for d from -2 to 1. Each run must end one way or the other: the group warm
// reset wins (neither member takes an answer and the checker is held), or the exit wins (both
// take SUCCESS in their cycles and the checker is never held). Once the exit wins at some
// offset, it must win at every later one.
task automatic test_exit_owner_reset();
  core_mask_t members;
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned answer;
  bit exit_won;
  string outcomes;
  members = 4'b0101;
  error_limit = 400;
  case_measure(members, answer_at);
  exit_won = 0;
  outcomes = "";
  for (int d = -2; d <= 1; d++) begin
    longint unsigned at0;
    longint unsigned at2;
    longint unsigned rose;
    bit held2;
    case_wake(members, wake);
    answer = longint'(wake) + answer_at;
    while (longint'(cycle) < longint'(answer) + d) @(negedge clk);
    platform_reset(0, 6);
    for (int i = 0; i < 300 && !(model.group_state[0] inside {GROUP_NONE, GROUP_LOCKED}); i++)
      @(negedge clk);
    cycles(40);
    at0 = tail_handshake(0);
    at2 = tail_handshake(2);
    held2 = race_reset_rose(2, wake, rose);
    if (held2 && at0 == 0 && at2 == 0) begin
      if (exit_won)
        tb_error($sformatf("offset %0d: group warm reset won after the exit won earlier", d));
      outcomes = {outcomes, $sformatf(" %0d:reset", d)};
    end else if (!held2 && at0 == answer && at2 == answer + 2) begin
      exit_won = 1;
      outcomes = {outcomes, $sformatf(" %0d:exit", d)};
    end else begin
      tb_error($sformatf({"offset %0d: mixed outcome, SUCCESS taken by the leader in %0d and ",
                          "the checker in %0d, checker held %b, a in %0d"}, d, at0, at2, held2,
                         answer));
      outcomes = {outcomes, $sformatf(" %0d:mixed", d)};
    end
  end
  tb_info($sformatf("outcomes by offset:%s", outcomes));
endtask

// Pair of cores 0 and 2, then a triple of cores 0 to 2, whose members present a store d cycles
// after their EXIT read, so that some of them meet the cycles between the SUCCESS code and the
// answer. Every store a member hands over must complete at that member, whether the exit is
// answered BUSY ("b" in the log, the store is then taken before the retried EXIT read) or the
// store waits until the member is free. The group's request readys are low from the cycle after
// the SUCCESS code to each member's release, and a pair's from the cycle after its EXIT read, so
// the store must not be taken from then up to the member's answer. For a triple we check the
// cycle before the answer and the answer's own cycle.
task automatic late_store_group(core_mask_t members, int unsigned last_delay, ref string placed);
  for (int d = 1; d <= last_delay; d++) begin
    program_clear(PROG_TEST);
    program_set(PROG_TEST, 0, OP_STATUS);
    program_set(PROG_TEST, 1, OP_TRAFFIC, 20, TF_MIXED);
    program_set(PROG_TEST, 2, OP_FENCE);
    program_set(PROG_TEST, 3, OP_SET, SET_RREADY, 100);
    program_set(PROG_TEST, 4, OP_EXIT, 0, EXIT_LATE_WRITE, TAIL_EXIT_ID, d);
    program_set(PROG_TEST, 5, OP_FENCE);
    program_set(PROG_TEST, 6, OP_STATUS);
    if ($countones(members) == 2) form_pair(members, PROG_TEST);
    else form_triple(members, PROG_TEST);
    events_clear();
    for (int i = 0; i < 3000 && !(model.group_state[0] inside {GROUP_NONE, GROUP_SAFE}); i++)
      @(negedge clk);
    cycles(200);
    placed = {placed, $sformatf(" %0d:", d)};
    for (int c = 0; c < NUM_CORES; c++) begin
      longint unsigned first_exit_at;
      longint unsigned exit_at;
      longint unsigned answer_at;
      longint unsigned store_at;
      longint unsigned closed_from;
      if (!members[c]) continue;
      answer_at = 0;
      foreach (core_r_taken[c][i])
        if (core_r_taken[c][i].id == TAIL_EXIT_ID && core_r_taken[c][i].data == WIN_CODE_SUCCESS &&
            answer_at == 0)
          answer_at = core_r_taken[c][i].at;
      first_exit_at = 0;
      exit_at = 0;
      foreach (core_ar_taken[c][i])
        if (window_offset(core_ar_taken[c][i].addr, WIN_OFS_EXIT) &&
            core_ar_taken[c][i].at < answer_at) begin
          if (first_exit_at == 0) first_exit_at = core_ar_taken[c][i].at;
          exit_at = core_ar_taken[c][i].at;
        end
      store_at = 0;
      foreach (core_aw_taken[c][i])
        if (core_aw_taken[c][i].at > first_exit_at && store_at == 0)
          store_at = core_aw_taken[c][i].at;
      closed_from = ($countones(members) == 2) ? exit_at + 1 : answer_at - 1;
      placed = {placed, $sformatf("%0d", longint'(store_at) - longint'(first_exit_at)),
                (exit_at != first_exit_at) ? "b" : "",
                (c == NUM_CORES - 1 || (members >> (c + 1)) == '0) ? "" : "/"};
      if (answer_at == 0 || exit_at == 0 || store_at == 0)
        tb_error($sformatf("delay %0d: core %0d has no SUCCESS answer, EXIT read or store", d, c));
      else if (store_at >= closed_from && store_at <= answer_at)
        tb_error($sformatf("delay %0d: core %0d handed its store over in %0d, between %0d and its answer in %0d",
                           d, c, store_at, closed_from, answer_at));
      if (cores[c].outstanding() != 0 || cores[c].pc != 7)
        tb_error($sformatf("delay %0d: core %0d stopped at step %0d with %0d transfers open", d, c,
                           cores[c].pc, cores[c].outstanding()));
    end
  end
endtask

task automatic test_exit_late_store();
  string placed;
  placed = "";
  late_store_group(4'b0101, 5, placed);
  tb_info($sformatf("pair store handshake after the EXIT read, by delay:%s", placed));
  placed = "";
  late_store_group(4'b0111, 9, placed);
  tb_info($sformatf("triple store handshake after the EXIT read, by delay:%s", placed));
endtask

// The case below forces a net inside the compare matrix, so a netlist run leaves it out
`ifndef PDL_NETLIST
// Pair of cores 0 and 2. The code pair of their compare entry is forced to an invalid code in
// the leader's SUCCESS handshake cycle a, so the code error is judged in a and must win: no member
// takes the answer, and both are held in the safe state.
task automatic test_exit_cmp_code_decision();
  core_mask_t members;
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned answer;
  longint unsigned rose;
  members = 4'b0101;
  case_measure(members, answer_at);
  case_wake(members, wake);
  answer = longint'(wake) + answer_at;
  while (longint'(cycle) < longint'(answer)) @(negedge clk);
  model.internal_fault(ERR_CMP_CODE, members, answer, answer + 5);
  $assertoff(0, pdl_frame_tb.u_frame);
  forced_code = ~`PDL_NET_CMP_PAIR(1);
  force `PDL_NET_CMP_PAIR(1) = forced_code;
  @(negedge clk);
  release `PDL_NET_CMP_PAIR(1);
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
  wait_group(0, GROUP_SAFE, 100);
  cycles(10);
  for (int c = 0; c < NUM_CORES; c += 2) begin
    if (tail_handshake(c) != 0)
      tb_error($sformatf("core %0d took SUCCESS in %0d against a code error judged in %0d", c,
                         tail_handshake(c), answer));
    if (!race_reset_rose(c, wake, rose) || rose > answer + 4)
      tb_error($sformatf("core %0d not held by %0d", c, answer + 4));
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CMP_CODE));
  reg_expect(REG_ERR_FIRST, error_record(ERR_CMP_CODE, 0));
  recover(0, members, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// The same code error in the decision cycle a, with one rail of the answer hold stuck where
// port 0 reads it, from a for HOLD_RAIL_CYCLES cycles. The port holds if either rail asks, so
// no member takes SUCCESS. The rails agree in a stuck cycle, at the latest once the group's safe
// state lets the fault-free hold fall, and port 0 raises ERR_CTRL_COPY, which lights every
// integrity pin.
localparam int unsigned HOLD_RAIL_CYCLES = 16;

task automatic test_exit_hold_rail(bit complement, bit value);
  core_mask_t members;
  longint signed answer_at;
  longint unsigned wake;
  longint unsigned answer;
  longint unsigned rose;
  longint unsigned copy_seen;
  string rail;
  members = 4'b0101;
  rail = $sformatf("%s rail stuck at %0d", complement ? "complement" : "true", value);
  case_measure(members, answer_at);
  case_wake(members, wake);
  answer = longint'(wake) + answer_at;
  while (longint'(cycle) < longint'(answer)) @(negedge clk);
  model.internal_fault(ERR_CMP_CODE, members, answer, answer + 5);
  model.internal_fault(ERR_CTRL_COPY, 4'b0001, answer + 1, answer + HOLD_RAIL_CYCLES + 2);
  $assertoff(0, pdl_frame_tb.u_frame);
  forced_code = ~`PDL_NET_CMP_PAIR(1);
  force `PDL_NET_CMP_PAIR(1) = forced_code;
  if (complement) force `PDL_NET_PORT_HOLD_N(0) = value;
  else force `PDL_NET_PORT_HOLD(0) = value;
  @(negedge clk);
  release `PDL_NET_CMP_PAIR(1);
  copy_seen = 0;
  for (int unsigned k = 1; k < HOLD_RAIL_CYCLES; k++) begin
    if (copy_seen == 0 && frame_sm_integrity[1] === 2'b00 && frame_sm_integrity[3] === 2'b00)
      copy_seen = cycle;
    @(negedge clk);
  end
  if (complement) release `PDL_NET_PORT_HOLD_N(0);
  else release `PDL_NET_PORT_HOLD(0);
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
  if (copy_seen == 0)
    tb_error($sformatf("%s: ports 1 and 3 showed no integrity error while it was stuck", rail));
  else tb_info($sformatf("%s: decision cycle %0d, integrity pins of ports 1 and 3 low in %0d",
                         rail, answer, copy_seen));
  wait_group(0, GROUP_SAFE, 100);
  cycles(10);
  for (int c = 0; c < NUM_CORES; c += 2) begin
    if (tail_handshake(c) != 0)
      tb_error($sformatf("%s: core %0d took SUCCESS in %0d against a code error judged in %0d",
                         rail, c, tail_handshake(c), answer));
    if (!race_reset_rose(c, wake, rose) || rose > answer + 4)
      tb_error($sformatf("%s: core %0d not held by %0d", rail, c, answer + 4));
  end
  reg_expect(REG_ERR_STATUS, 32'((1 << ERR_CMP_CODE) | (1 << ERR_CTRL_COPY)));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CMP_CODE, 0));
  recover(0, members, PROG_SELFTEST_OK);
  wait_until_idle();
endtask
`endif

task automatic exit_answer_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_exit_outvote_decision_slot0": test_exit_outvote(0, -4);
    "top_exit_outvote_decision_slot2": test_exit_outvote(2, -4);
    "top_exit_outvote_last_member": test_exit_outvote(2, -3);
    "top_exit_busy_retry_timer": test_exit_busy_retry_timer();
    "top_exit_leader_rready": test_exit_leader_rready();
    "top_exit_owner_reset": test_exit_owner_reset();
    "top_exit_late_store": test_exit_late_store();
`ifndef PDL_NETLIST
    "top_exit_cmp_code_decision": test_exit_cmp_code_decision();
    "top_exit_hold_true_stuck0": test_exit_hold_rail(0, 0);
    "top_exit_hold_true_stuck1": test_exit_hold_rail(0, 1);
    "top_exit_hold_comp_stuck0": test_exit_hold_rail(1, 0);
    "top_exit_hold_comp_stuck1": test_exit_hold_rail(1, 1);
`endif
    default: found = 0;
  endcase
endtask
