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
  EV_INTERRUPTS,
  EV_RACE_CST_JOIN,
  EV_RACE_CST_END,
  EV_RACE_SAFE_FORMING,
  EV_RACE_TRIGGER_EXIT,
  EV_RACE_TRIGGER_WARM,
  EV_RACE_WARM_REQUEST,
  EV_RACE_ISOLATED_OWNER,
  EV_RACE_TRIGGER_REQUEST,
  EV_RACE_CST_DRAIN,
  EV_RACE_WIN_BASE
} random_event_e;

localparam int unsigned NUM_RANDOM_EVENTS = 37;

// Event kinds drawn unless +EVENTS gives another mask, one bit per kind. HEARTBEAT writes are
// drawn only by top_random_heartbeat.
localparam logic [NUM_RANDOM_EVENTS-1:0] RANDOM_EVENTS_DEFAULT = 37'h7_F83D_FFFF;

// top_random_full adds halt requests, WIN_BASE moves, illegal window accesses, rst_ni and
// platform interrupt lines on every core
localparam logic [NUM_RANDOM_EVENTS-1:0] RANDOM_EVENTS_FULL = 37'h7_FFFD_FFFF;

// Races that each event kind sets up on purpose
localparam logic [NUM_RANDOM_EVENTS-1:0] RANDOM_EVENTS_RACES = 37'h7_F800_0000;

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

  // Weight of each event kind, in the order of random_event_e. The race tests raise the weights
  // of the races they are after.
  static int unsigned kind_weight[NUM_RANDOM_EVENTS] = '{
      10, 8, 6, 3, 20, 3, 3, 5, 8, 8, 3, 6, 4, 3, 4, 3, 3, 2, 5, 2, 3, 3, 5, 3, 4, 2, 3,
      2, 2, 2, 2, 2, 2, 2, 2, 2, 2};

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

  // The model tells the ways a join request can be taken apart by the join call on the MSIP
  // pins, so joins are kept apart from the races only while the interrupt model drives those
  // lines itself
  function bit calls_readable();
    return u_irq.random_msip == 0 && u_irq.msip_o == 0;
  endfunction

  // Without readable calls, a trigger is kept apart from a group that may dissolve, from warm
  // reset pulses and from a REQUEST that a halted or called core takes late
  function bit trigger_busy();
    if (calls_readable()) return 0;
    for (int c = 0; c < NUM_CORES; c++) if (mail_pending(c, OP_REQUEST)) return 1;
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model.group_state[g] == GROUP_EXIT || model.exit_success[g]) return 1;
    for (int p = 0; p < NUM_CORES; p++)
      if (u_irq.meip_o[p] && (exit_raised[p] || model.port_group(p) >= 0)) return 1;
    return cycle < pulse_until + 4;
  endfunction

  // Without readable calls, a join is kept apart from a comparator self-test that may have
  // ended by the time the event is done, after its gap
  function bit cst_ending();
    if (calls_readable()) return 0;
    return model.cst_busy && cycle + event_item.gap + 8 >= model.cst_start_at + 2 * CMP_W - 4;
  endfunction

  function bit cst_idle();
    return !model.cst_busy && !model.cst_pending && !model.cst_unsure;
  endfunction

  function int full_triple();
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model.group_state[g] == GROUP_LOCKED && model.group_size[g] == 3 &&
          model.group_live[g][model.group_port[g]])
        return g;
    return -1;
  endfunction

  function int safe_pair();
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model.group_state[g] == GROUP_SAFE && model.group_size[g] == 2) return g;
    return -1;
  endfunction

  function int locked_pair();
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model.group_state[g] == GROUP_LOCKED && model.group_size[g] == 2) return g;
    return -1;
  endfunction

  // A triple that goes on without its outvoted port owner
  function int ownerless_triple();
    for (int g = 0; g < NUM_GROUPS; g++)
      if (model.group_state[g] == GROUP_LOCKED && model.group_size[g] == 3 &&
          !model.group_live[g][model.group_port[g]])
        return g;
    return -1;
  endfunction

  function bit apart(random_event_e kind);
    if (kind inside {EV_JOIN_TRIGGER, EV_JOIN_TOGETHER})
      return !selftest_busy() && !trigger_busy() && !cst_ending();
    if (kind inside {EV_JOIN_APB, EV_JOIN_REQUEST}) return !selftest_busy() && !cst_ending();
    if (kind inside {EV_ISO_RELEASE, EV_SELFTEST}) return !request_busy() && !selftest_busy();
    // A START during a join's drain is drawn by its own run only (see the known issues)
    if (kind == EV_CST) return cst_idle() && model.join_state != JOIN_DRAIN;

    if (kind inside {EV_RACE_CST_JOIN, EV_RACE_CST_END, EV_RACE_SAFE_FORMING, EV_RACE_TRIGGER_EXIT,
                     EV_RACE_TRIGGER_WARM, EV_RACE_WARM_REQUEST, EV_RACE_ISOLATED_OWNER,
                     EV_RACE_TRIGGER_REQUEST, EV_RACE_CST_DRAIN})
      return !selftest_busy() && calls_readable();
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
      EV_RACE_CST_JOIN, EV_RACE_CST_DRAIN: return cst_idle() && !request_busy();
      EV_RACE_WIN_BASE: return !model.group_exists() && !request_busy();
      EV_RACE_CST_END:
      return (cst_idle() || (model.cst_busy && cycle + 40 < model.cst_start_at + CST_END_EARLIEST)) &&
          !request_busy();
      EV_RACE_SAFE_FORMING:
      return (safe_pair() >= 0 || locked_pair() >= 0 || !model.group_exists()) && !request_busy();
      EV_RACE_TRIGGER_EXIT:
      return (locked_group() >= 0 || !model.group_exists()) && !request_busy();
      EV_RACE_TRIGGER_WARM, EV_RACE_TRIGGER_REQUEST, EV_RACE_WARM_REQUEST:
      return free_running() != 0 && !request_busy();
      EV_RACE_ISOLATED_OWNER:
      return full_triple() >= 0 || ownerless_triple() >= 0 ||
          (!model.group_exists() && !request_busy());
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
bit win_base_voted;

function automatic bit voted_group_running();
  for (int g = 0; g < NUM_GROUPS; g++)
    if (model.group_size[g] == 3 && !(model.group_state[g] inside {GROUP_NONE, GROUP_SAFE}))
      return 1;
  return 0;
endfunction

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
// release. Now and then the reset spans a single clock edge. It is then released a little
// after that edge rather than at it, because the bound checkers' disable iff reads rst_ni in
// the edge's own time step, where a release at the edge would already show it high while
// their $past still holds the values from before the reset.
task automatic random_frame_reset(pdl_random_event ev);
  pdl_apb_item probe;
  while (apb_queue.size() != 0 || u_apb.busy) @(posedge clk);
  apb_hold = 1;
  frame_reset_assert(0.05ns + 0.8ns * (ev.variant % 8) / 8);
  if (ev.variant % 3 == 0) begin
    @(posedge clk);
    #0.1ns;
    rst_ni = 1;
  end else begin
    cycles(2 + ev.length % 6);
    rst_ni <= 1;
  end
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

function automatic void diverge(int c, inject_e kind);
  case (c)
    0: gen_core[0].u_core.schedule(kind, cycle + 3);
    1: gen_core[1].u_core.schedule(kind, cycle + 3);
    2: gen_core[2].u_core.schedule(kind, cycle + 3);
    default: gen_core[3].u_core.schedule(kind, cycle + 3);
  endcase
  tb_info($sformatf("random: core %0d diverges (%s)", c, kind.name()));
endfunction

// Bring isolated and untested cores back until enough are eligible: every core allowed, the
// expected signature written, isolated cores released and the running untested ones given a
// good signature
task automatic recover_cores(int unsigned needed);
  int unsigned waited;
  if ($countones(model.eligible_now(cycle)) >= needed) return;
  reg_write(REG_ELIGIBLE, 32'hF);
  reg_write(REG_SELFTEST_EXP_LO, SIGNATURE[31:0]);
  reg_write(REG_SELFTEST_EXP_HI, SIGNATURE[63:32]);
  if (generator.isolated_free() != 0 && !generator.request_busy())
    reg_write(REG_ISO_RELEASE, 32'(generator.isolated_free()));
  for (int c = 0; c < NUM_CORES; c++)
    if (generator.untested_running()[c] && !generator.mail_pending(c, OP_SELFTEST))
      post_mail(c, OP_SELFTEST, SIGNATURE);
  // Released cores leave warm reset a few cycles later and start with their self-test
  cycles(8);
  waited = 0;
  while (waited < 600 && ($countones(model.eligible_now(cycle)) < needed || self_test_due())) begin
    @(posedge clk);
    waited++;
  end
  cycles(4);
endtask

// A self-test write in flight, or due from an untested core that has yet to start
function automatic bit self_test_due();
  if (generator.selftest_busy()) return 1;
  for (int c = 0; c < NUM_CORES; c++)
    if (model.untested[c] && !model.isolated[c] && (cores[c].reset_q || !cores[c].running))
      return 1;
  return 0;
endfunction

// A group of the size through APB, once enough cores are eligible; the group's number or -1
task automatic form_group_task(int unsigned size, output int group);
  string reason;
  int unsigned waited;
  group = -1;
  recover_cores(size);
  if (model.refuse_reason(size, reason)) return;
  reg_write(REG_JOIN_CMD, 32'(size));
  waited = 0;
  while (generator.locked_group() < 0 && waited < 3000) begin
    @(posedge clk);
    waited++;
    if (waited > 8 && model.join_state == JOIN_IDLE && model.request_at.size() == 0 &&
        model.forming_group() < 0 && !model.group_exists())
      return;
  end
  group = generator.locked_group();
endtask

// Races set up on purpose. Each one draws two events into the few cycles in which the
// specification lets their order decide the outcome.

// A self-test entry whose two cores are eligible, so that a join's call depends on the order
function automatic logic [2:0] race_entry(int unsigned pick);
  core_mask_t ready;
  int found[$];
  ready = model.eligible_now(cycle);
  for (int e = 0; e < NUM_ENTRIES; e++)
    if (ready[entry_first(e)] && ready[entry_second(e)]) found.push_back(e);
  if (found.size() == 0) return 3'(pick % NUM_ENTRIES);
  return 3'(found[pick % found.size()]);
endfunction

// Wait until the AW of core c's window write with the tag is taken, the core's warm reset or the
// limit. The write's data follows a few cycles later.
task automatic wait_window_write(int c, tag_e tag, int unsigned limit);
  int unsigned waited;
  bit taken;
  waited = 0;
  taken = 0;
  while (waited < limit && !cores[c].reset_q && !taken) begin
    @(posedge clk);
    waited++;
    foreach (scoreboard.core_writes[c][i]) if (scoreboard.core_writes[c][i].tag == tag) taken = 1;
  end
endtask

// A REQUEST write of core c through an always ready port, so that its AW leaves the firewall
// stage and its data is taken about three cycles after the AW
function automatic void request_soon(int c, int unsigned size);
  port_config[c].set_all(READY_ALWAYS);
  post_mail(c, OP_REQUEST, 32'(size));
endfunction

// A join request from APB, a REQUEST write of a free core or the trigger
task automatic race_request(int unsigned source, int unsigned size, int unsigned pick,
                            int unsigned phase);
  int c;
  case (source % 3)
    0: reg_write(REG_JOIN_CMD, 32'(size));
    1: begin
      c = pick_core(generator.free_running(), pick);
      if (c >= 0) post_mail(c, OP_REQUEST, 32'(size));
    end
    default: begin
      reg_write(REG_JOIN_CFG, 32'h10 | 32'(size));
      fork
        u_irq.pulse_trigger(4, 0.1ns + 1.0ns * (phase % 8) / 8);
      join_none
    end
  endcase
endtask

task automatic race_trigger(int unsigned phase);
  fork
    u_irq.pulse_trigger(4, 0.1ns + 1.0ns * (phase % 8) / 8);
  join_none
endtask

// Comparator self-test START a few cycles before or after a join request
task automatic race_cst_join(pdl_random_event ev);
  logic [2:0] entry;
  logic [31:0] data;
  int c;
  int unsigned delay;
  recover_cores(ev.size + 1);
  if (!generator.cst_idle() || generator.request_busy()) return;
  entry = race_entry(ev.pick);
  delay = ev.variant % 6;
  case (ev.length % 3)
    0: begin
      if (ev.variant[0]) begin
        reg_write(REG_CST_CTRL, 32'h100 | 32'(entry));
        cycles(delay / 2);
        reg_write(REG_JOIN_CMD, 32'(ev.size));
      end else begin
        reg_write(REG_JOIN_CMD, 32'(ev.size));
        cycles(delay / 2);
        reg_write(REG_CST_CTRL, 32'h100 | 32'(entry));
      end
    end
    1: begin
      c = pick_core(generator.free_running(), ev.pick / 8);
      if (c < 0) return;
      request_soon(c, ev.size);
      wait_window_write(c, TAG_REQUEST, 800);
      cycles(delay % 4);
      reg_write(REG_CST_CTRL, 32'h100 | 32'(entry));
    end
    default: begin
      reg_write(REG_JOIN_CFG, 32'h10 | 32'(ev.size));
      fork
        begin
          cycles(delay % 4);
          race_trigger(ev.value);
        end
        begin
          cycles(delay / 2);
          reg_write(REG_CST_CTRL, 32'h100 | 32'(entry));
        end
      join
    end
  endcase
  cycles(6);
  reg_read(REG_CST_STATUS, data);
  if (model.cst_busy) poll_cst();
endtask

// Comparator self-test START once a join's barrier has decided, on an entry with a core that was
// called but not accepted
task automatic race_cst_drain(pdl_random_event ev);
  string reason;
  logic [31:0] data;
  core_mask_t called;
  core_mask_t joining;
  int found[$];
  int unsigned waited;
  recover_cores(4);
  if (model.refuse_reason(2, reason)) return;

  // Slow ports keep the write that each joining core hands over beside its JOIN read
  // outstanding, so the drain lasts
  for (int p = 0; p < NUM_CORES; p++) begin
    port_config[p].set_all(READY_SLOW);
    port_config[p].max_latency = 2 + ev.length;
  end
  reg_write(REG_JOIN_CMD, 32'd2);

  // The barrier decides in the cycle after the second JOIN read is taken, so the START is set
  // up from that handshake, or from the drain that follows
  waited = 0;
  called = 0;
  joining = 0;
  while ($countones(joining) < 2 && waited < 3000) begin
    @(posedge clk);
    waited++;
    if (model.join_state == JOIN_BARRIER) called = model.join_snapshot;
    else if (waited > 8 && model.request_at.size() == 0) return;
    joining = 0;
    for (int c = 0; c < NUM_CORES; c++)
      foreach (scoreboard.core_reads[c][i])
        if (called[c] && scoreboard.core_reads[c][i].tag == TAG_JOIN) joining[c] = 1;
  end
  for (int e = 0; e < NUM_ENTRIES; e++)
    if (!joining[entry_first(e)] && !joining[entry_second(e)] &&
        (called[entry_first(e)] || called[entry_second(e)]))
      found.push_back(e);
  if (found.size() == 0) return;
  if (ev.variant < 8) cycles(ev.variant % 3);
  else begin
    waited = 0;
    while (model.join_state != JOIN_DRAIN && waited < 8) begin
      @(posedge clk);
      waited++;
    end
    cycles(ev.variant % 8);
    if (model.join_state != JOIN_DRAIN) return;

    // The call mask reads clear in the drain
    reg_read(REG_JOIN_STATUS, data);
  end
  reg_write(REG_CST_CTRL, 32'h100 | 32'(found[ev.pick % found.size()]));
  cycles(6);
  reg_read(REG_CST_STATUS, data);
  if (model.cst_busy) poll_cst();
endtask

// WIN_BASE moved just after slot 0 of a new triple hands over its first window access, the
// SELFTEST write of the restored program
task automatic race_win_base(pdl_random_event ev);
  int g;
  int owner;
  int unsigned waited;
  longint unsigned handed_at;
  bit handed;
  form_group_task(3, g);
  if (g < 0 || model.group_size[g] != 3) return;
  owner = model.group_port[g];
  waited = 0;
  handed = 0;
  while (!handed && waited < 100) begin
    @(posedge clk);
    waited++;
    foreach (scoreboard.core_writes[owner][i])
      if (scoreboard.core_writes[owner][i].tag == TAG_SELFTEST) begin
        handed = 1;
        handed_at = scoreboard.core_writes[owner][i].hs;
      end
  end
  if (!handed) return;
  cycles(ev.variant % 4);
  tb_info($sformatf("random: WIN_BASE write queued, core %0d handed over its SELFTEST write in %0d",
                    owner, handed_at));
  reg_write(REG_WIN_BASE, (model.win_base == WIN_BASE_RESET) ? 32'h0060_0000 + 32'(ev.variant) :
            32'(WIN_BASE_RESET));
endtask

bit cst_end_planned;

// A join request in the window in which a running comparator self-test may end. Without one
// running, one is started and the request follows in the background.
task automatic race_cst_end(pdl_random_event ev);
  longint unsigned target;
  int unsigned source;
  int unsigned size;
  int unsigned pick;
  int unsigned phase;
  if (generator.cst_idle()) begin
    reg_write(REG_CST_CTRL, 32'h100 | 32'(race_entry(ev.pick)));
    if (!model.cst_busy) return;
    poll_cst();
  end
  if (cst_end_planned) return;
  target = model.cst_start_at + CST_END_EARLIEST - 6 + ev.value % 46;
  source = (ev.length % 4 == 3) ? 1 : ev.length % 4 == 2 ? 2 : 0;
  size = ev.size;
  pick = ev.pick;
  phase = ev.variant;
  cst_end_planned = 1;
  fork
    begin
      while (cycle < target) @(posedge clk);
      if (!generator.selftest_busy() && !generator.request_busy() && generator.calls_readable())
        race_request(source, size, pick, phase);
      cst_end_planned = 0;
    end
  join_none
endtask

// Once a group formed beside a SAFE_RELEASE shows its reset step, GROUP0 and GROUP1 tell its
// number
task automatic settle_group_number();
  logic [31:0] data;
  int unsigned waited;
  waited = 0;
  while (model.forming_group() >= 0 && waited < 64) begin
    @(posedge clk);
    waited++;
  end
  cycles(2);
  reg_read(REG_GROUP0, data);
  reg_read(REG_GROUP1, data);
endtask

// SAFE_RELEASE of a group in the safe state while a pair forms beside it, in its drain or in
// the cycles around its reset step
task automatic race_safe_forming(pdl_random_event ev);
  string reason;
  int safe_group;
  int unsigned waited;
  safe_group = generator.safe_pair();
  if (safe_group < 0 && generator.locked_pair() < 0 && !model.group_exists()) begin
    recover_cores(4);
    if (model.refuse_reason(2, reason)) return;
    reg_write(REG_JOIN_CMD, 32'd2);
    waited = 0;
    while (generator.locked_pair() < 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
      if (waited > 8 && model.join_state == JOIN_IDLE && model.request_at.size() == 0 &&
          model.forming_group() < 0 && !model.group_exists())
        break;
    end
  end
  if (safe_group < 0) begin
    safe_group = generator.locked_pair();
    if (safe_group < 0) return;
    diverge(model.group_port[safe_group], ev.variant % 2 ? INJECT_PAYLOAD : INJECT_VALID);
    waited = 0;
    while (model.group_state[safe_group] != GROUP_SAFE && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    cycles(4);
  end
  recover_cores(2);
  if (model.group_state[safe_group] != GROUP_SAFE || model.refuse_reason(2, reason)) return;
  reg_write(REG_JOIN_CMD, 32'd2);
  waited = 0;
  while (model.join_state != JOIN_DRAIN && model.forming_group() < 0 && waited < 3000) begin
    @(posedge clk);
    waited++;
    if (waited > 8 && model.join_state == JOIN_IDLE && model.request_at.size() == 0 &&
        model.forming_group() < 0)
      break;
  end
  if (ev.variant >= 12) cycles(ev.variant - 12);
  else begin
    waited = 0;
    while (model.forming_group() < 0 && model.join_state == JOIN_DRAIN && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    cycles(ev.variant % 5);
  end
  if (model.group_state[safe_group] == GROUP_SAFE)
    reg_write(REG_SAFE_RELEASE, 32'(1 << safe_group));
  settle_group_number();
endtask

// A trigger edge while a group leaves by its exit
task automatic race_trigger_exit(pdl_random_event ev);
  int g;
  int p;
  int unsigned waited;
  g = generator.locked_group();
  if (g < 0) form_group_task(2, g);
  if (g < 0) return;
  p = model.group_port[g];
  recover_cores(1);
  reg_write(REG_JOIN_CFG, 32'h10 | 32'(ev.size));
  exit_wanted[p] = cycle;
  exit_raised[p] = 1;
  u_irq.drive(0, p, 1, 0.21ns);
  waited = 0;
  while (!model.exit_deciding[g] && !model.exit_success[g] && waited < 3000 &&
         model.group_state[g] inside {GROUP_LOCKED, GROUP_EXIT}) begin
    @(posedge clk);
    waited++;
  end
  cycles(ev.variant % 10);
  race_trigger(ev.value);
  cycles(8);
endtask

// A trigger edge beside the start or the end of a free core's warm reset
task automatic race_trigger_warm(pdl_random_event ev);
  int c;
  int unsigned offset;
  recover_cores(ev.size);
  c = pick_core(generator.free_running(), ev.pick);
  if (c < 0) return;
  reg_write(REG_JOIN_CFG, 32'h10 | 32'(ev.size));
  offset = ev.variant % 8;
  if (offset < 2) begin
    pulse_reset(c, 1 + ev.length % 8);
    cycles(2 - offset);
    race_trigger(ev.value);
  end else begin
    race_trigger(ev.value);
    cycles(offset - 2);
    pulse_reset(c, 1 + ev.length % 8);
  end
  cycles(8);
endtask

// A trigger edge whose request meets a free core's REQUEST write
task automatic race_trigger_request(pdl_random_event ev);
  int c;
  recover_cores(ev.size);
  c = pick_core(generator.free_running(), ev.pick);
  if (c < 0) return;
  reg_write(REG_JOIN_CFG, 32'h10 | 32'(ev.size));
  request_soon(c, ev.size);
  wait_window_write(c, TAG_REQUEST, 800);
  if (cores[c].reset_q) return;
  cycles(ev.variant % 4);
  race_trigger(ev.value);
  cycles(8);
endtask

// A free core's warm reset as its own REQUEST write reaches the frame
task automatic race_warm_request(pdl_random_event ev);
  int c;
  recover_cores(ev.size);
  c = pick_core(generator.free_running(), ev.pick);
  if (c < 0) return;
  request_soon(c, ev.size);
  wait_window_write(c, TAG_REQUEST, 800);
  if (cores[c].reset_q) return;
  tb_info($sformatf("random: core %0d hands over its REQUEST write", c));
  cycles(1 + ev.variant % 4);
  pulse_reset(c, 1 + ev.length % 12);
  cycles(8);
endtask

// The port owner's warm reset once the owner has been outvoted out of its triple. Without a
// triple, one is formed first.
task automatic race_isolated_owner(pdl_random_event ev);
  inject_e kinds[3] = '{INJECT_PAYLOAD, INJECT_VALID, INJECT_STATE};
  int g;
  int owner;
  int unsigned waited;
  if (generator.full_triple() < 0 && generator.ownerless_triple() < 0) begin
    recover_cores(3);
    reg_write(REG_JOIN_CMD, 32'd3);
    waited = 0;
    while (generator.full_triple() < 0 && waited < 3000) begin
      @(posedge clk);
      waited++;
      if (waited > 8 && model.join_state == JOIN_IDLE && model.request_at.size() == 0 &&
          model.forming_group() < 0 && !model.group_exists())
        break;
    end
    cycles(ev.value % 64);
  end
  g = generator.ownerless_triple();
  if (g < 0) begin
    g = generator.full_triple();
    if (g < 0) return;
    owner = model.group_port[g];
    diverge(owner, kinds[ev.variant % 3]);
    waited = 0;
    while (!model.isolated[owner] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    cycles(ev.length % 24);
    if (generator.ownerless_triple() != g) return;
  end
  pulse_reset(model.group_port[g], 1 + ev.length % 16);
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
      if (model.forming_group() >= 0 || model.join_state == JOIN_DRAIN) settle_group_number();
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
        // Now and then a member that does not own the port, whose request is ignored. An owner
        // outvoted out of its triple still resets the group.
        c = (ev.variant < 4) ? pick_core(model.group_live[g], ev.pick) : model.group_port[g];
        if (c >= 0) pulse_reset(c, 1 + ev.length);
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
      // Granules that no traffic of the test reaches, or the reset value. The window moves only
      // while no triple runs, except in the run that shows the known issue of a voted window
      // access decoded after its handover.
      if (win_base_voted || !voted_group_running())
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
      if (model.cst_pending || model.cst_unsure) begin
        cycles(6);
        reg_read(REG_CST_STATUS, data);
      end
      if (model.cst_busy) poll_cst();
    end
    EV_RACE_CST_JOIN: race_cst_join(ev);
    EV_RACE_CST_END: race_cst_end(ev);
    EV_RACE_SAFE_FORMING: race_safe_forming(ev);
    EV_RACE_TRIGGER_EXIT: race_trigger_exit(ev);
    EV_RACE_TRIGGER_WARM: race_trigger_warm(ev);
    EV_RACE_WARM_REQUEST: race_warm_request(ev);
    EV_RACE_ISOLATED_OWNER: race_isolated_owner(ev);
    EV_RACE_TRIGGER_REQUEST: race_trigger_request(ev);
    EV_RACE_CST_DRAIN: race_cst_drain(ev);
    EV_RACE_WIN_BASE: race_win_base(ev);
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

// A run of the generator. A race run raises the weight of its race events to race_weight and
// fails if one of the races in wanted was never met.
task automatic test_random_regroup(bit heartbeat, bit full = 0,
                                   bit [NUM_RANDOM_RACES-1:0] wanted = '0,
                                   logic [NUM_RANDOM_EVENTS-1:0] races = '0,
                                   int unsigned race_weight = 0, bit drain_start = 0);
  pdl_random_event ev;
  if (!$value$plusargs("CYCLES=%d", random_length)) random_length = 16000;
  generator = new(model);
  if (full) generator.enabled = RANDOM_EVENTS_FULL;
  generator.enabled[EV_RACE_CST_DRAIN] = drain_start;
  generator.enabled[EV_RACE_WIN_BASE] = win_base_voted;
  generator.enabled[EV_HEARTBEAT] = heartbeat;
  for (int k = 0; k < NUM_RANDOM_EVENTS; k++)
    if (races[k]) pdl_random_event::kind_weight[k] = race_weight;
  void'($value$plusargs("EVENTS=%h", generator.enabled));
  random_program();

  // Each JOIN read is handed over with a write in the drain run
  if (drain_start) program_set(PROG_RANDOM, 8, OP_JOIN, 0, 1);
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
  for (int k = 0; k < NUM_RANDOM_RACES; k++) begin
    random_race_e kind;
    kind = random_race_e'(k);
    $display("INFO: race %s met %0d", kind.name(), model.race_count[k]);
    if (wanted[k] && model.race_count[k] == 0) tb_error($sformatf("race %s never met", kind.name()));
  end
endtask

// Races of each race run
localparam bit [NUM_RANDOM_RACES-1:0] RACES_TRIGGER =
    (1 << RANDOM_RACE_TRIGGER_EXIT) | (1 << RANDOM_RACE_TRIGGER_WARM) |
    (1 << RANDOM_RACE_TRIGGER_REQUEST);
localparam bit [NUM_RANDOM_RACES-1:0] RACES_WARM =
    (1 << RANDOM_RACE_WARM_REQUEST) | (1 << RANDOM_RACE_ISOLATED_OWNER);

localparam logic [NUM_RANDOM_EVENTS-1:0] EVENTS_TRIGGER =
    (37'h1 << EV_RACE_TRIGGER_EXIT) | (37'h1 << EV_RACE_TRIGGER_WARM) |
    (37'h1 << EV_RACE_TRIGGER_REQUEST);
localparam logic [NUM_RANDOM_EVENTS-1:0] EVENTS_WARM =
    (37'h1 << EV_RACE_WARM_REQUEST) | (37'h1 << EV_RACE_ISOLATED_OWNER) |
    (37'h1 << EV_WARM_OWNER);

// Arguments of the random tests
typedef struct packed {
  bit picked;
  bit heartbeat;
  bit full;
  bit [NUM_RANDOM_RACES-1:0] wanted;
  logic [NUM_RANDOM_EVENTS-1:0] races;
  int unsigned race_weight;
  bit drain_start;
} random_case_t;

function automatic random_case_t random_case(bit heartbeat, bit full = 0,
                                             bit [NUM_RANDOM_RACES-1:0] wanted = '0,
                                             logic [NUM_RANDOM_EVENTS-1:0] races = '0,
                                             int unsigned race_weight = 0,
                                             bit drain_start = 0);
  return '{1'b1, heartbeat, full, wanted, races, race_weight, drain_start};
endfunction

task automatic random_tests(string name, output bit found);
  random_case_t regroup;
  regroup = '0;
  found = 1;
  case (name)
    "top_random_regroup": regroup = random_case(0);
    "top_random_heartbeat": regroup = random_case(1);
    "top_random_full": regroup = random_case(0, 1);



    // Seeds chosen under the former draws to meet faults of the frame, since fixed. The
    // test's own generator gives them new streams.
    "top_random_fw_copy", "top_random_fw_stage", "top_random_no_majority_core",
        "top_random_exit_error":
    regroup = random_case(0);

    // Races drawn together, each run with the weight of its own races raised
    "top_random_race_cst_start":
    regroup = random_case(0, 0, 1 << RANDOM_RACE_CST_START, 37'h1 << EV_RACE_CST_JOIN, 16);
    "top_random_race_cst_end":
    regroup = random_case(0, 0, 1 << RANDOM_RACE_CST_END, 37'h1 << EV_RACE_CST_END, 16);
    "top_random_race_safe":
    regroup = random_case(0, 0, 1 << RANDOM_RACE_SAFE_FORMING,
                          (37'h1 << EV_RACE_SAFE_FORMING) | (37'h1 << EV_DIVERGE), 16);
    "top_random_race_trigger": regroup = random_case(0, 0, RACES_TRIGGER, EVENTS_TRIGGER, 16);
    "top_random_race_warm": regroup = random_case(0, 0, RACES_WARM, EVENTS_WARM, 16);
    "top_random_race_reset":
    regroup = random_case(0, 1, 1 << RANDOM_RACE_SHORT_RESET, 37'h1 << EV_FRAME_RESET, 12);
    "top_random_race_all": regroup = random_case(0, 0, '0, RANDOM_EVENTS_RACES, 8);

    // Runs that show the known issues: a START during a join's drain on a core that was called
    // but not accepted, and WIN_BASE moved while a triple's window access is voted
    "top_random_race_cst_drain":
    regroup = random_case(0, 0, 1 << RANDOM_RACE_CST_START, 37'h1 << EV_RACE_CST_DRAIN, 16, 1);
    "top_random_race_win_base": begin
      win_base_voted = 1;
      regroup = random_case(0, 0, '0, 37'h1 << EV_RACE_WIN_BASE, 16);
    end
    default: found = 0;
  endcase

  if (regroup.picked)
    test_random_regroup(regroup.heartbeat, regroup.full, regroup.wanted, regroup.races,
                        regroup.race_weight, regroup.drain_start);
endtask
