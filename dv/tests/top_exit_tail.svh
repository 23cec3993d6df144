// Divergence in a group's exit tail
//
// One member flips its WFI output (odd seeds) or its halt status (even seeds) for one cycle, in
// the cycle it takes the EXIT SUCCESS answer or one or two cycles before or after it. An output
// driven up to and including that cycle is driven while locked and must be compared. One driven
// from the release cycle on is a free core's. Each run starts from a frame reset, and a first run
// without a flip measures where each member takes the answer.

localparam int unsigned TAIL_EXIT_ID = 5;
localparam int unsigned TAIL_WFI_STEP = 3;

// EXIT from an idle group, started by an interrupt so that the answer lands at a known cycle
function automatic void tail_program(int unsigned index);
  program_clear(index);
  program_set(index, 0, OP_TRAFFIC, 20, TF_MIXED);
  program_set(index, 1, OP_FENCE);
  program_set(index, 2, OP_SET, SET_RREADY, 100);
  program_set(index, TAIL_WFI_STEP, OP_WFI);
  program_set(index, 4, OP_DELAY, 6);
  program_set(index, 5, OP_EXIT, 0, 0, TAIL_EXIT_ID);
  program_set(index, 6, OP_DELAY, 10);
  program_set(index, 7, OP_TRAFFIC, 10, TF_MIXED);
  program_set(index, 8, OP_FENCE);
endfunction

// Warm reset edges of the cores, to see a released core put back in reset
longint unsigned tail_reset_rose[NUM_CORES][$];
core_mask_t tail_reset_q;

always @(posedge clk) begin
  for (int c = 0; c < NUM_CORES; c++)
    if (tail_reset_q[c] === 1'b0 && frame_core_reset[c] === 1'b1) tail_reset_rose[c].push_back(cycle);
  tail_reset_q <= frame_core_reset;
end

// Cycle a core took its EXIT SUCCESS answer, from the pins
function automatic longint unsigned tail_handshake(int unsigned core);
  foreach (core_r_taken[core][i])
    if (core_r_taken[core][i].id == TAIL_EXIT_ID && core_r_taken[core][i].data == WIN_CODE_SUCCESS)
      return core_r_taken[core][i].at;
  return 0;
endfunction

// What the specification says about one flip. The pins show a divergence that member k drives
// in cycle u at u-k+4 in a pair and u-k+5 in a triple (slot-0 time). A member released at least
// two cycles before the pins show it is a free core by then, and one released later may or may
// not be caught by the reaction, which the specification does not order against the release.
typedef struct {
  bit detect;
  err_src_e source;
  core_mask_t named;
  longint unsigned pins_at;
} tail_expect_t;

function automatic tail_expect_t tail_predict(int unsigned size, core_mask_t live, int unsigned core,
                                              int unsigned slot, int offset,
                                              longint unsigned slot0_answer);
  tail_expect_t e;
  e.detect = offset <= 0;
  e.pins_at = slot0_answer + longint'(offset) + ((size == 2) ? 4 : 5);
  if (size == 2) begin
    e.source = ERR_MISMATCH;
    e.named = live;
  end else if ($countones(live) == 3) begin
    e.source = ERR_OUTVOTE;
    e.named = core_mask_t'(1 << core);
  end else begin
    e.source = ERR_NO_MAJORITY;
    e.named = live;
  end
  return e;
endfunction

// One run. slot < 0 measures the answer cycles into answer_delay (relative to the slot-0 time
// of the wake-up interrupt). Otherwise the member of that slot flips its output at offset from
// its answer. good is set if every check held.
task automatic tail_run(core_mask_t members, int outvoted_slot, int slot, int offset,
                        inject_e kind, ref longint signed answer_delay[MAX_SLOTS], output bit good);
  int unsigned size;
  int unsigned errors_before;
  int core_of[MAX_SLOTS];
  int slot_of[NUM_CORES];
  core_mask_t live;
  int first;
  int port;
  longint unsigned wake;
  longint unsigned handshake[NUM_CORES];
  longint unsigned flip_at;
  int unsigned waited;
  logic [31:0] status;
  logic [31:0] ports;
  logic [31:0] first_error;
  tail_expect_t e;
  core_mask_t held;
  string label;

  errors_before = error_count;
  size = $countones(members);
  label = (slot < 0) ? "measure" : $sformatf("slot %0d offset %0d", slot, offset);
  for (int k = 0; k < MAX_SLOTS; k++) core_of[k] = -1;
  begin
    int n;
    n = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      slot_of[c] = -1;
      if (!members[c]) continue;
      slot_of[c] = (size == 2) ? 2 * n : n;
      core_of[slot_of[c]] = c;
      n++;
    end
  end
  port = core_of[0];
  live = members;
  if (outvoted_slot >= 0) live[core_of[outvoted_slot]] = 0;
  first = -1;
  for (int k = MAX_SLOTS - 1; k >= 0; k--) if (core_of[k] >= 0 && live[core_of[k]]) first = core_of[k];

  // Group
  tail_program(PROG_TEST);
  u_irq.quiet_all();
  if (size == 2) form_pair(members, PROG_TEST);
  else form_triple(members, PROG_TEST);
  if (outvoted_slot >= 0) begin
    inject(core_of[outvoted_slot], INJECT_WFI, cycle + 3);
    cycles(40);
    if (!model.group_degraded[0] || model.group_state[0] != GROUP_LOCKED)
      tb_error($sformatf("%s: slot %0d was not outvoted", label, outvoted_slot));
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

  // Wake-up, seen at the first live member's pin
  events_clear();
  for (int c = 0; c < NUM_CORES; c++) tail_reset_rose[c].delete();
  u_irq.drive(0, port, 1, 0.2ns);
  waited = 0;
  while (meip_rose[first].size() == 0 && waited < 20) begin
    @(negedge clk);
    waited++;
  end
  if (meip_rose[first].size() == 0) begin
    tb_error($sformatf("%s: interrupt did not reach core %0d", label, first));
    good = 0;
    return;
  end
  wake = meip_rose[first][0] - slot_of[first];

  // Flip
  if (slot >= 0) begin
    flip_at = longint'(wake) + answer_delay[slot] + offset;
    if (flip_at < cycle + 2) tb_error($sformatf("%s: flip at %0d scheduled too late", label, flip_at));
    inject(core_of[slot], kind, flip_at);
  end

  // Exit and reaction
  waited = 0;
  while (!(model.group_state[0] inside {GROUP_NONE, GROUP_SAFE}) && waited < 600) begin
    @(negedge clk);
    waited++;
  end
  cycles(40);
  reg_read(REG_ERR_STATUS, status);
  reg_read(REG_ERR_PORT, ports);
  reg_read(REG_ERR_FIRST, first_error);
  for (int c = 0; c < NUM_CORES; c++) handshake[c] = live[c] ? tail_handshake(c) : 0;
  for (int c = 0; c < NUM_CORES; c++)
    if (live[c] && handshake[c] == 0) tb_error($sformatf("%s: core %0d took no EXIT SUCCESS answer", label, c));

  if (slot < 0) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!live[c] || handshake[c] == 0) continue;
      answer_delay[slot_of[c]] = longint'(handshake[c]) - longint'(wake);
      if (answer_delay[slot_of[c]] - slot_of[c] != answer_delay[slot_of[first]] - slot_of[first])
        tb_error($sformatf("%s: core %0d took the answer in %0d, not %0d cycles after slot %0d",
                           label, c, handshake[c], slot_of[c] - slot_of[first], slot_of[first]));
      foreach (flag_rose[c][i])
        if (flag_rose[c][i] + 6 >= handshake[c] && flag_rose[c][i] <= handshake[c] + 6)
          tb_error($sformatf("%s: core %0d raised WFI or halted in %0d", label, c, flag_rose[c][i]));
    end
    if (status != (outvoted_slot >= 0 ? 32'(1 << ERR_OUTVOTE) : 0))
      tb_error($sformatf("%s: ERR_STATUS %h without a flip", label, status));
    tb_info($sformatf("%s: answer delays %0d %0d %0d after wake-up %0d", label, answer_delay[0],
                      answer_delay[1], answer_delay[2], wake));
    good = error_count == errors_before;
    return;
  end

  // The flip must sit at the intended offset from the member's answer, seen at the pins
  begin
    int culprit;
    bit seen;
    culprit = core_of[slot];
    seen = 0;
    foreach (flag_rose[culprit][i]) begin
      longint signed at;
      at = longint'(flag_rose[culprit][i]) - longint'(handshake[culprit]);
      if (at == offset) seen = 1;
      else if (at >= -6 && at <= 6)
        tb_error($sformatf("%s: core %0d raised WFI or halted in %0d", label, culprit,
                           flag_rose[culprit][i]));
    end
    if (!seen)
      tb_error($sformatf("%s: core %0d flipped its output in %0d, not at offset %0d from its answer in %0d",
                         label, culprit, flip_at, offset, handshake[culprit]));
  end

  // Errors
  e = tail_predict(size, live, core_of[slot], slot, offset, handshake[core_of[slot]] - slot);
  begin
    logic [31:0] want_status;
    logic [31:0] named_ports;
    logic [31:0] allowed_ports;
    int lowest;
    want_status = (outvoted_slot >= 0) ? 32'(1 << ERR_OUTVOTE) : 0;
    named_ports = 0;
    allowed_ports = (outvoted_slot >= 0) ? 32'(members) : 0;
    lowest = -1;
    if (e.detect) begin
      bit avail;
      avail = ERR_AVAILABILITY_MASK[e.source];
      want_status |= 32'(1 << e.source);
      for (int c = NUM_CORES - 1; c >= 0; c--) if (e.named[c]) lowest = c;
      named_ports = avail ? {20'h0, e.named, 8'h0} : {28'h0, e.named};
      allowed_ports |= avail ? {20'h0, members, 8'h0} : {28'h0, members};
    end
    allowed_ports |= named_ports;
    if (status != want_status)
      tb_error($sformatf("%s: ERR_STATUS %h, expected %h", label, status, want_status));
    if ((ports & named_ports) != named_ports || (ports & ~allowed_ports) != 0)
      tb_error($sformatf("%s: ERR_PORT %h, expected %h and at most %h", label, ports, named_ports,
                         allowed_ports));
    if (outvoted_slot < 0 && e.detect &&
        first_error != (32'h8000_0000 | (32'(lowest) << 8) | 32'(e.source)))
      tb_error($sformatf("%s: ERR_FIRST %h, expected source %s core %0d", label, first_error,
                         e.source.name(), lowest));
  end

  // Reaction: a member released well before the pins show the error runs on as a free core
  held = 0;
  for (int c = 0; c < NUM_CORES; c++) begin
    longint unsigned release_at;
    if (!live[c] || handshake[c] == 0) continue;
    release_at = handshake[c] + 1;
    foreach (tail_reset_rose[c][i]) if (tail_reset_rose[c][i] > release_at) held[c] = 1;
    if (held[c] && !(e.detect && release_at + 1 >= e.pins_at))
      tb_error($sformatf("%s: core %0d released in %0d was put back in warm reset", label, c,
                         release_at));
  end
  if (!e.detect && model.group_state[0] != GROUP_NONE)
    tb_error($sformatf("%s: group did not dissolve", label));

  tb_info($sformatf({"%s: core %0d answer %0d flip %0d, pins due %0d, ERR_STATUS %h ERR_PORT %h ",
                     "ERR_FIRST %h, reset after release %b"}, label, core_of[slot],
                    handshake[core_of[slot]], flip_at, e.pins_at, status, ports, first_error, held));
  good = error_count == errors_before;
endtask

// Sweep every live slot and offset
task automatic test_exit_tail(core_mask_t members, int outvoted_slot);
  longint signed answer_delay[MAX_SLOTS];
  string failed;
  bit good;
  int unsigned size;
  int unsigned seed;
  inject_e kind;
  size = $countones(members);
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  kind = seed[0] ? INJECT_WFI : INJECT_HALTED;
  error_limit = 400;
  answer_delay = '{0, 0, 0};
  failed = "";
  tail_run(members, outvoted_slot, -1, 0, kind, answer_delay, good);
  if (!good) return;
  for (int slot = 0; slot < MAX_SLOTS; slot++) begin
    if (size == 2 && slot == 1) continue;
    if (slot == outvoted_slot) continue;
    for (int offset = -2; offset <= 2; offset++) begin
      tail_run(members, outvoted_slot, slot, offset, kind, answer_delay, good);
      if (!good) failed = {failed, $sformatf(" %0d/%0d", slot, offset)};
    end
  end
  if (failed != "") tb_info($sformatf("failed slot/offset:%s", failed));
endtask

task automatic exit_tail_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_tail_pair": test_exit_tail(4'b0101, -1);
    "top_tail_triple_port0": test_exit_tail(4'b0111, -1);
    "top_tail_triple_port1": test_exit_tail(4'b1110, -1);
    "top_tail_degraded_slots12": test_exit_tail(4'b0111, 0);
    "top_tail_degraded_slots01": test_exit_tail(4'b0111, 2);
    default: found = 0;
  endcase
endtask
