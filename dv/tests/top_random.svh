// Random regrouping: an event generator drives joins, exits, errors, resets and settings

typedef enum int {
  EV_JOIN_APB,
  EV_JOIN_REQUEST,
  EV_JOIN_TRIGGER,
  EV_JOIN_TOGETHER,
  EV_EXIT,
  EV_LONE_JOIN,
  EV_STRAY_EXIT,
  EV_DIVERGE,
  EV_SAFE_RELEASE,
  EV_ISO_RELEASE,
  EV_SELFTEST,
  EV_CLEAR_ERRORS,
  EV_WARM_FREE,
  EV_WARM_OWNER,
  EV_FW_SHADOW,
  EV_FW_COMMIT,
  EV_TIMER,
  EV_HEARTBEAT,
  EV_BACKPRESSURE,
  EV_ELIGIBLE,
  EV_READ_STATUS,
  EV_CST,
  EV_HALT,
  EV_WIN_BASE,
  EV_WINDOW_ILLEGAL,
  EV_FRAME_RESET,
  EV_INTERRUPTS
} random_event_e;

localparam int unsigned NUM_RANDOM_EVENTS = 27;

// Event kinds drawn unless +EVENTS gives another mask, one bit per kind. HEARTBEAT writes are
// drawn only by top_random_heartbeat.
localparam logic [NUM_RANDOM_EVENTS-1:0] RANDOM_EVENTS_DEFAULT = 27'h03D_FFFF;

// top_random_full adds halt requests, WIN_BASE moves, illegal window accesses, rst_ni and
// platform interrupt lines on every core
localparam logic [NUM_RANDOM_EVENTS-1:0] RANDOM_EVENTS_FULL = 27'h7FD_FFFF;

// One event, drawn once per event from the test's own generator, so that both simulators draw
// the same stream
class pdl_random_event;
  random_event_e kind;
  int unsigned gap;
  int unsigned pick;
  int unsigned size;
  int unsigned length;
  logic [31:0] value;
  bit illegal;
  int unsigned variant;

  // Weight of each event kind, in the order of random_event_e
  static int unsigned kind_weight[NUM_RANDOM_EVENTS] = '{
      10, 8, 6, 3, 20, 3, 3, 5, 8, 8, 3, 6, 4, 3, 4, 3, 3, 2, 5, 2, 3, 3, 5, 3, 4, 2, 3};

  function automatic int unsigned below(ref bit [63:0] rng, input int unsigned limit);
    return int'(rng_next(rng) % limit);
  endfunction

  function automatic void draw(ref bit [63:0] rng);
    int unsigned total;
    int unsigned point;
    total = 0;
    foreach (kind_weight[k]) total += kind_weight[k];
    point = below(rng, total);
    foreach (kind_weight[k]) begin
      if (point < kind_weight[k]) begin
        kind = random_event_e'(k);
        break;
      end
      point -= kind_weight[k];
    end

    // Gaps of 2 to 10, 11 to 60 and 61 to 200 cycles, weighted 2, 5 and 3 per value
    point = below(rng, 9 * 2 + 50 * 5 + 140 * 3);
    if (point < 18) gap = 2 + point / 2;
    else if (point < 268) gap = 11 + (point - 18) / 5;
    else gap = 61 + (point - 268) / 3;

    pick = below(rng, 1024);
    size = (below(rng, 10) < 6) ? 2 : 3;
    length = 1 + below(rng, 24);
    value = 32'(rng_next(rng));
    illegal = below(rng, 100) < 15;
    variant = below(rng, 16);
  endfunction
endclass

// Picks the next event that the model's state allows, or now and then one it forbids
class pdl_random_generator;
  pdl_ref_model model;
  pdl_random_event event_item;
  bit [NUM_RANDOM_EVENTS-1:0] enabled;
  int unsigned drawn[NUM_RANDOM_EVENTS];
  int unsigned done[NUM_RANDOM_EVENTS];
  int unsigned forced[NUM_RANDOM_EVENTS];

  bit [63:0] rng;

  function new(pdl_ref_model model);
    this.model = model;
    event_item = new();
    rng = test_seed(64'he7e47);
    enabled = RANDOM_EVENTS_DEFAULT;
  endfunction

  function core_mask_t free_running();
    core_mask_t mask;
    for (int c = 0; c < NUM_CORES; c++)
      mask[c] = !model.member[c] && !model.isolated[c] && !model.platform_held[c] &&
          cores[c].running && !cores[c].reset_q;
    return mask;
  endfunction

  function core_mask_t untested_running();
    core_mask_t mask;
    mask = free_running();
    for (int c = 0; c < NUM_CORES; c++) mask[c] &= model.untested[c];
    return mask;
  endfunction

  function int locked_group();
    int found[$];
    for (int g = 0; g < NUM_GROUPS; g++) if (model.group_state[g] == GROUP_LOCKED) found.push_back(g);
    if (found.size() == 0) return -1;
    return found[event_item.pick % found.size()];
  endfunction

  function int group_in(group_state_e state);
    for (int g = 0; g < NUM_GROUPS; g++) if (model.group_state[g] == state) return g;
    return -1;
  endfunction

  function core_mask_t isolated_free();
    core_mask_t mask;
    for (int c = 0; c < NUM_CORES; c++) mask[c] = model.isolated[c] && model.port_group(c) < 0;
    return mask;
  endfunction

  // A command left over from before the core's last warm reset is never taken
  function bit mail_pending(int c, op_e kind);
    return (mailbox_valid[c] && mailbox_op[c].kind == kind &&
            mailbox_resets[c] == cores[c].resets_seen && !cores[c].reset_q) ||
        (cores[c].mail_active && cores[c].mail_op.kind == kind);
  endfunction

  // The specification leaves open in which cycle a SELFTEST write ends the untested state, so
  // a join request is kept apart from a self-test in flight
  function bit selftest_busy();
    for (int c = 0; c < NUM_CORES; c++)
      if ((cores[c].running && cores[c].pc == 0) || mail_pending(c, OP_SELFTEST)) return 1;
    return 0;
  endfunction

  function bit request_busy();
    for (int c = 0; c < NUM_CORES; c++) if (mail_pending(c, OP_REQUEST)) return 1;
    return model.request_at.size() != 0 || model.join_state != JOIN_IDLE;
  endfunction

  // The trigger's request lands two or three cycles after its edge, so a trigger is kept apart
  // from a group that may dissolve and from warm reset pulses
  function bit trigger_busy();
    // A REQUEST that a halted or called core takes late can land beside the trigger's
    for (int c = 0; c < NUM_CORES; c++) if (mail_pending(c, OP_REQUEST)) return 1;
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model.group_state[g] == GROUP_EXIT || model.exit_success[g]) return 1;
    for (int p = 0; p < NUM_CORES; p++)
      if (u_irq.meip_o[p] && (exit_raised[p] || model.port_group(p) >= 0)) return 1;
    return cycle < pulse_until + 4;
  endfunction

  // The model learns the end of a comparator self-test only from the next CST_STATUS poll, so
  // a join is kept apart from a self-test that may have ended by the time the event is done,
  // after its gap
  function bit cst_ending();
    return model.cst_busy && cycle + event_item.gap + 8 >= model.cst_start_at + 2 * CMP_W - 4;
  endfunction

  function bit apart(random_event_e kind);
    if (kind inside {EV_JOIN_TRIGGER, EV_JOIN_TOGETHER})
      return !selftest_busy() && !trigger_busy() && !cst_ending();
    if (kind inside {EV_JOIN_APB, EV_JOIN_REQUEST}) return !selftest_busy() && !cst_ending();
    if (kind inside {EV_ISO_RELEASE, EV_SELFTEST}) return !request_busy() && !selftest_busy();
    if (kind == EV_CST) return !request_busy() && !model.cst_busy;

    // The cycle in which a new group takes the lower free number is left open, so a
    // SAFE_RELEASE is kept apart from a join that may form a group
    if (kind == EV_SAFE_RELEASE) return model.join_state == JOIN_IDLE && model.join_group < 0;
    return 1;
  endfunction

  // Whether the event can do what it is meant to in the model's state
  function bit legal(random_event_e kind);
    string reason;
    case (kind)
      EV_JOIN_APB, EV_JOIN_TRIGGER, EV_JOIN_TOGETHER:
      return !model.refuse_reason(event_item.size, reason);
      EV_JOIN_REQUEST:
      return !model.refuse_reason(event_item.size, reason) && free_running() != 0;
      EV_EXIT, EV_DIVERGE, EV_WARM_OWNER: return locked_group() >= 0;
      EV_LONE_JOIN, EV_STRAY_EXIT, EV_WARM_FREE, EV_WINDOW_ILLEGAL: return free_running() != 0;
      EV_SAFE_RELEASE: return group_in(GROUP_SAFE) >= 0;
      EV_ISO_RELEASE: return isolated_free() != 0;
      EV_SELFTEST: return untested_running() != 0;
      EV_FW_SHADOW: return !model.fw_pending;
      EV_FW_COMMIT: return !model.fw_pending;
      default: return 1;
    endcase
  endfunction

  // Events that may be done against the rules, for a refusal or an error response
  function bit may_force(random_event_e kind);
    return kind inside {EV_JOIN_APB, EV_JOIN_REQUEST, EV_JOIN_TRIGGER, EV_JOIN_TOGETHER,
                        EV_SAFE_RELEASE, EV_ISO_RELEASE, EV_FW_SHADOW, EV_FW_COMMIT};
  endfunction

  function pdl_random_event next();
    for (int attempt = 0; attempt < 6; attempt++) begin
      event_item.draw(rng);
      if (!enabled[event_item.kind] || !apart(event_item.kind)) continue;
      drawn[event_item.kind]++;
      if (legal(event_item.kind)) return event_item;
      if (event_item.illegal && may_force(event_item.kind)) begin
        forced[event_item.kind]++;
        return event_item;
      end
    end
    event_item.kind = EV_READ_STATUS;
    return event_item;
  endfunction
endclass

// Program of every core: free loop, join on a call, exit on the machine external interrupt
localparam int unsigned PROG_RANDOM = 24;
localparam int unsigned RANDOM_LOOP = 2;

function automatic void random_program();
  program_clear(PROG_RANDOM);
  program_set(PROG_RANDOM, 0, OP_SELFTEST, SIGNATURE);
  program_set(PROG_RANDOM, 1, OP_STATUS);
  program_set(PROG_RANDOM, 2, OP_TRAFFIC, 12, TF_MIXED | TF_SAFETY | TF_ERRORS);
  program_set(PROG_RANDOM, 3, OP_IF_CALL, 7);
  program_set(PROG_RANDOM, 4, OP_IF_MEIP, 10);
  program_set(PROG_RANDOM, 5, OP_MAILBOX);
  program_set(PROG_RANDOM, 6, OP_GOTO, RANDOM_LOOP);
  program_set(PROG_RANDOM, 7, OP_FENCE);
  program_set(PROG_RANDOM, 8, OP_JOIN);
  program_set(PROG_RANDOM, 9, OP_GOTO, RANDOM_LOOP);
  program_set(PROG_RANDOM, 10, OP_FENCE);
  program_set(PROG_RANDOM, 11, OP_EXIT);
  program_set(PROG_RANDOM, 12, OP_STATUS);
  program_set(PROG_RANDOM, 13, OP_GOTO, RANDOM_LOOP);
endfunction

pdl_random_generator generator;
longint unsigned pulse_until;
int unsigned exit_wanted[NUM_CORES];
int unsigned random_length;

function automatic int pick_core(core_mask_t mask, int unsigned pick);
  int found[$];
  for (int c = 0; c < NUM_CORES; c++) if (mask[c]) found.push_back(c);
  if (found.size() == 0) return -1;
  return found[pick % found.size()];
endfunction

function automatic void post_mail(int c, op_e kind, logic [63:0] a = 0, logic [31:0] b = 0,
                                  logic [31:0] d = 0);
  mailbox_op[c] = '{kind, a, b, 30 + c, d};
  mailbox_resets[c] = cores[c].resets_seen;
  mailbox_valid[c] = 1;
endfunction

// Exit requests stay raised on the owner's line until the group leaves LOCKED. Lines that the
// interrupt model toggles on its own are left to it.
bit exit_raised[NUM_CORES];

task automatic exit_keeper();
  forever begin
    @(negedge clk);
    for (int p = 0; p < NUM_CORES; p++) begin
      int g;
      if (!u_irq.meip_o[p] || !exit_raised[p]) continue;
      g = model.port_group(p);
      if (g < 0 || model.group_state[g] != GROUP_LOCKED || !model.member[p] ||
          cycle > exit_wanted[p] + 3000) begin
        exit_raised[p] = 0;
        u_irq.drive(0, p, 0, 0.37ns);
      end
    end
  end
endtask

// The model learns the end of a comparator self-test from CST_STATUS reads
task automatic poll_cst();
  fork
    begin
      logic [31:0] data;
      do begin
        cycles(60);
        reg_read(REG_CST_STATUS, data);
      end while (data[0] && model.cst_busy);
    end
  join_none
endtask

task automatic restore_timer(logic [11:0] addr, int unsigned delay);
  fork
    begin
      cycles(delay);
      reg_write(addr, 32'd1024);
    end
  join_none
endtask

task automatic pulse_reset(int unsigned core, int unsigned length);
  if (cycle + length + 2 > pulse_until) pulse_until = cycle + length + 2;
  fork
    begin
      plat_reset_req[core] <= 1;
      cycles(length);
      plat_reset_req[core] <= 0;
    end
  join_none
endtask

task automatic pulse_halt(int unsigned core, int unsigned length);
  fork
    begin
      plat_halt_req[core] <= 1;
      cycles(length);
      plat_halt_req[core] <= 0;
    end
  join_none
endtask

// rst_ni in mid-traffic, asserted anywhere in a cycle, with the interconnect reset alongside.
// APB transfers wait while it is low, and a read is set up in the first cycle after the
// release. The reset spans at least two clock edges. Released after one, the bound checkers'
// disable iff would read rst_ni already high at that edge while their $past still holds the
// value from before the reset.
task automatic random_frame_reset(pdl_random_event ev);
  pdl_apb_item probe;
  while (apb_queue.size() != 0 || u_apb.busy) @(posedge clk);
  apb_hold = 1;
  frame_reset_assert(0.05ns + 0.8ns * (ev.variant % 8) / 8);
  cycles(2 + ev.length % 6);
  rst_ni <= 1;
  probe = new(REG_CYCLE_LO, 0, 0, 0);
  apb_queue.push_back(probe);
  apb_hold = 0;
  @(posedge clk);
  while (!probe.done) @(posedge clk);
  set_restore(PROG_RANDOM);
endtask

// A window access against the rules: a burst, a size above 8 bytes, an unknown offset, or a
// read of a write offset and the reverse
function automatic void window_illegal(int c, pdl_random_event ev);
  logic [11:0] offset;
  bit write;
  int unsigned len;
  int unsigned size;
  write = ev.pick[0];
  len = 0;
  size = 3;
  offset = write ? WIN_OFS_REQUEST : WIN_OFS_STATUS;
  case (ev.variant % 4)
    0: len = 1 + ev.length % 15;
    1: size = 4;
    2: offset = 12'h028 + 12'(8 * (ev.value % 400));
    default: offset = write ? WIN_OFS_STATUS : WIN_OFS_SELFTEST;
  endcase
  post_mail(c, OP_WINDOW, offset, {13'h0, 3'(size), 8'(len), 7'h0, write}, ev.value[9:8] % 3);
endfunction

task automatic random_join(pdl_random_event ev, random_event_e kind);
  int c;
  logic [31:0] size;
  size = (ev.illegal && ev.variant < 4) ? 32'(ev.variant % 2) : 32'(ev.size);
  case (kind)
    EV_JOIN_APB: reg_write(REG_JOIN_CMD, size);
    EV_JOIN_REQUEST: begin
      c = pick_core(generator.free_running(), ev.pick);
      if (c >= 0) post_mail(c, OP_REQUEST, size);
    end
    EV_JOIN_TRIGGER: begin
      reg_write(REG_JOIN_CFG, 32'h10 | size[1:0]);
      u_irq.pulse_trigger(4, 0.1ns + 1.0ns * (ev.variant % 8) / 8);
    end
    default: begin
      // APB, trigger and REQUEST close together: only the first can open the join
      reg_write(REG_JOIN_CFG, 32'h10 | size[1:0]);
      c = pick_core(generator.free_running(), ev.pick);
      if (c >= 0) post_mail(c, OP_REQUEST, 32'(ev.size));
      fork
        u_irq.pulse_trigger(4, 0.1ns + 1.0ns * (ev.variant % 8) / 8);
      join_none
      cycles(ev.variant % 4);
      reg_write(REG_JOIN_CMD, size);
    end
  endcase
endtask

task automatic random_event(pdl_random_event ev);
  int c;
  int g;
  logic [31:0] data;
  case (ev.kind)
    EV_JOIN_APB, EV_JOIN_REQUEST, EV_JOIN_TRIGGER, EV_JOIN_TOGETHER: random_join(ev, ev.kind);
    EV_EXIT: begin
      g = generator.locked_group();
      if (g >= 0) begin
        exit_wanted[model.group_port[g]] = cycle;
        exit_raised[model.group_port[g]] = 1;
        u_irq.drive(0, model.group_port[g], 1, 0.21ns);
      end
    end
    EV_LONE_JOIN: begin
      c = pick_core(generator.free_running(), ev.pick);
      if (c >= 0) post_mail(c, OP_JOIN);
    end
    EV_STRAY_EXIT: begin
      c = pick_core(generator.free_running(), ev.pick);
      if (c >= 0) post_mail(c, OP_EXIT);
    end
    EV_DIVERGE: begin
      inject_e kinds[8] = '{INJECT_PAYLOAD, INJECT_VALID, INJECT_RREADY, INJECT_BREADY,
                            INJECT_HALTED, INJECT_WFI, INJECT_STATE, INJECT_EXIT};
      g = generator.locked_group();
      if (g >= 0) begin
        c = pick_core(model.group_live[g], ev.pick);
        case (c)
          0: gen_core[0].u_core.schedule(kinds[ev.variant % 8], cycle + 3);
          1: gen_core[1].u_core.schedule(kinds[ev.variant % 8], cycle + 3);
          2: gen_core[2].u_core.schedule(kinds[ev.variant % 8], cycle + 3);
          default: gen_core[3].u_core.schedule(kinds[ev.variant % 8], cycle + 3);
        endcase
        tb_info($sformatf("random: core %0d diverges (%s)", c, kinds[ev.variant % 8].name()));
      end
    end
    EV_SAFE_RELEASE: begin
      reg_read(REG_ERR_FIRST, data);
      reg_write(REG_SAFE_RELEASE, ev.illegal ? 32'(ev.variant % 4) :
                32'(1 << generator.group_in(GROUP_SAFE)));
    end
    EV_ISO_RELEASE: begin
      logic [63:0] expect_value;
      expect_value = (ev.variant < 3) ? SIGNATURE_BAD : SIGNATURE;
      reg_write(REG_SELFTEST_EXP_LO, expect_value[31:0]);
      reg_write(REG_SELFTEST_EXP_HI, expect_value[63:32]);
      if (ev.illegal) reg_write(REG_ISO_RELEASE, 32'(1 << (ev.pick % NUM_CORES)));
      else begin
        c = pick_core(generator.isolated_free(), ev.pick);
        reg_write(REG_ISO_RELEASE, ev.variant[0] ? 32'(generator.isolated_free()) : 32'(1 << c));
      end
    end
    EV_SELFTEST: begin
      c = pick_core(generator.untested_running(), ev.pick);
      reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
      reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
      if (c >= 0) post_mail(c, OP_SELFTEST, ev.variant < 4 ? SIGNATURE_BAD : SIGNATURE);
    end
    EV_CLEAR_ERRORS: begin
      reg_read_all_errors();
      reg_write(REG_ERR_PORT, 32'h0000_0F0F);
      reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
      if (ev.variant < 8) reg_write(REG_ERR_FIRST, 32'h8000_0000);
    end
    EV_WARM_FREE: begin
      c = pick_core(generator.free_running(), ev.pick);
      if (c >= 0) pulse_reset(c, 1 + ev.length);
    end
    EV_WARM_OWNER: begin
      g = generator.locked_group();
      if (g >= 0) begin
        // Now and then a member that does not own the port, whose request is ignored. The
        // specification leaves open whether an owner isolated out of its triple can still
        // warm-reset the group, so such an owner's request is not drawn.
        c = (ev.variant < 4) ? pick_core(model.group_live[g], ev.pick) : model.group_port[g];
        if (model.group_live[g][c]) pulse_reset(c, 1 + ev.length);
      end
    end
    EV_FW_SHADOW: begin
      int n;
      logic [27:0] base;
      n = ev.pick % NUM_REGIONS;
      base = SAFETY_BASE[39:12] + 28'(ev.value % 48);
      case (ev.variant % 3)
        0: reg_write(region_reg(n, 0), {4'h0, base});
        1: reg_write(region_reg(n, 1), {4'h0, base + 28'(ev.length)});
        default: reg_write(region_reg(n, 2), 32'(ev.value[7:0] > 60));
      endcase
    end
    EV_FW_COMMIT: reg_write(REG_FW_CTRL, 32'h1);
    EV_TIMER: begin
      logic [31:0] limit;
      logic [11:0] addr;
      limit = (ev.variant < 5) ? 32'(ev.value % 40) : (ev.variant < 10) ? 32'(64 + ev.value % 600) :
          32'd1024;
      addr = REG_TIMER_BARRIER + 12'(4 * (ev.pick % NUM_TIMERS));
      reg_write(addr, limit);

      // A short limit ends most joins or groups it meets, so it is put back after a while
      if (limit != 1024) restore_timer(addr, 200 + ev.value % 1000);
    end
    EV_HEARTBEAT: begin
      logic [31:0] window;
      window = (ev.variant < 6) ? 32'h0 : (ev.variant < 9) ? 32'(ev.value % 64) :
          32'(64 + ev.value % 3000);
      tb_info($sformatf("random: heartbeat %0d", window));
      reg_write(REG_HEARTBEAT, window);
    end
    EV_BACKPRESSURE: begin
      int p;
      p = ev.pick % NUM_CORES;
      case (ev.variant % 5)
        0: port_config[p].set_all(READY_ALWAYS);
        1: port_config[p].set_all(READY_SLOW);
        default: port_config[p].set_all(READY_RANDOM);
      endcase
      port_config[p].ready_percent = 10 + ev.value % 91;
      port_config[p].max_latency = 2 + ev.length;
    end
    EV_ELIGIBLE: reg_write(REG_ELIGIBLE, (ev.variant < 10) ? 32'hF : 32'(ev.value[3:0]));
    EV_HALT: pulse_halt(ev.pick % NUM_CORES, 1 + ev.length);
    EV_WIN_BASE: begin
      // Granules that no traffic of the test reaches, or the reset value
      reg_write(REG_WIN_BASE, (ev.variant < 6) ? 32'(WIN_BASE_RESET) :
                32'h0060_0000 + 32'(ev.variant));
    end
    EV_WINDOW_ILLEGAL: begin
      c = pick_core(generator.free_running(), ev.pick);
      if (c >= 0) window_illegal(c, ev);
    end
    EV_FRAME_RESET: random_frame_reset(ev);
    EV_INTERRUPTS: u_irq.set_random(core_mask_t'(ev.value[3:0]), '1, core_mask_t'(ev.value[7:4]));
    EV_CST: begin
      // Entries 6 and 7 and entries with a member are refused, the others run to the end
      reg_write(REG_CST_CTRL, 32'h100 | (ev.variant < 2 ? 6 + ev.variant : ev.pick % NUM_ENTRIES));
      if (model.cst_busy) poll_cst();
    end
    default: begin
      reg_read(REG_JOIN_STATUS, data);
      reg_read(REG_GROUP_STATUS, data);
      reg_read(REG_GROUP0, data);
      reg_read(REG_GROUP1, data);
      reg_read(REG_ISOLATED, data);
      reg_read(REG_FW_STATUS, data);
    end
  endcase
  generator.done[ev.kind]++;
endtask

task automatic test_random_regroup(bit heartbeat, bit full = 0);
  pdl_random_event ev;
  if (!$value$plusargs("CYCLES=%d", random_length)) random_length = 16000;
  generator = new(model);
  if (full) generator.enabled = RANDOM_EVENTS_FULL;
  generator.enabled[EV_HEARTBEAT] = heartbeat;
  void'($value$plusargs("EVENTS=%h", generator.enabled));
  random_program();
  u_irq.set_random('0, '1, '0);
  for (int c = 0; c < NUM_CORES; c++) plat_reset_vector[c] = program_vector(PROG_RANDOM);
  frame_reset();
  set_restore(PROG_RANDOM);
  wait_cores_running();
  fork
    exit_keeper();
  join_none
  while (cycle < random_length) begin
    ev = generator.next();
    cycles(ev.gap);
    tb_info($sformatf("random event %s", ev.kind.name()));
    random_event(ev);
  end

  // Wind down: no new events, and the errors read once more
  cycles(400);
  reg_read_all_errors();
  for (int k = 0; k < NUM_RANDOM_EVENTS; k++) begin
    random_event_e kind;
    kind = random_event_e'(k);
    $display("INFO: event %s drawn %0d, done %0d, against the rules %0d", kind.name(),
             generator.drawn[k], generator.done[k], generator.forced[k]);
  end
endtask

task automatic random_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_random_regroup": test_random_regroup(0);
    "top_random_heartbeat": test_random_regroup(1);
    "top_random_full": test_random_regroup(0, 1);

    // Seeds chosen under the former draws to meet faults of the frame, since fixed. The
    // test's own generator gives them new streams.
    "top_random_fw_copy", "top_random_fw_stage", "top_random_no_majority_core",
        "top_random_exit_error":
    test_random_regroup(0);
    default: found = 0;
  endcase
endtask
