// The LOCKED cycles after a BUSY exit answer

localparam int unsigned BUSY_EXIT_ID = 6;
localparam int unsigned BUSY_SLOW_LATENCY = 20;
localparam int unsigned BUSY_MASK_STEP = 4;
localparam int unsigned BUSY_TIMER_HOLD = 50;
localparam int unsigned BUSY_HEARTBEAT_HOLD = 30;
localparam int unsigned BUSY_HEARTBEAT = 64;
// The heartbeat runs out this many cycles after b
localparam int unsigned BUSY_HEARTBEAT_AFTER = 12;

typedef enum int {
  BUSY_MEASURE,
  BUSY_TIMER,
  BUSY_HEARTBEAT_RUN,
  BUSY_BASELINE_MEASURE,
  BUSY_BASELINE
} busy_mode_e;

// Cycles of one run, relative to the wake-up in slot-0 time
typedef struct {
  longint signed first_read;
  longint signed busy;
  longint signed retry;
  longint signed success;
  longint signed mask_origin;
} busy_times_t;

// Register reads as the APB pins show them, and the access cycle of the last HEARTBEAT write
longint unsigned busy_read_at[$];
logic [11:0] busy_read_addr[$];
logic [31:0] busy_read_value[$];
longint unsigned busy_heartbeat_written;

always @(negedge clk) begin
  if (apb_req.psel && apb_req.penable && !apb_req.pwrite) begin
    busy_read_at.push_back(cycle);
    busy_read_addr.push_back({apb_req.paddr[11:2], 2'b00});
    busy_read_value.push_back(apb_rsp.prdata);
  end
  if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_req.paddr[11:2] == REG_HEARTBEAT[11:2])
    busy_heartbeat_written = cycle;
end

// APB reads whose access phases fall in the given cycles, at least three apart. Each is queued
// early in the cycle before, so the requester takes it at that cycle's falling edge.
task automatic busy_reads_in(logic [11:0] addr, longint unsigned at[$]);
  pdl_apb_item item;
  #0.1ns;
  foreach (at[i]) begin
    if (at[i] < cycle + 2) begin
      tb_error($sformatf("read of %h in %0d asked for in %0d", addr, at[i], cycle));
      return;
    end
    while (cycle + 1 < at[i]) begin
      @(posedge clk);
      #0.1ns;
    end
    item = new(addr, 0, 0, 0);
    apb_queue.push_back(item);
  end
  if (item != null) while (!item.done) @(posedge clk);
  foreach (at[i]) begin
    bit landed;
    landed = 0;
    foreach (busy_read_at[k]) if (busy_read_at[k] == at[i] && busy_read_addr[k] == addr) landed = 1;
    if (!landed) tb_error($sformatf("read of %h did not land in %0d", addr, at[i]));
  end
endtask

// The members run this from the restore vector. slow puts the read ahead of the first EXIT read
// that makes its answer BUSY.
function automatic void busy_program(bit slow, int unsigned retry_after, bit status_first,
                                     bit [63:0] mask, int unsigned mask_delay);
  int unsigned flags;
  flags = EXIT_RETRY_AFTER | (status_first ? EXIT_STATUS_FIRST : 0);
  program_clear(PROG_TEST);
  program_set(PROG_TEST, 0, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, 1, OP_FENCE);
  program_set(PROG_TEST, 2, OP_SET, SET_RREADY, 100);
  program_set(PROG_TEST, TAIL_WFI_STEP, OP_WFI);
  program_set(PROG_TEST, BUSY_MASK_STEP, OP_SET, SET_RREADY_MASK, mask[31:0], mask[63:32],
              mask_delay);
  if (slow) program_set(PROG_TEST, 5, OP_READ, SLOW_BASE, 0, 3);
  else program_set(PROG_TEST, 5, OP_DELAY, 0);
  program_set(PROG_TEST, 6, OP_EXIT, 0, flags, BUSY_EXIT_ID, retry_after);
  program_set(PROG_TEST, 7, OP_STATUS);
  program_set(PROG_TEST, 8, OP_FENCE);
endfunction

// Cycle of a core's n-th read handshake at a window offset, 0 if there is none
function automatic longint unsigned busy_window_read(int unsigned core, logic [11:0] offset,
                                                     int unsigned n);
  int unsigned seen;
  seen = 0;
  foreach (core_ar_taken[core][i])
    if (window_offset(core_ar_taken[core][i].addr, offset)) begin
      if (seen == n) return core_ar_taken[core][i].at;
      seen++;
    end
  return 0;
endfunction

// Cycle a core took an answer with this code, 0 if it took none
function automatic longint unsigned busy_taken(int unsigned core, logic [63:0] code);
  foreach (core_r_taken[core][i])
    if (core_r_taken[core][i].id == BUSY_EXIT_ID && core_r_taken[core][i].data == code)
      return core_r_taken[core][i].at;
  return 0;
endfunction

// First cycle an EXIT answer with this code was shown to a core, 0 if none was
function automatic longint unsigned busy_shown(int unsigned core, logic [63:0] code);
  foreach (core_r_shown[core][i])
    if (core_r_shown[core][i].id == BUSY_EXIT_ID && core_r_shown[core][i].data == code)
      return core_r_shown[core][i].at;
  return 0;
endfunction

// A cycle written relative to b
function automatic string busy_b(longint signed offset);
  return (offset < 0) ? $sformatf("b%0d", offset) : $sformatf("b+%0d", offset);
endfunction

function automatic longint signed busy_relative(longint unsigned at, longint unsigned wake,
                                                int slot);
  return (at == 0) ? -1 : longint'(at) - longint'(slot) - longint'(wake);
endfunction

// GROUP0 state in a cycle relative to the wake-up: EXIT from the cycle after the first EXIT
// read, LOCKED in b+2, and EXIT again from b+3 or from the cycle after a later retry
function automatic group_state_e busy_state_at(longint signed at, busy_times_t t);
  longint signed shown;
  if (at <= t.first_read) return GROUP_LOCKED;
  if (t.busy < 0) return GROUP_EXIT;
  if (at <= t.busy + 1) return GROUP_EXIT;
  shown = (t.retry + 1 > t.busy + 3) ? t.retry + 1 : t.busy + 3;
  return (at >= shown) ? GROUP_EXIT : GROUP_LOCKED;
endfunction

// One run. In BUSY_MEASURE and BUSY_BASELINE_MEASURE it fills times, otherwise it checks the run
// against them. shift moves the GROUP0 reads so that three runs cover every cycle. expiry is the
// first cycle the owner's availability pins show the exit timer, relative to the cycle the
// group is first shown in EXIT.
task automatic busy_run(core_mask_t members, busy_mode_e mode, int unsigned retry_after,
                        bit status_first, int unsigned shift, ref busy_times_t times,
                        output longint signed expiry);
  int core_of[MAX_SLOTS];
  int slot_of[NUM_CORES];
  int owner;
  int free_port;
  bit slow;
  bit [63:0] mask;
  int unsigned mask_delay;
  longint unsigned wake;
  longint unsigned heartbeat_at;
  longint unsigned mask_cycle;
  longint unsigned pins_at[NUM_CORES];
  longint unsigned reads[$];
  busy_times_t seen;
  string label;
  int unsigned waited;

  race_slots(members, core_of, slot_of);
  owner = core_of[0];
  free_port = -1;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (!members[c]) free_port = c;
  label = (mode == BUSY_BASELINE || mode == BUSY_BASELINE_MEASURE) ? "baseline" :
      status_first ? "STATUS in b+2" : $sformatf("retry in b+%0d", retry_after);
  label = $sformatf("%s, %s", label, mode.name());
  expiry = 0;

  // Programs: the retry's SUCCESS beat held from the cycle it is first shown
  slow = !(mode inside {BUSY_BASELINE, BUSY_BASELINE_MEASURE});
  mask = 0;
  mask_delay = 0;
  if (mode == BUSY_TIMER || mode == BUSY_BASELINE) begin
    mask = (64'h1 << BUSY_TIMER_HOLD) - 1;
    mask_delay = int'(times.success - times.mask_origin);
  end else if (mode == BUSY_HEARTBEAT_RUN) begin
    mask = (64'h1 << BUSY_HEARTBEAT_HOLD) - 1;
    mask_delay = int'(times.success - times.mask_origin);
  end
  busy_program(slow, status_first ? 2 : retry_after, status_first, mask, mask_delay);
  port_config[owner].slow_latency = BUSY_SLOW_LATENCY;
  u_irq.quiet_all();
  if ($countones(members) == 2) form_pair(members, PROG_TEST);
  else form_triple(members, PROG_TEST);
  if (mode inside {BUSY_TIMER, BUSY_BASELINE}) reg_write(REG_TIMER_EXIT, 32'd0);

  // Every member idle in WFI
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
  if (waited >= 4000) tb_error($sformatf("%s: members did not reach their WFI step", label));
  cycles(8);

  // The heartbeat runs out BUSY_HEARTBEAT_AFTER cycles after b, and a firewall copy waits for
  // the next group boundary
  heartbeat_at = 0;
  if (mode == BUSY_HEARTBEAT_RUN) begin
    longint signed lead;
    reg_write(REG_FW_CTRL, 32'h1);
    reg_write(REG_HEARTBEAT, BUSY_HEARTBEAT);
    heartbeat_at = busy_heartbeat_written;
    lead = longint'(BUSY_HEARTBEAT) - longint'(BUSY_HEARTBEAT_AFTER) - times.busy;
    while (longint'(cycle) < longint'(heartbeat_at) + lead - 1) @(negedge clk);
  end

  // Wake-up
  events_clear();
  for (int c = 0; c < NUM_CORES; c++) begin
    pins_at[c] = 0;
    core_r_shown[c].delete();
  end
  busy_read_at.delete();
  busy_read_addr.delete();
  busy_read_value.delete();
  u_irq.drive(0, owner, 1, 0.2ns);
  waited = 0;
  while (meip_rose[owner].size() == 0 && waited < 20) begin
    @(negedge clk);
    waited++;
  end
  if (meip_rose[owner].size() == 0) begin
    tb_error($sformatf("%s: interrupt did not reach core %0d", label, owner));
    return;
  end
  wake = meip_rose[owner][0];
  mask_cycle = 0;

  // Reads in the cycles around the first EXIT read and the BUSY answer
  if (mode inside {BUSY_TIMER, BUSY_BASELINE}) begin
    reads.push_back(wake + times.first_read - 1 + shift);
    reads.push_back(wake + times.first_read + 2 + shift);
    if (mode == BUSY_TIMER)
      for (int k = 0; k < 3; k++) reads.push_back(wake + times.busy + shift + 3 * k);
  end
  if (mode == BUSY_HEARTBEAT_RUN) reads.push_back(wake + times.busy + 3);
  fork
    busy_reads_in(mode == BUSY_HEARTBEAT_RUN ? REG_FW_STATUS : REG_GROUP0, reads);
    begin
      // First cycle each availability pin pair shows an error, and the cycle the mask starts
      // from, which the warm reset of the safe state clears
      for (int i = 0; i < 400; i++) begin
        @(posedge clk);
        if (mask_cycle == 0) mask_cycle = cores[owner].rready_mask_cycle;
        for (int p = 0; p < NUM_CORES; p++)
          if (pins_at[p] == 0 && frame_sm_availability[p] === 2'b00) pins_at[p] = cycle;
      end
    end
  join_any
  wait fork;

  // What the run did, in slot-0 time
  seen.first_read = busy_relative(busy_window_read(owner, WIN_OFS_EXIT, 0), wake, 0);
  seen.busy = busy_relative(busy_taken(owner, WIN_CODE_BUSY), wake, 0);
  seen.retry = busy_relative(busy_window_read(owner, WIN_OFS_EXIT, 1), wake, 0);
  seen.success = busy_relative(busy_shown(owner, WIN_CODE_SUCCESS), wake, 0);
  seen.mask_origin = longint'(mask_cycle) - longint'(mask_delay) - longint'(wake);
  if (mode == BUSY_MEASURE || mode == BUSY_BASELINE_MEASURE) begin
    times = seen;
    tb_info($sformatf("%s: first EXIT read %0d, BUSY %0d, retry %0d, SUCCESS shown %0d, mask origin %0d",
                      label, seen.first_read, seen.busy, seen.retry, seen.success,
                      seen.mask_origin));
    if (slow && (seen.busy < 0 || seen.success < 0 || seen.retry < 0))
      tb_error($sformatf("%s: no BUSY answer and retry", label));
    if (!slow && (seen.busy >= 0 || seen.success < 0))
      tb_error($sformatf("%s: first EXIT not answered SUCCESS at once", label));
    if (slow && !status_first && seen.retry != seen.busy + retry_after)
      tb_error($sformatf("%s: retry handed over in %0d, BUSY taken in %0d", label, seen.retry,
                         seen.busy));
    wait_group(0, GROUP_NONE, 400);
    cycles(10);
    reg_expect(REG_ERR_STATUS, 32'h0);
    return;
  end

  // The run repeats the measured one up to the held beat
  if (seen.first_read != times.first_read || seen.busy != times.busy ||
      seen.retry != times.retry || seen.success != times.success ||
      seen.mask_origin != times.mask_origin)
    tb_error($sformatf({"%s: run differs from the measured one (read %0d/%0d, BUSY %0d/%0d, ",
                        "retry %0d/%0d, SUCCESS %0d/%0d, mask origin %0d/%0d)"},
                       label, seen.first_read, times.first_read, seen.busy, times.busy,
                       seen.retry, times.retry, seen.success, times.success, seen.mask_origin,
                       times.mask_origin));

  // Every member took the BUSY answer in its own cycle b, and the held SUCCESS beat stays shown
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!members[c]) continue;
    if (slow && busy_relative(busy_taken(c, WIN_CODE_BUSY), wake, slot_of[c]) != times.busy)
      tb_error($sformatf("%s: core %0d took BUSY in %0d, b is %0d", label, c,
                         busy_relative(busy_taken(c, WIN_CODE_BUSY), wake, slot_of[c]), times.busy));
    if (busy_relative(busy_shown(c, WIN_CODE_SUCCESS), wake, slot_of[c]) != times.success)
      tb_error($sformatf("%s: core %0d was shown SUCCESS in %0d, slot 0 in %0d", label, c,
                         busy_relative(busy_shown(c, WIN_CODE_SUCCESS), wake, slot_of[c]),
                         times.success));
  end

  // STATUS read in the LOCKED cycle: the owner's word of a locked group
  if (status_first) begin
    longint signed status_read;
    logic [63:0] want;
    want = {54'h0, 1'b0, 1'b1, 1'b0, 2'b00, 1'b0, 2'($countones(members)), 2'(owner)};
    status_read = busy_relative(busy_window_read(owner, WIN_OFS_STATUS, 0), wake, 0);
    if (status_read != times.busy + 2)
      tb_error($sformatf("%s: STATUS handed over in %0d, b is %0d", label, status_read, times.busy));
    for (int c = 0; c < NUM_CORES; c++) begin
      bit found;
      if (!members[c]) continue;
      found = 0;
      foreach (cores[c].answers[i])
        if (cores[c].answers[i].tag == TAG_STATUS && cores[c].answers[i].when > wake) begin
          found = 1;
          if (cores[c].answers[i].data[63:0] != want || cores[c].answers[i].data[127:64] != want)
            tb_error($sformatf("%s: core %0d read STATUS %h, expected %h", label, c,
                               cores[c].answers[i].data[63:0], want));
          break;
        end
      if (!found) tb_error($sformatf("%s: core %0d took no STATUS answer", label, c));
    end
  end

  // GROUP0 in every cycle read
  if (mode != BUSY_HEARTBEAT_RUN)
    foreach (busy_read_at[i]) begin
      longint signed at;
      group_state_e want;
      if (busy_read_addr[i] != REG_GROUP0) continue;
      at = longint'(busy_read_at[i]) - longint'(wake);
      want = busy_state_at(at, times);
      tb_info($sformatf("%s: GROUP0 state %0d in %0d (%s)", label, busy_read_value[i][2:0], at,
                        busy_b(at - times.busy)));
      if (busy_read_value[i][2:0] != 3'(want))
        tb_error($sformatf("%s: GROUP0 reads state %0d in %0d (%s, first EXIT read %0d, retry %0d), expected %s",
                           label, busy_read_value[i][2:0], at, busy_b(at - times.busy),
                           times.first_read, times.retry, want.name()));
    end

  if (mode == BUSY_HEARTBEAT_RUN) begin
    longint signed due;
    // The heartbeat was written before the wake-up and nothing restarted it since
    due = longint'(heartbeat_at) + longint'(BUSY_HEARTBEAT);
    if (due < longint'(wake) + times.busy + 6)
      tb_error($sformatf("%s: case not hit, heartbeat due in %s", label,
                         busy_b(due - longint'(wake) - times.busy)));
    if (free_port < 0 || pins_at[free_port] == 0 || longint'(pins_at[free_port]) < due - 1 ||
        longint'(pins_at[free_port]) > due + 5)
      tb_error($sformatf("%s: heartbeat shown on port %0d in %0d (%s), due in %0d..%0d from the write in %0d",
                         label, free_port, pins_at[free_port],
                         busy_b(longint'(pins_at[free_port]) - longint'(wake) - times.busy),
                         due - 1, due + 5, heartbeat_at));
    else
      tb_info($sformatf("%s: heartbeat shown in %s, written %0d cycles before", label,
                        busy_b(longint'(pins_at[free_port]) - longint'(wake) - times.busy),
                        longint'(pins_at[free_port]) - longint'(heartbeat_at)));
    foreach (busy_read_at[i]) begin
      if (busy_read_addr[i] != REG_FW_STATUS) continue;
      if (busy_read_value[i][0] !== 1'b1)
        tb_error($sformatf("%s: FW_STATUS %h in %s, the copy was made before the exit ended",
                           label, busy_read_value[i],
                           busy_b(longint'(busy_read_at[i]) - longint'(wake) - times.busy)));
    end
    wait_group(0, GROUP_NONE, 400);
    cycles(10);
    reg_expect(REG_ERR_STATUS, 32'(1 << ERR_HEARTBEAT));
    reg_expect(REG_FW_STATUS, 32'h0, 32'h1);
    for (int c = 0; c < NUM_CORES; c++)
      if (members[c] && busy_taken(c, WIN_CODE_SUCCESS) == 0)
        tb_error($sformatf("%s: core %0d did not leave with SUCCESS", label, c));
    reg_write(REG_HEARTBEAT, 32'h0);
    return;
  end

  // Exit timer: no member takes the held beat, and the group is held in the safe state
  wait_group(0, GROUP_SAFE, 200);
  cycles(10);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_TIMER_EXIT));
  for (int c = 0; c < NUM_CORES; c++) begin
    if (!members[c]) continue;
    if (busy_taken(c, WIN_CODE_SUCCESS) != 0)
      tb_error($sformatf("%s: core %0d took the held SUCCESS beat", label, c));
    if (frame_core_reset[c] !== 1'b1)
      tb_error($sformatf("%s: core %0d not held after the exit timer", label, c));
  end
  if (pins_at[owner] == 0) begin
    tb_error($sformatf("%s: exit timer never shown", label));
    return;
  end
  begin
    longint signed shown_exit;
    shown_exit = slow ? ((times.retry + 1 > times.busy + 3) ? times.retry + 1 : times.busy + 3) :
        times.first_read + 1;
    expiry = longint'(pins_at[owner]) - longint'(wake) - shown_exit;
    tb_info($sformatf("%s: exit timer shown %0d cycles after the group was shown in EXIT in %0d",
                      label, expiry, shown_exit));
  end
endtask

// The group idles in WFI and an interrupt starts its exit, so every cycle after the wake-up
// repeats from run to run. The members read EXIT behind a slow read, so the answer is BUSY, and
// retry in b+1, b+2 or b+3, or read STATUS in b+2 and retry once it is answered, which is still
// in the LOCKED cycles. The retry's SUCCESS beat is then held by RREADY, so the group stays in
// EXIT until its exit timer expires, which must take as long as after a first EXIT read (the
// baseline), or, with the timer at its reset value, until a heartbeat written before the
// wake-up runs out, which the LOCKED cycles must not restart. Each case is measured once and
// then run from a frame reset per check.
task automatic test_exit_busy_locked(core_mask_t members);
  busy_times_t baseline;
  busy_times_t times;
  longint signed reference;
  longint signed expiry;
  error_limit = 200;

  // The slow read is handed to the interconnect at once
  for (int c = NUM_CORES - 1; c >= 0; c--)
    if (members[c]) port_config[c].ar_mode = READY_ALWAYS;
  busy_run(members, BUSY_BASELINE_MEASURE, 1, 0, 0, baseline, expiry);
  reference = 0;
  for (int shift = 0; shift < 2; shift++) begin
    busy_run(members, BUSY_BASELINE, 1, 0, shift, baseline, expiry);
    if (reference == 0) reference = expiry;
    else if (expiry != reference)
      tb_error($sformatf("baseline: exit timer shown after %0d and %0d cycles", reference, expiry));
  end
  if (reference < longint'(TIMER_MIN) || reference > longint'(TIMER_MIN) + 4)
    tb_error($sformatf("baseline: exit timer shown %0d cycles into EXIT, limit %0d", reference,
                       TIMER_MIN));
  for (int k = 1; k <= 4; k++) begin
    bit status_first;
    status_first = k == 4;
    busy_run(members, BUSY_MEASURE, k, status_first, 0, times, expiry);
    for (int shift = 0; shift < 3; shift++) begin
      busy_run(members, BUSY_TIMER, k, status_first, shift, times, expiry);
      if (expiry != reference)
        tb_error($sformatf("%s: exit timer shown %0d cycles into EXIT, %0d after a first EXIT read",
                           status_first ? "STATUS in b+2" : $sformatf("retry in b+%0d", k), expiry,
                           reference));
    end
    busy_run(members, BUSY_HEARTBEAT_RUN, k, status_first, 0, times, expiry);
  end
endtask

task automatic exit_busy_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_exit_busy_locked_pair": test_exit_busy_locked(4'b0101);
    "top_exit_busy_locked_triple": test_exit_busy_locked(4'b0111);
    default: found = 0;
  endcase
endtask
