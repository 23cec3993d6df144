// Errors racing the exit answer, and groups dissolving under a waiting EXIT read

// Offsets d of a flip at slot-0 time a+d, where a is the cycle slot 0 is shown the EXIT answer
localparam int RACE_FIRST = -8;
localparam int RACE_LAST = 4;

typedef enum int {
  RACE_MEASURE,
  RACE_ONE,
  RACE_TWO
} race_mode_e;

// RREADY of the members around the answer: always high, low on random cycles drawn by the test,
// or low for a few cycles from the cycle the answer is first shown
typedef enum int {
  RACE_READY_HIGH,
  RACE_READY_RANDOM,
  RACE_READY_HELD
} race_ready_e;

race_ready_e race_ready = RACE_READY_HIGH;
// RREADY mask of the next run, bit 0 falling in the mask step's output cycle, and the cycles
// the answer is then held from the decision
bit [63:0] race_mask;
int unsigned race_hold;

// First cycle each pin pair shows an error after the wake-up, first cycle the EXIT answer is
// shown to each core, a cycle the shown answer was withdrawn without a warm reset, and the
// cycles a core saw a request ready high
bit race_armed;
longint unsigned race_integrity_low[NUM_CORES];
longint unsigned race_availability_low[NUM_CORES];
longint unsigned race_shown[NUM_CORES];
longint unsigned race_withdrawn[NUM_CORES];
longint unsigned race_ready_high[NUM_CORES][$];
core_mask_t race_waiting;

always @(posedge clk) begin
  if (race_armed) begin
    for (int p = 0; p < NUM_CORES; p++) begin
      axi_rsp_t rsp;
      rsp = frame_core_rsp[p];
      if (race_integrity_low[p] == 0 && frame_sm_integrity[p] === 2'b00) race_integrity_low[p] = cycle;
      if (race_availability_low[p] == 0 && frame_sm_availability[p] === 2'b00)
        race_availability_low[p] = cycle;
      if (race_shown[p] == 0 && rsp.r_valid === 1'b1 && rsp.r.id == TAIL_EXIT_ID) race_shown[p] = cycle;
      if (race_waiting[p] && rsp.r_valid !== 1'b1 && frame_core_reset[p] !== 1'b1 &&
          race_withdrawn[p] == 0)
        race_withdrawn[p] = cycle;
      race_waiting[p] = rsp.r_valid === 1'b1 && rsp.r.id == TAIL_EXIT_ID &&
          core_frame_req[p].r_ready !== 1'b1;
      if (rsp.ar_ready === 1'b1 || rsp.aw_ready === 1'b1 || rsp.w_ready === 1'b1)
        race_ready_high[p].push_back(cycle);
    end
  end
end

// The tail program with the RREADY mask step after the WFI step. The step and the shorter
// delay behind it leave the EXIT read in its cycle.
function automatic void race_program(int unsigned index);
  tail_program(index);
  if (race_ready == RACE_READY_HIGH) return;
  for (int i = PROGRAM_LEN - 1; i > TAIL_WFI_STEP + 1; i--)
    program_rom[index][i] = program_rom[index][i-1];
  program_set(index, TAIL_WFI_STEP + 1, OP_SET, SET_RREADY_MASK, race_mask[31:0],
              race_mask[63:32]);
  program_set(index, TAIL_WFI_STEP + 2, OP_DELAY, 5);
endfunction

// Cycles RREADY stays low from bit index on
function automatic int unsigned race_low_run(bit [63:0] mask, longint signed index);
  int unsigned run;
  run = 0;
  while (index >= 0 && index < 64 && mask[6'(index)]) begin
    run++;
    index++;
  end
  return run;
endfunction

// EXIT answers a core took since it last left warm reset
function automatic int race_exit_answers(int unsigned core, output longint unsigned at,
                                         output logic [63:0] code);
  int count;
  count = 0;
  at = 0;
  code = '1;
  foreach (cores[core].answers[i]) begin
    if (cores[core].answers[i].tag != TAG_EXIT) continue;
    if (count == 0) begin
      at = cores[core].answers[i].when;
      code = cores[core].answers[i].data[63:0];
    end
    count++;
  end
  return count;
endfunction

function automatic bit race_reset_rose(int unsigned core, longint unsigned after,
                                       output longint unsigned at);
  at = 0;
  foreach (tail_reset_rose[core][i])
    if (tail_reset_rose[core][i] > after) begin
      at = tail_reset_rose[core][i];
      return 1;
    end
  return 0;
endfunction

// Slots of the members, in core-index order
function automatic void race_slots(core_mask_t members, output int core_of[MAX_SLOTS],
                                   output int slot_of[NUM_CORES]);
  int unsigned size;
  int n;
  size = $countones(members);
  for (int k = 0; k < MAX_SLOTS; k++) core_of[k] = -1;
  n = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    slot_of[c] = -1;
    if (!members[c]) continue;
    slot_of[c] = (size == 2) ? 2 * n : n;
    core_of[slot_of[c]] = c;
    n++;
  end
endfunction

// Group formed (and degraded by an outvote of outvoted_slot unless that is negative), idle in
// its WFI step, then woken by an interrupt on its port. wake is the slot-0 time at which the
// interrupt reaches the members, and the error registers are clear from the wake-up on.
task automatic race_wake(core_mask_t members, int outvoted_slot, string label,
                         output longint unsigned wake, output bit ok);
  int core_of[MAX_SLOTS];
  int slot_of[NUM_CORES];
  core_mask_t live;
  int first;
  int port;
  int unsigned waited;
  race_slots(members, core_of, slot_of);
  port = core_of[0];
  live = members;
  if (outvoted_slot >= 0) live[core_of[outvoted_slot]] = 0;
  first = -1;
  for (int k = MAX_SLOTS - 1; k >= 0; k--) if (core_of[k] >= 0 && live[core_of[k]]) first = core_of[k];
  ok = 0;
  wake = 0;

  race_program(PROG_TEST);
  u_irq.quiet_all();
  if ($countones(members) == 2) form_pair(members, PROG_TEST);
  else form_triple(members, PROG_TEST);
  if (outvoted_slot >= 0) begin
    inject(core_of[outvoted_slot], INJECT_WFI, cycle + 3);
    cycles(40);
    if (!model.group_degraded[0] || model.group_state[0] != GROUP_LOCKED ||
        !model.isolated[core_of[outvoted_slot]])
      tb_error($sformatf("%s: slot %0d was not outvoted", label, outvoted_slot));
    reg_write(REG_ERR_PORT, 32'h0000_0F0F);
    reg_write(REG_ERR_STATUS, 32'h007F_FFFE);
    reg_write(REG_ERR_FIRST, 32'h8000_0000);
  end

  // Every live member idle and waiting for the interrupt
  waited = 0;
  while (waited < 4000) begin
    bit ready;
    ready = 1;
    for (int c = 0; c < NUM_CORES; c++)
      if (live[c] && (cores[c].pc != TAIL_WFI_STEP || cores[c].outstanding() != 0)) ready = 0;
    if (ready) break;
    @(negedge clk);
    waited++;
  end
  if (waited >= 4000) tb_error($sformatf("%s: members did not reach their WFI step", label));
  cycles(8);

  // Wake-up
  events_clear();
  for (int c = 0; c < NUM_CORES; c++) begin
    tail_reset_rose[c].delete();
    race_integrity_low[c] = 0;
    race_availability_low[c] = 0;
    race_shown[c] = 0;
    race_withdrawn[c] = 0;
    race_ready_high[c].delete();
  end
  race_waiting = 0;
  race_armed = 1;
  u_irq.drive(0, port, 1, 0.2ns);
  waited = 0;
  while (meip_rose[first].size() == 0 && waited < 20) begin
    @(negedge clk);
    waited++;
  end
  if (meip_rose[first].size() == 0) begin
    tb_error($sformatf("%s: interrupt did not reach core %0d", label, first));
    race_armed = 0;
    return;
  end
  wake = meip_rose[first][0] - slot_of[first];
  ok = 1;
endtask

// Bit 0 of the RREADY mask, as measured from the wake-up in slot-0 time
longint signed race_mask_origin;

// One run. In RACE_MEASURE answer_at is measured (relative to the slot-0 time of the wake-up
// interrupt), or checked if it is already set. Otherwise the member of slot flips (and in
// RACE_TWO also the one of second) at offset from the slot-0 answer cycle. With outvoted_slot set, the group is a degraded triple,
// and a flip of one of its two members is a case of no majority. good is set if every check held.
task automatic race_run(core_mask_t members, race_mode_e mode, int slot, int second, int offset,
                        inject_e kind, int outvoted_slot, ref longint signed answer_at,
                        output bit good);
  int unsigned size;
  int unsigned errors_before;
  int core_of[MAX_SLOTS];
  int slot_of[NUM_CORES];
  int port;
  int first;
  int lowest;
  core_mask_t live;
  core_mask_t outvoted;
  longint unsigned wake;
  longint unsigned answer;
  longint unsigned judged;
  longint unsigned pins_at;
  longint unsigned flip_at;
  int unsigned waited;
  bit detect;
  bit safe;
  bit avail;
  bit ok;
  err_src_e source;
  core_mask_t named;
  core_mask_t subject;
  core_mask_t held;
  logic [31:0] status;
  logic [31:0] ports;
  logic [31:0] first_error;
  logic [31:0] group0;
  logic [31:0] group_status;
  logic [31:0] isolated;
  string label;

  errors_before = error_count;
  size = $countones(members);
  label = (mode == RACE_MEASURE) ? "measure" :
      (mode == RACE_TWO) ? $sformatf("slots %0d and %0d offset %0d", slot, second, offset) :
      $sformatf("slot %0d offset %0d", slot, offset);
  if (race_hold != 0) label = $sformatf("%s hold %0d", label, race_hold);
  race_slots(members, core_of, slot_of);
  port = core_of[0];
  live = members;
  outvoted = 0;
  if (outvoted_slot >= 0) begin
    outvoted[core_of[outvoted_slot]] = 1;
    live[core_of[outvoted_slot]] = 0;
  end
  first = -1;
  for (int k = MAX_SLOTS - 1; k >= 0; k--) if (core_of[k] >= 0 && live[core_of[k]]) first = core_of[k];

  race_wake(members, outvoted_slot, label, wake, ok);
  if (!ok) begin
    good = 0;
    return;
  end
  answer = longint'(wake) + answer_at;

  // Flips
  flip_at = longint'(answer) + offset;
  if (mode != RACE_MEASURE) begin
    if (flip_at + slot < cycle + 2) tb_error($sformatf("%s: flip at %0d scheduled too late", label, flip_at));
    inject(core_of[slot], kind, flip_at + slot);
    if (mode == RACE_TWO)
      inject(core_of[second], kind == INJECT_WFI ? INJECT_HALTED : INJECT_WFI, flip_at + second);
  end

  // Exit and reaction
  waited = 0;
  while (!(model.group_state[0] inside {GROUP_NONE, GROUP_SAFE}) && waited < 600) begin
    @(negedge clk);
    waited++;
  end
  cycles(40);
  race_armed = 0;
  reg_read(REG_ERR_STATUS, status);
  reg_read(REG_ERR_PORT, ports);
  reg_read(REG_ERR_FIRST, first_error);
  reg_read(REG_GROUP0, group0);
  reg_read(REG_GROUP_STATUS, group_status);
  reg_read(REG_ISOLATED, isolated);

  if (mode == RACE_MEASURE) begin
    longint unsigned at;
    logic [63:0] code;
    longint unsigned last_read;
    last_read = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!live[c]) continue;
      if (race_exit_answers(c, at, code) != 1 || code != WIN_CODE_SUCCESS) begin
        tb_error($sformatf("%s: core %0d did not take exactly one EXIT SUCCESS answer", label, c));
        continue;
      end
      if (c == first) begin
        longint signed shown_at;
        shown_at = longint'(race_shown[c]) - longint'(slot_of[c]) - longint'(wake);
        if (answer_at == 0) answer_at = shown_at;
        else if (shown_at != answer_at)
          tb_error($sformatf("%s: answer first shown %0d cycles after the wake-up, measured %0d",
                             label, shown_at, answer_at));
        if (race_ready != RACE_READY_HIGH)
          race_mask_origin = longint'(cores[c].rready_mask_cycle) - longint'(slot_of[c]) -
              longint'(wake);
      end else if (at != tail_handshake(first) + slot_of[c] - slot_of[first] ||
                   race_shown[c] != race_shown[first] + slot_of[c] - slot_of[first])
        tb_error($sformatf("%s: core %0d was shown the answer in %0d and took it in %0d, core %0d in %0d and %0d",
                           label, c, race_shown[c], at, first, race_shown[first],
                           tail_handshake(first)));

      // Held by RREADY from the cycle it is shown, with the request readys low until the release
      if (at != race_shown[c] + race_hold)
        tb_error($sformatf("%s: core %0d was shown the answer in %0d and took it in %0d, hold %0d",
                           label, c, race_shown[c], at, race_hold));
      if (race_withdrawn[c] != 0)
        tb_error($sformatf("%s: answer withdrawn from core %0d in %0d", label, c, race_withdrawn[c]));
      foreach (race_ready_high[c][i])
        if (race_ready_high[c][i] >= race_shown[c] && race_ready_high[c][i] <= at)
          tb_error($sformatf("%s: core %0d saw a request ready high in %0d, before its release in %0d",
                             label, c, race_ready_high[c][i], at + 1));
      foreach (core_ar_taken[c][i])
        if (window_offset(core_ar_taken[c][i].addr, WIN_OFS_EXIT) &&
            core_ar_taken[c][i].at - slot_of[c] > last_read)
          last_read = core_ar_taken[c][i].at - slot_of[c];
    end
    if (status != 0) tb_error($sformatf("%s: ERR_STATUS %h without a flip", label, status));

    // With RREADY high and nothing outstanding the answer is decided three cycles after the
    // last EXIT read in a pair and seven in a triple (slot-0 time)
    if (longint'(wake) + answer_at != longint'(last_read) + ((size == 2) ? 3 : 7))
      tb_error($sformatf("%s: answer decided in %0d, last EXIT read in %0d", label,
                         longint'(wake) + answer_at, last_read));
    tb_info($sformatf("%s: answer %0d cycles after the wake-up in %0d, last EXIT read in slot-0 time %0d",
                      label, answer_at, wake, last_read));
    good = error_count == errors_before;
    return;
  end

  // Each flip landed in its intended cycle, and no other flag rose near it
  for (int k = 0; k < 2; k++) begin
    int culprit;
    longint unsigned due;
    bit seen;
    if (k == 1 && mode != RACE_TWO) break;
    culprit = core_of[(k == 0) ? slot : second];
    due = flip_at + ((k == 0) ? slot : second);
    seen = 0;
    foreach (flag_rose[culprit][i]) begin
      if (flag_rose[culprit][i] == due) seen = 1;
      else if (flag_rose[culprit][i] + 6 >= due && flag_rose[culprit][i] <= due + 6)
        tb_error($sformatf("%s: core %0d raised WFI or halted in %0d", label, culprit,
                           flag_rose[culprit][i]));
    end
    if (!seen)
      tb_error($sformatf("%s: core %0d did not flip its output in %0d", label, culprit, due));
    else if (k == 0 && mode == RACE_ONE)
      u_cover.exit_offset(size == 2 ? slot / 2 : outvoted != 0 ? 3 : 2, offset);
  end

  // What the specification fixes. The answer is decided in the cycle slot 0 is first shown it,
  // and an error judged then or earlier wins over it: the beat is not shown and no member takes
  // it after a safe-state error, and an outvoted member is isolated while the others leave.
  // Judged later, a member that takes the answer before the judgment is released, and one due
  // from the judgment on may be released or held, except an outvoted one due after its judgment
  // (slot 0 from it), which is isolated. A member held by its RREADY takes the answer race_hold
  // cycles late, and its outputs are compared up to that cycle.
  detect = offset <= int'(race_hold);
  pins_at = flip_at + ((size == 2) ? 4 : 5);
  judged = pins_at - 1;
  if (size == 2) begin
    source = ERR_MISMATCH;
    named = members;
  end else if (mode == RACE_TWO || outvoted != 0) begin
    source = ERR_NO_MAJORITY;
    named = live;
  end else begin
    source = ERR_OUTVOTE;
    named = core_mask_t'(1 << core_of[slot]);
  end
  avail = ERR_AVAILABILITY_MASK[source];
  safe = detect && source != ERR_OUTVOTE;
  subject = !detect ? '0 : (source == ERR_OUTVOTE) ? named : live;
  lowest = -1;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (named[c]) lowest = c;

  // Answers and warm resets
  held = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    longint unsigned at;
    longint unsigned rose;
    logic [63:0] code;
    int count;
    bit was_reset;
    longint unsigned due;
    if (!live[c]) continue;
    due = answer + slot_of[c] + race_hold;
    count = race_exit_answers(c, at, code);
    was_reset = race_reset_rose(c, wake, rose);
    if (count > 1) tb_error($sformatf("%s: core %0d took %0d EXIT answers", label, c, count));
    if (count != 0 && code != WIN_CODE_SUCCESS)
      tb_error($sformatf("%s: core %0d took EXIT answer %0d", label, c, code));
    if (source == ERR_OUTVOTE && subject[c] && (due > judged || (slot_of[c] == 0 && due == judged))) begin
      // Outvoted before its answer: it may still take the answer in its usual cycle, but it is
      // isolated and held, not released
      if (count != 0 && at != due)
        tb_error($sformatf("%s: outvoted core %0d took an EXIT answer in %0d, due in %0d", label,
                           c, at, due));
      if (!was_reset || rose > pins_at + 3)
        tb_error($sformatf("%s: core %0d not held by %0d (warm reset rose in %0d)", label, c,
                           pins_at + 3, rose));
      held[c] = 1;
    end else if (safe && race_error_wins(judged, answer)) begin
      // The error wins: no answer, every member held
      if (count != 0)
        tb_error($sformatf("%s: core %0d took an EXIT answer in %0d, error judged in %0d", label,
                           c, at, judged));
      if (!was_reset || rose > pins_at + 3)
        tb_error($sformatf("%s: core %0d not held by %0d (warm reset rose in %0d)", label, c,
                           pins_at + 3, rose));
      held[c] = 1;
    end else if (!subject[c] || due < judged) begin
      if (count == 0 || at != due)
        tb_error($sformatf("%s: core %0d took the answer in %0d, due in %0d before the judgment in %0d",
                           label, c, at, due, judged));
      if (was_reset)
        tb_error($sformatf("%s: core %0d released in %0d was put back in warm reset in %0d",
                           label, c, at + 1, rose));
    end else begin
      // Open: released (took the answer, no warm reset) or held (warm reset by the deadline,
      // whether or not it took the answer first)
      if (count != 0 && at != due)
        tb_error($sformatf("%s: core %0d took the answer in %0d, due in %0d", label, c, at, due));
      if (was_reset && rose > pins_at + 3)
        tb_error($sformatf("%s: core %0d held only in %0d, deadline %0d", label, c, rose, pins_at + 3));
      if (count == 0 && !was_reset)
        tb_error($sformatf("%s: core %0d took no answer and was not held", label, c));
      held[c] = was_reset;
    end

    // A beat once shown stays until it is taken or the member is put in warm reset, and a
    // released member's request readys stay low from the decision to its release
    if (race_withdrawn[c] != 0)
      tb_error($sformatf("%s: answer withdrawn from core %0d in %0d", label, c, race_withdrawn[c]));
    if (safe && race_error_wins(judged, answer) && race_shown[c] != 0)
      tb_error($sformatf("%s: core %0d was shown the answer in %0d, error judged in %0d", label, c,
                         race_shown[c], judged));
    else if (race_shown[c] != 0 && race_shown[c] != answer + slot_of[c])
      tb_error($sformatf("%s: core %0d was first shown the answer in %0d, due in %0d", label, c,
                         race_shown[c], answer + slot_of[c]));
    if (count != 0 && !held[c])
      foreach (race_ready_high[c][i])
        if (race_ready_high[c][i] >= answer + slot_of[c] && race_ready_high[c][i] <= at)
          tb_error($sformatf("%s: core %0d saw a request ready high in %0d, before its release in %0d",
                             label, c, race_ready_high[c][i], at + 1));
  end

  // Error record
  begin
    logic [31:0] want_status;
    logic [31:0] want_first;
    logic [31:0] named_ports;
    logic [31:0] formed_ports;
    want_status = detect ? 32'(1 << source) : 0;
    // A re-arm clears valid only, so a degraded triple's record keeps the outvote that
    // degraded it until the next error
    want_first = detect ? (32'h8000_0000 | (32'(lowest) << 8) | 32'(source))
        : (outvoted != 0) ? ((32'(core_of[outvoted_slot]) << 8) | 32'(ERR_OUTVOTE)) : 0;
    named_ports = !detect ? 0 : avail ? {20'h0, named, 8'h0} : {28'h0, named};
    formed_ports = !detect ? 0 : avail ? {20'h0, members, 8'h0} : {28'h0, members};
    if (status != want_status)
      tb_error($sformatf("%s: ERR_STATUS %h, expected %h", label, status, want_status));
    if (first_error != want_first)
      tb_error($sformatf("%s: ERR_FIRST %h, expected %h", label, first_error, want_first));
    if ((ports & named_ports) != named_ports || (ports & ~formed_ports) != 0 ||
        (judged <= answer + race_hold + 1 && ports != formed_ports))
      tb_error($sformatf("%s: ERR_PORT %h, named %h, group %h", label, ports, named_ports,
                         formed_ports));
  end

  // Pins: every named core's port in exactly its cycle, nothing without a divergence
  for (int p = 0; p < NUM_CORES; p++) begin
    longint unsigned low;
    low = avail ? race_availability_low[p] : race_integrity_low[p];
    if (detect && named[p] && low != pins_at)
      tb_error($sformatf("%s: port %0d pins show the error in %0d, expected %0d", label, p, low,
                         pins_at));
    if (!detect && (race_integrity_low[p] != 0 || race_availability_low[p] != 0))
      tb_error($sformatf("%s: port %0d pins show an error without a compared divergence", label, p));
  end

  // Group state: a held member of a safe group stays a member until SAFE_RELEASE, and an
  // outvoted one is isolated
  if (safe && held != 0) begin
    if (group0[2:0] != 3'(GROUP_SAFE) || (group0[7:4] & held) != held)
      tb_error($sformatf("%s: GROUP0 %h with held cores %b", label, group0, held));
    if (isolated[3:0] != outvoted)
      tb_error($sformatf("%s: ISOLATED %h before SAFE_RELEASE", label, isolated));
  end else if (group0[2:0] != 3'(GROUP_NONE)) begin
    tb_error($sformatf("%s: GROUP0 %h, expected no group", label, group0));
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    bit locked;
    if (!members[c]) continue;
    // The port of a safe group stays locked, also when its owner was outvoted before, but an
    // owner that left with the answer frees it
    locked = safe && (held[c] || (c == port && !live[c] && held != 0));
    if (sm_view.locked[c] !== locked)
      tb_error($sformatf("%s: port %0d lock %b, core held %b", label, c, sm_view.locked[c], held[c]));
    if (outvoted[c]) begin
      if (isolated[c] !== 1'b1) tb_error($sformatf("%s: outvoted core %0d not isolated", label, c));
      continue;
    end
    if (group_status[8*c] != (safe && held[c]))
      tb_error($sformatf("%s: GROUP_STATUS %h, core %0d held %b", label, group_status, c, held[c]));
    if (source == ERR_OUTVOTE && detect && isolated[c] != held[c])
      tb_error($sformatf("%s: ISOLATED %h, core %0d held %b", label, isolated, c, held[c]));
  end

  // SAFE_RELEASE isolates exactly the held members
  if (safe && held != 0) begin
    reg_write(REG_SAFE_RELEASE, 32'h1);
    cycles(6);
    reg_read(REG_ISOLATED, isolated);
    if (isolated[3:0] != (held | outvoted))
      tb_error($sformatf("%s: ISOLATED %h after SAFE_RELEASE, held %b", label, isolated, held));
    reg_expect(REG_GROUP0, 32'h0, 32'h7);
  end

  tb_info($sformatf({"%s: answer %0d flip %0d judged %0d pins %0d, ERR_STATUS %h ERR_PORT %h ",
                     "ERR_FIRST %h, held %b"}, label, answer, flip_at, judged, pins_at, status,
                    ports, first_error, held));
  good = error_count == errors_before;
endtask

// The error wins over the exit answer when it is judged in or before the cycle the answer is
// decided, in which slot 0 takes it
function automatic bit race_error_wins(longint unsigned judged, longint unsigned answer);
  return judged <= answer;
endfunction

// Sweep the offsets for one flipping member, or for two. One member flips its WFI output (odd
// seeds) or halt status (even seeds) for a cycle, and in RACE_TWO a second one flips the other
// output in the same slot-0 cycle. A first run without a flip measures a. With ready not high,
// the members hold RREADY low on random cycles that the test draws for each run, or for 2*seed+1
// cycles from a, and a second run without a flip checks the held answer.
task automatic test_exit_race(core_mask_t members, race_mode_e mode, int slot, int second,
                              int outvoted_slot = -1, race_ready_e ready = RACE_READY_HIGH);
  longint signed answer_at;
  longint signed index;
  string failed;
  bit good;
  int unsigned seed;
  bit [63:0] rng;
  inject_e kind;
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  kind = seed[0] ? INJECT_WFI : INJECT_HALTED;
  rng = test_seed(64'h7ace_7ead);
  error_limit = 400;
  answer_at = 0;
  failed = "";
  race_ready = ready;
  race_mask = 0;
  race_hold = 0;
  race_run(members, RACE_MEASURE, 0, 0, 0, kind, outvoted_slot, answer_at, good);
  if (!good) return;
  index = answer_at - race_mask_origin;
  if (ready != RACE_READY_HIGH) begin
    if (index < 0 || index + 2 * seed + 1 > 64) begin
      tb_error($sformatf("answer shown at mask bit %0d", index));
      return;
    end
    race_mask = (ready == RACE_READY_HELD) ? ((64'h1 << (2 * seed + 1)) - 1) << index : rng_next(rng);
    race_hold = race_low_run(race_mask, index);
    race_run(members, RACE_MEASURE, 0, 0, 0, kind, outvoted_slot, answer_at, good);
    tb_info($sformatf("answer held %0d cycles by RREADY mask %h", race_hold, race_mask));
    if (!good) return;
  end
  for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
    if (ready == RACE_READY_RANDOM) begin
      race_mask = rng_next(rng);
      race_hold = race_low_run(race_mask, index);
    end
    race_run(members, mode, slot, second, offset, kind, outvoted_slot, answer_at, good);
    if (!good) failed = {failed, $sformatf(" %0d", offset)};
  end
  race_ready = RACE_READY_HIGH;
  race_hold = 0;
  if (failed != "") tb_info($sformatf("failed offsets:%s", failed));
endtask

// ---------------------------------------------------------------------------------------------
// A group dissolving under a core that waits for its EXIT answer

localparam int unsigned PROG_RECOVER = 26;
localparam int unsigned PROG_REJOINED = 27;
localparam int unsigned PROG_WAITING = 28;
localparam int unsigned PROG_REFERENCE = 29;
localparam int unsigned PROG_AFTER_WARM = 30;
localparam int unsigned PROG_OCCUPY = 31;
localparam int unsigned WAIT_EXIT_ID = 5;

typedef enum int {
  ROUTE_SAFE_PENDING,
  ROUTE_SAFE_BUSY,
  ROUTE_TIMER,
  ROUTE_ISOLATE
} dissolve_route_e;

// How the cores left behind come back: with a partner as a pair in group 0, as a pair in group 1
// while another pair holds group 0, or with a partner as a triple
typedef enum int {
  REJOIN_PAIR,
  REJOIN_GROUP1,
  REJOIN_TRIPLE
} rejoin_e;

// EXIT pending behind a slow read (answered BUSY when the read returns), or, with busy_first,
// an EXIT read that takes the BUSY answer and a retry only after a long delay
function automatic void dissolve_programs(bit busy_first);
  program_clear(PROG_WAITING);
  program_set(PROG_WAITING, 0, OP_STATUS);
  program_set(PROG_WAITING, 1, OP_TRAFFIC, 30, TF_MIXED);
  program_set(PROG_WAITING, 2, OP_FENCE);
  program_set(PROG_WAITING, 3, OP_READ, SLOW_BASE, 0, 3);
  if (busy_first) begin
    program_set(PROG_WAITING, 4, OP_WINDOW, WIN_OFS_EXIT, 3 << 16, WAIT_EXIT_ID);
    program_set(PROG_WAITING, 5, OP_DELAY, 200);
    program_set(PROG_WAITING, 6, OP_EXIT, 0, 0, WAIT_EXIT_ID);
    program_set(PROG_WAITING, 7, OP_FENCE);
  end else begin
    program_set(PROG_WAITING, 4, OP_EXIT, 0, 0, WAIT_EXIT_ID);
    program_set(PROG_WAITING, 5, OP_FENCE);
  end

  // Free and untested: EXIT, JOIN and REQUEST are refused, then the self-test and a join
  program_clear(PROG_RECOVER);
  program_set(PROG_RECOVER, 0, OP_SET, SET_RREADY, 100);
  program_set(PROG_RECOVER, 1, OP_EXIT, 0, 0, WAIT_EXIT_ID);
  program_set(PROG_RECOVER, 2, OP_JOIN);
  program_set(PROG_RECOVER, 3, OP_REQUEST, 2);
  program_set(PROG_RECOVER, 4, OP_SELFTEST, SIGNATURE);
  program_set(PROG_RECOVER, 5, OP_STATUS);
  program_set(PROG_RECOVER, 6, OP_WAIT_CALL);
  program_set(PROG_RECOVER, 7, OP_FENCE);
  program_set(PROG_RECOVER, 8, OP_JOIN);

  // The same refused reads from a core the dissolve did not touch
  program_clear(PROG_REFERENCE);
  program_set(PROG_REFERENCE, 0, OP_SET, SET_RREADY, 100);
  program_set(PROG_REFERENCE, 1, OP_EXIT, 0, 0, WAIT_EXIT_ID);
  program_set(PROG_REFERENCE, 2, OP_JOIN);

  program_clear(PROG_REJOINED);
  program_set(PROG_REJOINED, 0, OP_STATUS);
  program_set(PROG_REJOINED, 1, OP_TRAFFIC, 400, TF_MIXED);
  program_set(PROG_REJOINED, 2, OP_FENCE);
  program_set(PROG_REJOINED, 3, OP_EXIT, 0, 0, WAIT_EXIT_ID);
  program_set(PROG_REJOINED, 4, OP_STATUS);

  // Keeps group 0 while the rejoined cores form group 1
  program_clear(PROG_OCCUPY);
  program_set(PROG_OCCUPY, 0, OP_STATUS);
  program_set(PROG_OCCUPY, 1, OP_TRAFFIC, 900, TF_MIXED);
  program_set(PROG_OCCUPY, 2, OP_FENCE);
  program_set(PROG_OCCUPY, 3, OP_EXIT, 0, 0, WAIT_EXIT_ID);

  program_clear(PROG_AFTER_WARM);
  program_set(PROG_AFTER_WARM, 0, OP_STATUS);
  program_set(PROG_AFTER_WARM, 1, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_AFTER_WARM, 2, OP_FENCE);
  program_set(PROG_AFTER_WARM, 3, OP_EXIT, 0, 0, WAIT_EXIT_ID);
endfunction

function automatic bit took_exit_answer(int unsigned core, output logic [63:0] code);
  foreach (cores[core].answers[i])
    if (cores[core].answers[i].tag inside {TAG_EXIT, TAG_WINDOW}) begin
      code = cores[core].answers[i].data[63:0];
      return 1;
    end
  return 0;
endfunction

function automatic bit took_exit_code(int unsigned core, logic [63:0] code);
  foreach (cores[core].answers[i])
    if (cores[core].answers[i].tag inside {TAG_EXIT, TAG_WINDOW} &&
        cores[core].answers[i].data[63:0] == code)
      return 1;
  return 0;
endfunction

// Cycles from the AR handshake of a core's first window read at offset to its answer
function automatic longint signed window_latency(int unsigned core, logic [11:0] offset,
                                                 int unsigned index);
  foreach (core_ar_taken[core][i])
    if (window_offset(core_ar_taken[core][i].addr, offset)) begin
      if (cores[core].answers.size() <= index) return -1;
      return longint'(cores[core].answers[index].when) - longint'(core_ar_taken[core][i].at);
    end
  return -1;
endfunction

function automatic bit exit_read_taken(int unsigned core, int unsigned count);
  int unsigned seen;
  seen = 0;
  foreach (core_ar_taken[core][i])
    if (window_offset(core_ar_taken[core][i].addr, WIN_OFS_EXIT)) seen++;
  return seen >= count;
endfunction

// The cores the group left behind come back through ISO_RELEASE and the self-test, then join
// again with partner (free cores restarted as joiners) and leave with an ordinary exit. With
// occupy set, those cores first form a pair in group 0, so the new group is group 1.
task automatic rejoin_after_dissolve(core_mask_t waiting, core_mask_t partner, bit from_safe,
                                    int unsigned reference, core_mask_t occupy = 0);
  core_mask_t pair;
  logic [31:0] value;
  logic [63:0] code;
  int g;
  pair = waiting | partner;
  g = (occupy != 0) ? 1 : 0;
  reg_write(REG_ELIGIBLE, 32'(waiting));
  reg_read_all_errors();
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ERR_STATUS, 32'h007F_FFFE);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  if (from_safe) begin
    reg_write(REG_SAFE_RELEASE, 32'h1);
    cycles(4);
  end
  reg_expect(REG_GROUP0, 32'h0, 32'h7);
  reg_expect(REG_ISOLATED, 32'(waiting), 32'hF);

  // Free and untested
  events_clear();
  for (int c = 0; c < NUM_CORES; c++)
    if (waiting[c]) plat_reset_vector[c] = program_vector(PROG_RECOVER);
  reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
  reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
  @(negedge clk);
  plat_reset_vector[reference] = program_vector(PROG_REFERENCE);
  fork
    platform_reset(reference, 3);
    reg_write(REG_ISO_RELEASE, 32'(waiting));
  join
  wait_reset_state(reference, 1'b1, 20);
  wait_reset_state(reference, 1'b0, 200);
  cycles(2);
  wait_answers(reference, 2, 2000);
  expect_answer(reference, 0, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_REJECT);
  expect_answer(reference, 1, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!waiting[c]) continue;
    wait_answers(c, 5, 2000);
    if (window_latency(c, WIN_OFS_EXIT, 0) != window_latency(reference, WIN_OFS_EXIT, 0) ||
        window_latency(c, WIN_OFS_JOIN, 1) != window_latency(reference, WIN_OFS_JOIN, 1))
      tb_error($sformatf("core %0d: EXIT and JOIN refused after %0d and %0d cycles, core %0d after %0d and %0d",
                         c, window_latency(c, WIN_OFS_EXIT, 0), window_latency(c, WIN_OFS_JOIN, 1),
                         reference, window_latency(reference, WIN_OFS_EXIT, 0),
                         window_latency(reference, WIN_OFS_JOIN, 1)));
    expect_answer(c, 0, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_REJECT);
    expect_answer(c, 1, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);
    expect_answer(c, 2, TAG_REQUEST, AXI_RESP_SLVERR, 0, 0);
    expect_answer(c, 3, TAG_SELFTEST, AXI_RESP_OKAY, 0, 0);
    expect_answer(c, 4, TAG_STATUS, AXI_RESP_OKAY, 64'(c));
  end
  reg_expect(REG_ISOLATED, 32'h0, 32'hF0F);

  // Group 0 taken by other cores
  if (occupy != 0) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!occupy[c]) continue;
      @(negedge clk);
      plat_reset_vector[c] = program_vector(PROG_JOINER);
      platform_reset(c, 3);
      wait_reset_state(c, 1'b0);
    end
    cycles(4);
    join_by_apb(occupy, 2, PROG_OCCUPY);
    wait_group(0, GROUP_LOCKED);
  end

  // Partner, restarted as a joiner
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!partner[c]) continue;
    @(negedge clk);
    plat_reset_vector[c] = program_vector(PROG_JOINER);
    platform_reset(c, 3);
    wait_reset_state(c, 1'b0);
  end
  cycles(4);

  // New group: it must stay LOCKED until its members read EXIT, past the exit timer's minimum
  reg_write(REG_TIMER_EXIT, 32'd0);
  join_by_apb(pair, $countones(pair), PROG_REJOINED);
  wait_group(g, GROUP_LOCKED);
  if (model.group_members[g] != pair) tb_error($sformatf("group %0d formed of %b, expected %b", g,
                                                          model.group_members[g], pair));
  for (int i = 0; i < 4; i++) begin
    cycles(15);
    reg_expect(REG_GROUP0 + 12'(4 * g),
               32'(GROUP_LOCKED) | (32'(pair) << 4) | (32'($countones(pair)) << 8), 32'h0000_03F7);
    if (occupy != 0) reg_expect(REG_GROUP0, 32'(GROUP_LOCKED), 32'h7);
  end

  // A group warm reset from the owner is taken, and the group leaves by an ordinary exit after it
  begin
    int owner;
    owner = -1;
    for (int c = NUM_CORES - 1; c >= 0; c--) if (pair[c]) owner = c;
    @(negedge clk);
    plat_reset_vector[owner] = program_vector(PROG_AFTER_WARM);
    platform_reset(owner, 3);
    wait_group(g, GROUP_QUIESCE, 40);
    wait_group(g, GROUP_LOCKED, 200);
  end
  wait_group(g, GROUP_NONE, 20000);
  if (occupy != 0) wait_group(0, GROUP_NONE, 20000);
  cycles(10);
  reg_expect(REG_ERR_STATUS, 32'h0);
  reg_expect(REG_ERR_FIRST, 32'h0, 32'h8000_0000);
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!pair[c] && !occupy[c]) continue;
    if (!took_exit_answer(c, code)) tb_error($sformatf("core %0d took no EXIT answer in the new group", c));
    else if (code != WIN_CODE_SUCCESS)
      tb_error($sformatf("core %0d took EXIT answer %0d in the new group", c, code));
  end
  wait_until_idle();
endtask

// Pair of cores 0 and 2 (or triple of 0, 1 and 2 for an isolation) whose EXIT read waits when
// the group dissolves under it
task automatic test_dissolve_waiting(dissolve_route_e route, int unsigned isolated_core = 2,
                                     rejoin_e rejoin = REJOIN_PAIR);
  core_mask_t members;
  core_mask_t waiting;
  core_mask_t partner;
  logic [63:0] code;
  int unsigned waited;
  members = (route == ROUTE_ISOLATE) ? 4'b0111 : 4'b0101;
  dissolve_programs(route == ROUTE_SAFE_BUSY);
  port_config[0].slow_latency = (route == ROUTE_SAFE_BUSY) ? 40 : (route == ROUTE_ISOLATE) ? 80 : 300;
  u_irq.quiet_all();
  if (route == ROUTE_ISOLATE) form_triple(members, PROG_WAITING);
  else form_pair(members, PROG_WAITING);
  events_clear();
  if (route == ROUTE_TIMER) reg_write(REG_TIMER_EXIT, 32'd0);

  // Every member has handed over its EXIT read
  waited = 0;
  while (waited < 2000) begin
    bit all;
    all = 1;
    for (int c = 0; c < NUM_CORES; c++) if (members[c] && !exit_read_taken(c, 1)) all = 0;
    if (all) break;
    @(negedge clk);
    waited++;
  end
  if (waited >= 2000) tb_error("members did not hand over their EXIT reads");

  case (route)
    ROUTE_SAFE_PENDING: begin
      inject(0, INJECT_WFI, cycle + 4);
      wait_group(0, GROUP_SAFE, 200);
      waiting = members;
      partner = 0;
    end
    ROUTE_SAFE_BUSY: begin
      waited = 0;
      while (!took_exit_answer(2, code) && waited < 400) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= 400 || code != WIN_CODE_BUSY)
        tb_error($sformatf("checker took no BUSY answer (code %h)", code));
      if (!took_exit_answer(0, code) || code != WIN_CODE_BUSY)
        tb_error($sformatf("leader took no BUSY answer (code %h)", code));
      inject(0, INJECT_WFI, cycle + 10);
      wait_group(0, GROUP_SAFE, 200);
      waiting = members;
      partner = 0;
    end
    ROUTE_TIMER: begin
      wait_group(0, GROUP_SAFE, 200);
      reg_expect(REG_ERR_STATUS, 32'(1 << ERR_TIMER_EXIT));
      waiting = members;
      partner = 0;
    end
    default: begin
      inject(isolated_core, INJECT_WFI, cycle + 4);
      cycles(40);
      if (!model.isolated[isolated_core]) tb_error($sformatf("core %0d was not outvoted", isolated_core));
      wait_group(0, GROUP_NONE, 2000);
      waiting = core_mask_t'(1 << isolated_core);
      partner = 4'b1000;
    end
  endcase

  // The dropped answer never arrives
  cycles(20);
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!waiting[c]) continue;
    if (route == ROUTE_SAFE_BUSY) begin
      int count;
      count = 0;
      foreach (cores[c].answers[i]) if (cores[c].answers[i].tag inside {TAG_EXIT, TAG_WINDOW}) count++;
      if (count != 1) tb_error($sformatf("core %0d took %0d EXIT answers, expected the BUSY one", c, count));
    end else if (took_exit_answer(c, code)) begin
      tb_error($sformatf("core %0d took EXIT answer %0d after its group dissolved", c, code));
    end
    if (frame_core_reset[c] !== 1'b1) tb_error($sformatf("core %0d is not held in warm reset", c));
  end
  if (route == ROUTE_ISOLATE)
    for (int c = 0; c < NUM_CORES; c++)
      if (members[c] && !waiting[c] && !took_exit_code(c, WIN_CODE_SUCCESS))
        tb_error($sformatf("core %0d did not leave the degraded triple with SUCCESS", c));

  port_config[0].slow_latency = 40;
  case (rejoin)
    REJOIN_GROUP1: rejoin_after_dissolve(waiting, partner, route != ROUTE_ISOLATE, 1, ~members);
    REJOIN_TRIPLE: rejoin_after_dissolve(waiting, partner | 4'b1000, route != ROUTE_ISOLATE, 1);
    default:
    rejoin_after_dissolve(waiting, partner, route != ROUTE_ISOLATE,
                          (route == ROUTE_ISOLATE) ? ((isolated_core == 0) ? 1 : 0) : 1);
  endcase
endtask

`include "top_exit_cases.svh"

// Arguments of the race and dissolve tests
typedef struct packed {
  bit picked;
  core_mask_t members;
  race_mode_e mode;
  int slot;
  int second;
  int outvoted_slot;
  race_ready_e ready;
} race_case_t;

function automatic race_case_t race_case(core_mask_t members, race_mode_e mode, int slot,
                                         int second, int outvoted_slot = -1,
                                         race_ready_e ready = RACE_READY_HIGH);
  return '{1'b1, members, mode, slot, second, outvoted_slot, ready};
endfunction

typedef struct packed {
  bit picked;
  dissolve_route_e route;
  int unsigned isolated_core;
  rejoin_e rejoin;
} dissolve_case_t;

function automatic dissolve_case_t dissolve_case(dissolve_route_e route,
                                                 int unsigned isolated_core = 2,
                                                 rejoin_e rejoin = REJOIN_PAIR);
  return '{1'b1, route, isolated_core, rejoin};
endfunction

task automatic exit_race_tests(string name, output bit found);
  race_case_t race;
  dissolve_case_t dissolve;
  race = '0;
  dissolve = '0;
  found = 1;
  case (name)
    "top_race_pair_leader": race = race_case(4'b0101, RACE_ONE, 0, 0);
    "top_race_pair_checker": race = race_case(4'b0101, RACE_ONE, 2, 0);
    "top_race_outvote_slot0": race = race_case(4'b0111, RACE_ONE, 0, 0);
    "top_race_outvote_slot1": race = race_case(4'b0111, RACE_ONE, 1, 0);
    "top_race_outvote_slot2": race = race_case(4'b0111, RACE_ONE, 2, 0);
    "top_race_no_majority_slots01": race = race_case(4'b0111, RACE_TWO, 0, 1);
    "top_race_no_majority_slots12": race = race_case(4'b1110, RACE_TWO, 1, 2);
    "top_race_degraded01_slot0": race = race_case(4'b0111, RACE_ONE, 0, 0, 2);
    "top_race_degraded01_slot1": race = race_case(4'b0111, RACE_ONE, 1, 0, 2);
    "top_race_degraded12_slot1": race = race_case(4'b0111, RACE_ONE, 1, 0, 0);
    "top_race_degraded12_slot2": race = race_case(4'b0111, RACE_ONE, 2, 0, 0);
    "top_race_rready_pair_leader":
    race = race_case(4'b0101, RACE_ONE, 0, 0, -1, RACE_READY_RANDOM);
    "top_race_rready_pair_checker":
    race = race_case(4'b0101, RACE_ONE, 2, 0, -1, RACE_READY_RANDOM);
    "top_race_rready_outvote_slot0":
    race = race_case(4'b0111, RACE_ONE, 0, 0, -1, RACE_READY_RANDOM);
    "top_race_rready_outvote_slot1":
    race = race_case(4'b0111, RACE_ONE, 1, 0, -1, RACE_READY_RANDOM);
    "top_race_rready_outvote_slot2":
    race = race_case(4'b0111, RACE_ONE, 2, 0, -1, RACE_READY_RANDOM);
    "top_race_rready_no_majority_slots01":
    race = race_case(4'b0111, RACE_TWO, 0, 1, -1, RACE_READY_RANDOM);
    "top_race_rready_no_majority_slots12":
    race = race_case(4'b1110, RACE_TWO, 1, 2, -1, RACE_READY_RANDOM);
    "top_race_rready_degraded01_slot0":
    race = race_case(4'b0111, RACE_ONE, 0, 0, 2, RACE_READY_RANDOM);
    "top_race_rready_degraded01_slot1":
    race = race_case(4'b0111, RACE_ONE, 1, 0, 2, RACE_READY_RANDOM);
    "top_race_rready_degraded12_slot1":
    race = race_case(4'b0111, RACE_ONE, 1, 0, 0, RACE_READY_RANDOM);
    "top_race_rready_degraded12_slot2":
    race = race_case(4'b0111, RACE_ONE, 2, 0, 0, RACE_READY_RANDOM);
    "top_race_held_pair_leader":
    race = race_case(4'b0101, RACE_ONE, 0, 0, -1, RACE_READY_HELD);
    "top_race_held_pair_checker":
    race = race_case(4'b0101, RACE_ONE, 2, 0, -1, RACE_READY_HELD);
    "top_race_held_outvote_slot0":
    race = race_case(4'b0111, RACE_ONE, 0, 0, -1, RACE_READY_HELD);
    "top_race_held_outvote_slot1":
    race = race_case(4'b0111, RACE_ONE, 1, 0, -1, RACE_READY_HELD);
    "top_race_held_outvote_slot2":
    race = race_case(4'b0111, RACE_ONE, 2, 0, -1, RACE_READY_HELD);
    "top_race_held_no_majority_slots01":
    race = race_case(4'b0111, RACE_TWO, 0, 1, -1, RACE_READY_HELD);
    "top_race_held_no_majority_slots12":
    race = race_case(4'b1110, RACE_TWO, 1, 2, -1, RACE_READY_HELD);
    "top_race_held_degraded01_slot0":
    race = race_case(4'b0111, RACE_ONE, 0, 0, 2, RACE_READY_HELD);
    "top_race_held_degraded01_slot1":
    race = race_case(4'b0111, RACE_ONE, 1, 0, 2, RACE_READY_HELD);
    "top_race_held_degraded12_slot1":
    race = race_case(4'b0111, RACE_ONE, 1, 0, 0, RACE_READY_HELD);
    "top_race_held_degraded12_slot2":
    race = race_case(4'b0111, RACE_ONE, 2, 0, 0, RACE_READY_HELD);
    "top_dissolve_safe_pending": dissolve = dissolve_case(ROUTE_SAFE_PENDING);
    "top_dissolve_safe_busy": dissolve = dissolve_case(ROUTE_SAFE_BUSY);
    "top_dissolve_timer": dissolve = dissolve_case(ROUTE_TIMER);
    "top_dissolve_isolate": dissolve = dissolve_case(ROUTE_ISOLATE, 2);
    "top_dissolve_isolate_owner": dissolve = dissolve_case(ROUTE_ISOLATE, 0);
    "top_dissolve_rejoin_group1":
    dissolve = dissolve_case(ROUTE_SAFE_PENDING, 2, REJOIN_GROUP1);
    "top_dissolve_rejoin_triple":
    dissolve = dissolve_case(ROUTE_SAFE_PENDING, 2, REJOIN_TRIPLE);
    default: exit_case_tests(name, found);
  endcase

  if (race.picked)
    test_exit_race(race.members, race.mode, race.slot, race.second, race.outvoted_slot,
                   race.ready);
  if (dissolve.picked)
    test_dissolve_waiting(dissolve.route, dissolve.isolated_core, dissolve.rejoin);
endtask
