// Transaction-level model of the frame: configuration, group state, join and exit, firewall,
// error reaction and the pins that follow from them. The scoreboard feeds it the events it sees
// at the pins and asks it what must happen next.
typedef class pdl_scoreboard;

typedef enum int {
  SRC_APB,
  SRC_REQUEST,
  SRC_TRIGGER
} join_source_e;

// One way the frame may take join requests that met
typedef struct packed {
  int opened;
  int size;
  int shift;
  core_mask_t call;
  longint unsigned open_request;
  logic [15:0] refused;
  logic [15:0] dropped;
  bit cst_refused;
  bit cst_ended;
  bit released_free;
  bit early;
} join_case_t;

// Races that the random test draws together, counted where the model meets them
typedef enum int {
  RANDOM_RACE_CST_START,
  RANDOM_RACE_CST_END,
  RANDOM_RACE_SAFE_FORMING,
  RANDOM_RACE_TRIGGER_EXIT,
  RANDOM_RACE_TRIGGER_WARM,
  RANDOM_RACE_TRIGGER_REQUEST,
  RANDOM_RACE_WARM_REQUEST,
  RANDOM_RACE_ISOLATED_OWNER,
  RANDOM_RACE_SHORT_RESET
} random_race_e;

localparam int unsigned NUM_RANDOM_RACES = 9;

// Window after a comparator self-test's start in which its end may fall
localparam int unsigned CST_END_EARLIEST = 670;
localparam int unsigned CST_END_LATEST = 705;

// Cycles an EXIT answer with nothing to wait for may take to reach its core (the exit target)
localparam int unsigned EXIT_ANSWER_WAIT = 8;

typedef struct packed {
  logic [31:0] value;
  logic [31:0] mask;
  bit use_range;
  longint unsigned low;
  longint unsigned high;
  bit slverr;
  bit slverr_free;
} reg_predict_t;

class pdl_ref_model;
  pdl_scoreboard sb;

  // Registers
  granule_t win_base;
  axi_addr_t restore;
  core_mask_t eligible;
  logic [1:0] trigger_size;
  logic trigger_enable;
  logic [15:0] timer_limit[NUM_TIMERS];
  logic [31:0] heartbeat;
  logic [63:0] selftest_expect;
  logic [2:0] cst_entry;
  fw_region_t shadow[NUM_REGIONS];
  fw_region_t active[NUM_REGIONS];
  bit fw_pending;
  longint unsigned fw_commit_at;
  // A copy that may or may not have been made beside a forming group, and the last decision
  // cycle that may meet either set
  bit fw_unsure;
  longint unsigned fw_unsure_from;
  longint unsigned fw_unsure_late;
  int fw_unsure_group;
  longint unsigned fw_either_until;

  // Internal faults forced by the tests: the span of a corrupted active set (open until the next
  // copy) and of a stuck firewall decision on one port
  longint unsigned fw_parity_from;
  longint unsigned fw_parity_until;
  int fw_copy_port;
  longint unsigned fw_copy_from;
  longint unsigned fw_copy_until;

  // Per core
  bit member[NUM_CORES];
  int core_group[NUM_CORES];
  int core_slot[NUM_CORES];
  bit isolated[NUM_CORES];
  bit untested[NUM_CORES];
  bit platform_held[NUM_CORES];
  bit released[NUM_CORES];
  // First cycle a core runs free after taking its EXIT answer
  longint unsigned released_at[NUM_CORES];
  bit in_group_reset[NUM_CORES];
  bit reaction_pending[NUM_CORES];
  // Judgment cycle of the error behind a pending reaction, 0 where the specification gives none
  longint unsigned reaction_judged_at[NUM_CORES];
  // Last cycle an outvoted member that took its answer in the open window may still be isolated
  longint unsigned late_isolation_until[NUM_CORES];
  // Last cycle a member of a safe group that took its answer in the open window may still be held
  longint unsigned late_hold_until[NUM_CORES];
  longint unsigned free_since[NUM_CORES];
  longint unsigned held_since[NUM_CORES];
  longint unsigned held_until[NUM_CORES];
  longint unsigned group_free_since[NUM_GROUPS];
  bit group_free_safe[NUM_GROUPS];
  // The number of a group formed beside a SAFE_RELEASE, until a register read tells it
  bit group_number_unsure;
  int group_number_group;
  core_mask_t selftest_pass;
  core_mask_t selftest_fail;

  // Per group
  group_state_e group_state[NUM_GROUPS];
  core_mask_t group_members[NUM_GROUPS];
  // Members at formation, whose ports a group error lights even after one left by ISO_RELEASE
  core_mask_t group_formed[NUM_GROUPS];
  core_mask_t group_live[NUM_GROUPS];
  int group_size[NUM_GROUPS];
  int group_port[NUM_GROUPS];
  core_mask_t exit_arrived[NUM_GROUPS];
  longint unsigned exit_first_at[NUM_GROUPS];
  longint unsigned exit_last_at[NUM_GROUPS];
  bit exit_deciding[NUM_GROUPS];
  bit exit_idle_seen[NUM_GROUPS];
  bit exit_busy_seen[NUM_GROUPS];
  // First cycle of the current run in which the EXIT answer had nothing left to wait for
  longint unsigned exit_free_since[NUM_GROUPS];
  bit exit_success[NUM_GROUPS];
  // Cycle of a last release that waits for the open window of a safe group to close
  longint unsigned exit_dissolve_due[NUM_GROUPS];
  // Cycle the port handed a BUSY answer over
  longint unsigned exit_busy_at[NUM_GROUPS];
  core_mask_t exit_released[NUM_GROUPS];
  longint unsigned exit_release_at[NUM_GROUPS];
  longint unsigned group_reset_at[NUM_GROUPS];
  longint unsigned group_release_at[NUM_GROUPS];
  bit group_compare[NUM_GROUPS];
  bit group_degraded[NUM_GROUPS];
  bit group_quiesce_wait[NUM_GROUPS];
  bit group_rewarm[NUM_GROUPS];
  bit group_owner_vector[NUM_GROUPS];
  longint unsigned group_reset_seen[NUM_GROUPS];
  longint unsigned timer_start[NUM_GROUPS];
  int unsigned timer_kind[NUM_GROUPS];
  bit timer_running[NUM_GROUPS];
  // Judgment cycle of the error that took the group to the safe state, 0 where it is not fixed
  longint unsigned safe_judged_at[NUM_GROUPS];

  // Join
  join_state_e join_state;
  int join_size;
  core_mask_t join_call;
  core_mask_t join_snapshot;
  core_mask_t join_arrived;
  core_mask_t join_accepted;
  bit join_refused;
  bit join_opened;
  join_source_e join_source;
  bit join_status_loose;
  int join_pointer;
  int join_group;
  longint unsigned join_open_at;
  longint unsigned join_arrive_at[NUM_CORES];
  axi_id_t join_id[NUM_CORES];
  longint unsigned join_decided_at;
  longint unsigned join_last_arrival;
  longint unsigned join_drain_at;
  bit join_drained;
  core_mask_t arrivals_now;
  bit request_queue_valid[$];
  join_source_e request_source[$];
  int request_size[$];
  int request_port[$];
  axi_id_t request_id[$];
  longint unsigned request_at[$];
  int request_serial[$];
  int serial_next = 1;
  logic [2:0] request_result[int];
  bit request_drop[$];
  join_case_t join_cases[$];
  bit cases_open;
  bit cases_plural;
  longint unsigned cases_first;
  longint unsigned cases_deadline;
  core_mask_t call_low_seen;
  core_mask_t call_rise_seen;
  longint unsigned join_idle_since;
  core_mask_t join_call_closed;
  longint unsigned dissolved_at[$];
  int dissolved_size[$];
  int late_join_core[$];
  int late_join_serial[$];
  axi_id_t late_join_id[$];
  longint unsigned late_join_at[$];

  // Errors
  logic [NUM_ERR_SRC-1:0] sticky;
  core_mask_t integrity;
  core_mask_t availability;
  bit first_valid;
  int first_sources[$];
  core_mask_t first_cores;
  longint unsigned first_low;
  longint unsigned first_high;
  bit errors_loose;
  core_mask_t pins_loose;

  // A clear that meets an error whose window is still open may land on either side of it
  longint unsigned raise_latest;
  longint unsigned clear_status_at;
  longint unsigned clear_port_at;
  longint unsigned clear_first_at;
  bit status_unsure;
  bit port_unsure;
  bit first_unsure;
  core_mask_t first_pins;
  bit first_avail;
  bit first_stamp_known;
  longint unsigned first_stamp;

  // Comparator self-test
  bit cst_busy;
  bit cst_pass;
  bit cst_fail;
  bit cst_refused;
  int cst_first;
  int cst_second;
  longint unsigned cst_start_at;
  bit cst_known;
  bit cst_pending;
  bit cst_unsure;
  longint unsigned cst_pending_at;
  logic [2:0] cst_pending_entry;
  longint unsigned cst_busy_seen;
  longint unsigned cst_end_seen;
  // Last cycle in which an entry still compares the outputs of a dissolved group
  longint unsigned entry_held_until[NUM_ENTRIES];

  // Timing
  longint unsigned frame_start;
  longint unsigned settle_until;
  longint unsigned heartbeat_start;
  logic platform_reset_q[NUM_CORES];
  logic platform_request[NUM_CORES];
  logic trigger_q;
  logic trigger_sync[3];

  // Races met, kept across rst_ni
  int unsigned race_count[NUM_RANDOM_RACES];

  // Pins
  pdl_expect reset_pin[NUM_CORES];
  pdl_expect call_pin[NUM_CORES];
  pdl_expect lock_pin[NUM_CORES];
  pdl_expect integrity_pin[NUM_CORES];
  pdl_expect availability_pin[NUM_CORES];

  function new();
    for (int c = 0; c < NUM_CORES; c++) begin
      reset_pin[c] = new($sformatf("frame_core_reset_o[%0d]", c), 1);
      call_pin[c] = new($sformatf("join call on frame_core_msip_o[%0d]", c), 0);
      lock_pin[c] = new($sformatf("lock pin of port %0d", c), 0);
      integrity_pin[c] = new($sformatf("integrity pin of port %0d", c), 0);
      availability_pin[c] = new($sformatf("availability pin of port %0d", c), 0);
    end
    power_reset(0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset

  function void power_reset(longint unsigned now);
    win_base = WIN_BASE_RESET;
    restore = '0;
    eligible = '1;
    trigger_size = 2;
    trigger_enable = 0;
    for (int t = 0; t < NUM_TIMERS; t++) timer_limit[t] = 1024;
    heartbeat = 0;
    selftest_expect = 0;
    cst_entry = 0;
    for (int n = 0; n < NUM_REGIONS; n++) begin
      shadow[n] = '0;
      active[n] = '0;
      fw_active[n] = '0;
      fw_previous[n] = '0;
    end
    fw_pending = 0;
    fw_unsure = 0;
    fw_either_until = 0;
    group_number_unsure = 0;
    fw_parity_from = 0;
    fw_parity_until = 0;
    fw_copy_port = -1;
    fw_copy_from = 0;
    fw_copy_until = 0;
    win_base_view = WIN_BASE_RESET;
    win_base_previous = WIN_BASE_RESET;
    rom_window = WIN_BASE_RESET;
    for (int c = 0; c < NUM_CORES; c++) begin
      member[c] = 0;
      core_group[c] = -1;
      core_slot[c] = 0;
      isolated[c] = 0;
      untested[c] = 0;
      platform_held[c] = 0;
      released[c] = 0;
      in_group_reset[c] = 0;
      reaction_pending[c] = 0;
      reaction_judged_at[c] = 0;
      late_isolation_until[c] = 0;
      late_hold_until[c] = 0;
      free_since[c] = 0;
      released_at[c] = 0;
      held_since[c] = 0;
      held_until[c] = 0;
      platform_reset_q[c] = 0;
      reset_pin[c].set(1);
      call_pin[c].set(0);
      lock_pin[c].set(0);
      integrity_pin[c].set(0);
      availability_pin[c].set(0);
    end
    selftest_pass = 0;
    selftest_fail = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      clear_group(g);
      group_free_since[g] = 0;
      group_free_safe[g] = 0;
    end
    join_state = JOIN_IDLE;
    join_size = 0;
    join_call = 0;
    join_snapshot = 0;
    join_arrived = 0;
    join_accepted = 0;
    join_refused = 0;
    join_opened = 0;
    join_status_loose = 0;
    join_pointer = 0;
    join_group = -1;
    arrivals_now = 0;
    request_queue_valid.delete();
    request_source.delete();
    request_size.delete();
    request_port.delete();
    request_id.delete();
    request_at.delete();
    request_serial.delete();
    request_result.delete();
    request_drop.delete();
    join_cases.delete();
    cases_open = 0;
    cases_plural = 0;
    join_idle_since = 0;
    join_call_closed = 0;
    dissolved_at.delete();
    dissolved_size.delete();
    late_join_core.delete();
    late_join_serial.delete();
    late_join_id.delete();
    late_join_at.delete();
    sticky = 0;
    integrity = 0;
    availability = 0;
    first_valid = 0;
    first_sources.delete();
    first_cores = 0;
    errors_loose = 0;
    pins_loose = 0;
    raise_latest = 0;
    clear_status_at = 0;
    clear_port_at = 0;
    clear_first_at = 0;
    status_unsure = 0;
    port_unsure = 0;
    first_unsure = 0;
    cst_busy = 0;
    cst_pass = 0;
    cst_fail = 0;
    cst_refused = 0;
    cst_known = 0;
    cst_pending = 0;
    cst_unsure = 0;
    cst_busy_seen = 0;
    cst_end_seen = 0;
    for (int e = 0; e < NUM_ENTRIES; e++) entry_held_until[e] = 0;
    trigger_q = 0;
    trigger_sync = '{0, 0, 0};
    settle_until = now + 4;
  endfunction

  function void clear_group(int g);
    group_state[g] = GROUP_NONE;
    group_members[g] = 0;
    group_formed[g] = 0;
    group_live[g] = 0;
    group_size[g] = 0;
    group_port[g] = 0;
    exit_arrived[g] = 0;
    exit_deciding[g] = 0;
    exit_free_since[g] = 0;
    exit_success[g] = 0;
    exit_busy_at[g] = 0;
    exit_dissolve_due[g] = 0;
    exit_released[g] = 0;
    group_compare[g] = 0;
    group_degraded[g] = 0;
    group_quiesce_wait[g] = 0;
    group_rewarm[g] = 0;
    group_owner_vector[g] = 0;
    group_reset_seen[g] = 0;
    timer_running[g] = 0;
    safe_judged_at[g] = 0;
  endfunction

  // First cycle with rst_ni high
  function void frame_released(longint unsigned now);
    frame_start = now;
    heartbeat_start = now;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (platform_request[c]) platform_held[c] = 1;
      else reset_pin[c].change(0, now + FRAME_RESET_CYCLES, now + FRAME_RESET_CYCLES + 2);
    end
  endfunction

  function void race_seen(random_race_e kind);
    race_count[kind]++;
    tb_info($sformatf("model: race %s", kind.name()));
  endfunction

  function void settle(longint unsigned now, int unsigned span = 6);
    if (now + span > settle_until) settle_until = now + span;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Queries used by the scoreboard

  function bit group_exists();
    for (int g = 0; g < NUM_GROUPS; g++) if (group_state[g] != GROUP_NONE) return 1;
    return 0;
  endfunction

  // A group whose drain the model has seen complete, but whose reset step the pins have not yet
  // shown, so the frame may not show it yet either
  function int forming_group();
    for (int g = 0; g < NUM_GROUPS; g++)
      if (group_state[g] == GROUP_RESET && !group_rewarm[g] && group_reset_seen[g] == 0) return g;
    return -1;
  endfunction

  function bit group_shown_other(int forming);
    for (int g = 0; g < NUM_GROUPS; g++)
      if (g != forming && group_state[g] != GROUP_NONE) return 1;
    return 0;
  endfunction

  function int group_count();
    int count;
    count = 0;
    for (int g = 0; g < NUM_GROUPS; g++) if (group_state[g] != GROUP_NONE) count++;
    return count;
  endfunction

  function bit triple_exists();
    for (int g = 0; g < NUM_GROUPS; g++)
      if (group_state[g] != GROUP_NONE && group_size[g] == 3) return 1;
    return 0;
  endfunction

  // Port p carries the traffic of core p, alone or as the group's port
  function bit port_is_group(int p);
    for (int g = 0; g < NUM_GROUPS; g++)
      if (group_state[g] != GROUP_NONE && group_port[g] == p && !exit_released[g][p]) return 1;
    return 0;
  endfunction

  function int port_group(int p);
    for (int g = 0; g < NUM_GROUPS; g++)
      if (group_state[g] != GROUP_NONE && group_port[g] == p) return g;
    return -1;
  endfunction

  function bit port_voted(int p);
    int g;
    g = port_group(p);
    return g >= 0 && group_size[g] == 3 && !exit_released[g][p];
  endfunction

  function axi_addr_t expected_vector(int c, axi_addr_t platform_vector[NUM_CORES]);
    int g;
    g = core_group[c];
    if (member[c] && g >= 0) begin
      if (group_owner_vector[g]) return platform_vector[group_port[g]];
      return restore;
    end
    return platform_vector[c];
  endfunction

  function int hart_source(int c);
    if (member[c] && core_group[c] >= 0 && !released[c]) return group_port[core_group[c]];
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Firewall

  typedef enum int {
    FW_ALLOW,
    FW_REFUSE,
    FW_EITHER
  } fw_decision_e;

  // Decision for a free port's AW handed over in cycle hs, taken two cycles later
  function fw_decision_e firewall(int p, axi_addr_t addr, longint unsigned hs);
    bit hit_now;
    bit hit_before;
    fw_decision_e normal;
    hit_now = region_hit(active, addr);
    hit_before = region_hit(fw_previous, addr);
    normal = hit_now ? FW_REFUSE : FW_ALLOW;
    if (fw_changed > hs && fw_changed <= hs + 2 && hit_now != hit_before) normal = FW_EITHER;
    if ((fw_unsure && hs + 4 >= fw_unsure_from) || hs + 2 <= fw_either_until)
      if (hit_now != region_hit(shadow, addr) || hit_now != hit_before) normal = FW_EITHER;
    if (normal == FW_REFUSE) return normal;
    // An AW can wait in the firewall stage behind a local answer, so near either end of a fault
    // span both decisions are taken
    if (fault_span(hs + 2, fw_parity_from, fw_parity_until, 0) ||
        (p == fw_copy_port && fault_span(hs + 2, fw_copy_from, fw_copy_until, 0)))
      return FW_REFUSE;
    if (fault_span(hs + 2, fw_parity_from, fw_parity_until, 12) ||
        (p == fw_copy_port && fault_span(hs + 2, fw_copy_from, fw_copy_until, 12)))
      return FW_EITHER;
    return normal;
  endfunction

  // A decision in cycle t falls in a fault span; with slack, also near either end of it
  function bit fault_span(longint unsigned t, longint unsigned from, longint unsigned span_end,
                          int slack);
    if (from == 0) return 0;
    if (slack == 0) return t >= from + 12 && (span_end == '1 || t + 12 <= span_end);
    return t + slack >= from && (span_end == '1 || t <= span_end + slack);
  endfunction

  function bit fw_parity_error();
    return fw_parity_from != 0 && fw_parity_until == '1;
  endfunction

  // A copy is due from cycle from (or late), but a group whose reset step may begin then would
  // make it wait for that group's release
  function void fw_maybe(longint unsigned from, longint unsigned late, int g);
    fw_unsure = 1;
    fw_unsure_from = from;
    fw_unsure_late = late;
    fw_unsure_group = g;
    tb_info($sformatf("model: firewall copy due from %0d may wait for group %0d", from, g));
  endfunction

  // The forming group's reset step shows in cycle r
  function void fw_reset_step(int g, longint unsigned r);
    if (!fw_unsure || fw_unsure_group != g) return;
    if (r > fw_unsure_late) fw_settle(1, r);
    else if (r <= fw_unsure_from) fw_settle(0, r);
  endfunction

  // The copy was made at the start of the window, or it waits for the group's release
  function void fw_settle(bit copied, longint unsigned now);
    if (!fw_unsure) return;
    fw_unsure = 0;
    fw_either_until = now + 2;
    if (copied) begin
      fw_commit(fw_unsure_from);
      fw_changed = fw_unsure_late;
    end
    tb_info($sformatf("model: firewall copy %s", copied ? "made" : "waits for the release"));
  endfunction

  // FW_CTRL and FW_STATUS reads tell a copy in doubt
  function void fw_read(logic pending, longint unsigned now);
    if (!fw_unsure) return;
    if (!pending) fw_settle(1, now);
    else if (now > fw_unsure_late) fw_settle(0, now);
  endfunction

  function void fw_commit(longint unsigned now);
    if (fw_unsure) begin
      fw_unsure = 0;
      fw_either_until = now + 2;
    end
    if (!fw_pending) return;
    if (fw_parity_error()) fw_parity_until = now;
    for (int n = 0; n < NUM_REGIONS; n++) begin
      fw_previous[n] = active[n];
      active[n] = shadow[n];
      fw_active[n] = shadow[n];
    end
    fw_changed = now;
    fw_pending = 0;
    settle(now);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Errors

  function void raise(err_src_e source, core_mask_t cores, longint unsigned earliest,
                      longint unsigned latest);
    bit avail;
    bit voted;
    core_mask_t lit;
    avail = ERR_AVAILABILITY_MASK[source];
    sticky[source] = 1;
    if (latest > raise_latest) raise_latest = latest;
    if (clear_status_at != 0 && clear_status_at + 2 >= earliest) status_unsure = 1;
    if (clear_first_at != 0 && clear_first_at + 2 >= earliest) first_unsure = 1;
    if (clear_port_at != 0 && clear_port_at + 2 >= earliest) port_unsure = 1;
    voted = source == ERR_OUTVOTE || source == ERR_NO_MAJORITY;
    lit = cores;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!cores[c] || !member[c] || core_group[c] < 0) continue;
      if (voted) lit |= held_before(core_group[c], latest);
      else if (!released[c]) lit |= group_formed[core_group[c]];
    end
    // A control copy error lights every port, whichever cores it names
    if (source == ERR_CTRL_COPY) lit = '1;

    // A core the exit has released is no longer a member, but the outputs were driven while it
    // was one, and the specification leaves open whether the other member ports light too
    for (int c = 0; c < NUM_CORES; c++)
      if (!voted && cores[c] && member[c] && core_group[c] >= 0 && released[c])
        loose_pins(group_formed[core_group[c]] & ~lit, avail);
    if (!first_valid) begin
      first_valid = 1;
      first_sources.delete();
      first_sources.push_back(source);
      first_cores = cores;
      first_low = earliest;
      first_high = latest;
      first_pins = lit;
      first_avail = avail;
      first_stamp_known = 0;
    end else if (earliest <= first_high && first_low + 2 >= earliest) begin
      first_sources.push_back(source);
      first_cores |= cores;
    end
    for (int p = 0; p < NUM_CORES; p++) begin
      if (!lit[p]) continue;
      if (avail) begin
        availability[p] = 1;
        availability_pin[p].change(1, earliest, latest);
        if (clear_port_at != 0 && clear_port_at + 2 >= earliest) availability_pin[p].free();
      end else begin
        integrity[p] = 1;
        integrity_pin[p].change(1, earliest, latest);
        if (clear_port_at != 0 && clear_port_at + 2 >= earliest) integrity_pin[p].free();
      end
    end
    tb_info($sformatf("model: error %s cores %b expected in [%0d,%0d]", source.name(), cores,
                      earliest, latest));
    settle(latest);
  endfunction

  // The voter's flags light the ports of the cores the group had in the cycle before the
  // judgment, which is the cycle before the pins' latest. Every release up to that cycle is
  // known when the outputs meet at the compare, since a release follows the handshake by one.
  function core_mask_t held_before(int g, longint unsigned latest);
    core_mask_t held;
    held = group_formed[g];
    for (int c = 0; c < NUM_CORES; c++)
      if (held[c] && released[c] && core_group[c] == g && released_at[c] + 2 <= latest)
        held[c] = 0;
    return held;
  endfunction

  function void loose_pins(core_mask_t ports, bit avail);
    for (int p = 0; p < NUM_CORES; p++) begin
      if (!ports[p]) continue;
      pins_loose[p] = 1;
      if (avail) availability_pin[p].free();
      else integrity_pin[p].free();
    end
  endfunction

  // An error raised by a fault the test forced inside the frame, with the reaction the
  // specification gives for its source
  function void internal_fault(err_src_e source, core_mask_t cores, longint unsigned earliest,
                               longint unsigned latest);
    bit safe[NUM_GROUPS];
    for (int g = 0; g < NUM_GROUPS; g++) begin
      safe[g] = 0;
      if (group_state[g] == GROUP_NONE || group_state[g] == GROUP_SAFE) continue;
      if (source == ERR_CTRL_COPY) safe[g] = 1;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (!cores[c] || !member[c] || core_group[c] != g || released[c]) continue;
        if (source inside {ERR_MISMATCH, ERR_PAR_DELAY, ERR_PAR_BUFFER, ERR_PAR_PORT, ERR_BUF_INDEX,
                           ERR_RAIL, ERR_CMP_CODE, ERR_TIMER_RESET, ERR_TIMER_RELEASE,
                           ERR_TIMER_EXIT, ERR_TIMER_QUIESCE})
          safe[g] = 1;
      end
    end
    raise(source, cores, earliest, latest);

    // A member still waiting for its slot to leave warm reset may or may not be let out before
    // the safe state holds it again; the specification bounds only the final assertion
    for (int c = 0; c < NUM_CORES; c++)
      if (member[c] && core_group[c] >= 0 && safe[core_group[c]] && reset_pin[c].pending &&
          reset_pin[c].target === 1'b0)
        reset_pin[c].free();
    for (int g = 0; g < NUM_GROUPS; g++) if (safe[g]) enter_safe(g, earliest, latest + 3);
  endfunction

  // Announced ahead of the fault, because the scoreboard classifies a write once it is decided
  function void fw_parity_fault(longint unsigned at);
    fw_parity_from = at;
    fw_parity_until = '1;
  endfunction

  function void fw_copy_fault(int p, longint unsigned from, longint unsigned span_end);
    fw_copy_port = p;
    fw_copy_from = from;
    fw_copy_until = span_end;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers

  function logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    merged = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) merged[b*8+:8] = data[b*8+:8];
    return merged;
  endfunction

  function logic [7:0] group_status_byte(int c);
    logic [7:0] value;
    value = 0;
    value[0] = in_member_mask(c);
    value[1] = (core_group[c] > 0) && in_member_mask(c);
    value[3:2] = in_member_mask(c) ? 2'(core_slot[c]) : 2'b0;
    value[4] = isolated[c];
    value[5] = untested[c];
    value[6] = platform_request[c];
    return value;
  endfunction

  // An outvoted core leaves the member mask, though its port may still carry the group
  function bit in_member_mask(int c);
    return member[c] && !released[c] && core_group[c] >= 0 && group_live[core_group[c]][c];
  endfunction

  function logic [31:0] group_register(int g);
    logic [31:0] value;
    value = 0;
    value[2:0] = group_state[g];
    value[7:4] = group_live[g];
    value[9:8] = 2'(group_size[g]);
    value[13:12] = 2'(group_port[g]);
    return value;
  endfunction

  function bit dynamic_settled(longint unsigned now);
    return now >= settle_until;
  endfunction

  function reg_predict_t read_register(logic [11:0] addr, longint unsigned now);
    reg_predict_t p;
    int n;
    p = '0;
    p.mask = '1;
    case (addr)
      12'h000: p.value = 32'h5044_4C53;
      12'h004: p.value = 32'h0001_0000;
      12'h008: p.value = {4'h0, win_base};
      12'h00C: p.value = restore[31:0];
      12'h010: p.value = {24'h0, restore[39:32]};
      12'h014: p.value = {28'h0, eligible};
      12'h018: p.value = {27'h0, trigger_enable, 2'b00, trigger_size};
      12'h01C: begin
        p.value = 0;
        p.slverr_free = 1;
      end
      12'h020: begin
        p.value[1:0] = join_state;
        p.value[7:4] = join_call;
        p.value[11:8] = join_arrived;
        p.value[15:12] = join_accepted;
        p.value[17:16] = 2'(join_size);
        p.value[24] = join_refused;
        p.value[25] = join_opened;
        // Requests that met in one cycle may differ in size, and the pins cannot tell which opened
        if (join_status_loose) p.mask[25:16] = 0;
        if (join_state == JOIN_DRAIN) p.mask[11:8] = 0;
        if (!dynamic_settled(now)) p.mask = 0;
      end
      12'h024: begin
        for (int c = 0; c < NUM_CORES; c++) begin
          p.value[c*8+:8] = group_status_byte(c);
          if (isolated[c]) p.mask[c*8+5] = 0;
        end
        if (!dynamic_settled(now)) p.mask = 0;
      end
      12'h028, 12'h02C: begin
        p.value = group_register(addr == 12'h028 ? 0 : 1);
        if (!dynamic_settled(now)) p.mask = 0;
      end
      12'h030, 12'h034, 12'h038, 12'h03C, 12'h040, 12'h044:
      p.value = {16'h0, timer_limit[(addr-12'h030)/4]};
      12'h048: p.value = heartbeat;
      12'h04C: begin
        p.use_range = 1;
        p.low = now - frame_start - 1;
        p.high = now - frame_start + 1;
        p.mask = '1;
      end
      12'h050: p.value = 0;
      12'h060: begin
        p.value = {9'h0, sticky};
        p.value[0] = 0;
        if (!dynamic_settled(now) || errors_loose || status_unsure) p.mask = 0;
      end
      12'h064: begin
        p.value = {20'h0, availability, 4'h0, integrity};
        p.mask = ~{20'h0, pins_loose, 4'h0, pins_loose};
        if (!dynamic_settled(now) || errors_loose || port_unsure) p.mask = 0;
      end
      12'h068: begin
        p.value[31] = first_valid;
        p.mask = 32'h8000_0000;
        if (first_valid && first_sources.size() == 1) begin
          p.value[4:0] = first_sources[0];
          p.mask[4:0] = '1;
          for (int c = NUM_CORES - 1; c >= 0; c--) if (first_cores[c]) p.value[9:8] = 2'(c);
          p.mask[9:8] = '1;
        end
        if (!dynamic_settled(now) || errors_loose || first_unsure) p.mask = 0;
      end
      12'h06C: begin
        if (first_valid && first_stamp_known && !errors_loose && !first_unsure)
          p.value = 32'(first_stamp);
        else p.mask = 0;
      end
      12'h070: p.value = 0;
      12'h080, 12'h088: begin
        p.value = 0;
        p.slverr_free = 1;
      end
      12'h084: begin
        for (int c = 0; c < NUM_CORES; c++) begin
          p.value[c] = isolated[c];
          p.value[8+c] = untested[c];
          if (isolated[c]) p.mask[8+c] = 0;
        end
        if (!dynamic_settled(now)) p.mask = 0;
      end
      12'h08C: p.value = selftest_expect[31:0];
      12'h090: p.value = selftest_expect[63:32];
      12'h094: begin
        p.value = {20'h0, selftest_fail, 4'h0, selftest_pass};
        if (!dynamic_settled(now)) p.mask = 0;
      end
      12'h0A0: p.value = {29'h0, cst_entry};
      12'h0A4: begin
        p.value = {28'h0, cst_refused, cst_fail, cst_pass, cst_busy};
        if (cst_busy && now - cst_start_at > 2 * CMP_W - 8) p.mask[3:0] = 0;
        if (cst_pending || cst_unsure) p.mask = 0;
        if (!dynamic_settled(now)) p.mask = 0;
      end
      12'h0C0: begin
        p.value = {31'h0, fw_pending};
        if (!dynamic_settled(now) || fw_unsure) p.mask = 0;
      end
      12'h0C4: begin
        p.value = {30'h0, fw_parity_error(), fw_pending};
        if (fw_unsure) p.mask[0] = 0;
        if (!dynamic_settled(now)) p.mask = 0;
      end
      default: begin
        if (addr >= 12'h100 && addr < 12'h200 && addr[3:2] != 2'b11) begin
          n = (addr - 12'h100) / 16;
          case (addr[3:2])
            2'b00: p.value = {4'h0, shadow[n].base};
            2'b01: p.value = {4'h0, shadow[n].limit};
            default: p.value = {31'h0, shadow[n].enable};
          endcase
        end else begin
          p.value = 0;
          p.slverr = 1;
        end
      end
    endcase
    return p;
  endfunction

  function bit read_only(logic [11:0] addr);
    return addr inside {12'h000, 12'h004, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h04C, 12'h050,
                        12'h06C, 12'h070, 12'h084, 12'h094, 12'h0A4, 12'h0C4};
  endfunction

  // Returns the expected PSLVERR of a write and applies it
  function bit write_register(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                              longint unsigned now, output bit slverr_free);
    logic [31:0] merged;
    reg_predict_t probe;
    slverr_free = 0;
    probe = read_register(addr, now);
    if (probe.slverr) return 1;
    if (read_only(addr)) return 1;
    case (addr)
      12'h008: begin
        merged = strobe_merge({4'h0, win_base}, data, strb);
        win_base_previous = win_base;
        win_base = merged[27:0];
        win_base_view = win_base;
        win_changed = now;
        rom_window = win_base;
      end
      12'h00C: restore[31:0] = strobe_merge(restore[31:0], data, strb);
      12'h010: begin
        merged = strobe_merge({24'h0, restore[39:32]}, data, strb);
        restore[39:32] = merged[7:0];
      end
      12'h014: begin
        merged = strobe_merge({28'h0, eligible}, data, strb);
        eligible = merged[3:0];
      end
      12'h018: begin
        merged = strobe_merge({27'h0, trigger_enable, 2'b00, trigger_size}, data, strb);
        trigger_size = merged[1:0];
        trigger_enable = merged[4];
      end
      12'h01C: queue_request(SRC_APB, data[1:0], -1, 0, now);
      12'h030, 12'h034, 12'h038, 12'h03C, 12'h040, 12'h044: begin
        merged = strobe_merge({16'h0, timer_limit[(addr-12'h030)/4]}, data, strb);
        timer_limit[(addr-12'h030)/4] = (merged[15:0] < TIMER_MIN) ? 16'(TIMER_MIN) : merged[15:0];
      end
      12'h048: begin
        merged = strobe_merge(heartbeat, data, strb);
        heartbeat = (merged != 0 && merged < HEARTBEAT_MIN) ? HEARTBEAT_MIN : merged;
        heartbeat_start = now;
      end
      12'h060: begin
        for (int s = 1; s < NUM_ERR_SRC; s++) if (data[s]) sticky[s] = 0;
        clear_status_at = now;
        status_unsure = now <= raise_latest;
        settle(now, 3);
      end
      12'h064: begin
        clear_port_at = now;
        port_unsure = now <= raise_latest;
        for (int p = 0; p < NUM_CORES; p++) begin
          if (port_unsure) begin
            if (data[p]) begin
              integrity[p] = 0;
              integrity_pin[p].free();
            end
            if (data[8+p]) begin
              availability[p] = 0;
              availability_pin[p].free();
            end
            continue;
          end
          if (data[p] && integrity_pin[p].loose) begin
            integrity[p] = 0;
            if (integrity_pin[p].value) integrity_pin[p].change(0, now + 1, now + 2);
            else integrity_pin[p].set(0);
          end
          if (data[8+p] && availability_pin[p].loose) begin
            availability[p] = 0;
            if (availability_pin[p].value) availability_pin[p].change(0, now + 1, now + 2);
            else availability_pin[p].set(0);
          end
          if (data[p] && integrity[p]) begin
            integrity[p] = 0;
            integrity_pin[p].change(0, now + 1, now + 2);
          end
          if (data[8+p] && availability[p]) begin
            availability[p] = 0;
            availability_pin[p].change(0, now + 1, now + 2);
          end
        end
        settle(now, 3);
      end
      12'h068: if (data[31]) begin
        first_valid = 0;
        clear_first_at = now;
        first_unsure = now <= raise_latest;
        settle(now, 3);
      end
      12'h080: begin
        for (int g = 0; g < NUM_GROUPS; g++)
          if (data[g] && group_state[g] == GROUP_SAFE) dissolve_safe(g, now);
      end
      12'h088: return iso_release(data[3:0], now);
      12'h08C: selftest_expect[31:0] = strobe_merge(selftest_expect[31:0], data, strb);
      12'h090: selftest_expect[63:32] = strobe_merge(selftest_expect[63:32], data, strb);
      12'h0A0: begin
        merged = strobe_merge({29'h0, cst_entry}, data, strb);
        cst_entry = merged[2:0];
        if (data[8]) cst_start(now);
      end
      12'h0C0: begin
        if (data[0] && !fw_pending) begin
          fw_pending = 1;
          fw_commit_at = now;
          if (!group_exists()) fw_commit(now + 1);
          else if (forming_group() >= 0 && !group_shown_other(forming_group()))
            fw_maybe(now + 1, now + 1, forming_group());
          settle(now);
        end
      end
      default: begin
        if (addr >= 12'h100 && addr < 12'h200) begin
          int n;
          n = (addr - 12'h100) / 16;
          // A copy still in doubt is told by the answer
          if (fw_unsure && !sb.obs.apb_rsp.pslverr) fw_settle(1, now);
          else if (fw_unsure && now > fw_unsure_late) fw_settle(0, now);
          if (fw_unsure) begin
            slverr_free = 1;
            return 1;
          end
          if (fw_pending) return 1;
          case (addr[3:2])
            2'b00: begin
              merged = strobe_merge({4'h0, shadow[n].base}, data, strb);
              shadow[n].base = merged[27:0];
            end
            2'b01: begin
              merged = strobe_merge({4'h0, shadow[n].limit}, data, strb);
              shadow[n].limit = merged[27:0];
            end
            default: begin
              merged = strobe_merge({31'h0, shadow[n].enable}, data, strb);
              shadow[n].enable = merged[0];
            end
          endcase
        end
      end
    endcase
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Join

  function void queue_request(join_source_e source, int size, int port, axi_id_t id,
                              longint unsigned when);
    if (source == SRC_REQUEST) begin
      sb.push_local_b(port, id, AXI_RESP_OKAY, TAG_REQUEST, 0, serial_next);
      request_serial.push_back(serial_next++);
    end else request_serial.push_back(0);
    request_queue_valid.push_back(1);
    request_source.push_back(source);
    request_size.push_back(size);
    request_port.push_back(port);
    request_id.push_back(id);
    request_at.push_back(when);
    tb_info($sformatf("model: join request of %0d from %s for cycle %0d", size, source.name(), when));

    // The specification does not say whether a REQUEST write whose data arrives as the frame
    // takes its core's warm reset request, or up to two cycles before, still makes its request,
    // so either is accepted
    request_drop.push_back(source == SRC_REQUEST && platform_held[port]);
    for (int c = 0; c < NUM_CORES; c++) call_pin[c].free();
    settle(when + 6);
  endfunction

  // Eligibility for a join that opens in a given cycle, from the state of the cycle before, the
  // request's own. A core released by an exit counts as free from its release when
  // released_free is set, otherwise from the dissolve. The cores of a comparator self-test
  // whose end falls in the window the specification allows are taken as free when cst_ended is
  // set.
  function core_mask_t eligible_at(longint unsigned when, bit cst_ended, bit released_free);
    core_mask_t mask;
    mask = 0;
    for (int c = 0; c < NUM_CORES; c++)
      mask[c] = free_at(c, when, released_free) && !isolated[c] && !untested[c] &&
          !held_at(c, when) && !cst_holds(c, when, cst_ended) && eligible[c];
    return mask;
  endfunction

  function core_mask_t eligible_now(longint unsigned when = '1);
    return eligible_at(when, 0, 0);
  endfunction

  function bit free_at(int c, longint unsigned when, bit released_free);
    if (released_free && member[c] && released[c] && released_at[c] < when) return 1;
    if (released_free && !member[c] && released_at[c] != 0 && released_at[c] < when) return 1;
    return !member[c] && free_since[c] < when;
  endfunction

  // Platform hold of core c in a given cycle: its warm reset follows the request one cycle
  // after the frame sees the request change
  function bit held_at(int c, longint unsigned when);
    if (platform_held[c]) return held_since[c] < when;
    return held_since[c] < when && held_until[c] >= when;
  endfunction

  // Comparator self-test on core c in a given cycle: 0 not running, 1 running, 2 either,
  // because the specification bounds its end but does not give the cycle
  function int cst_state(int c, longint unsigned when);
    if ((cst_pending || cst_unsure) &&
        (c == entry_first(cst_pending_entry) || c == entry_second(cst_pending_entry))) begin
      if (when <= cst_pending_at + 1) return 0;
      return cst_unsure ? 2 : 1;
    end
    if (!cst_known || (c != cst_first && c != cst_second) || when <= cst_start_at + 1) return 0;
    if (cst_end_seen != 0 && when > cst_end_seen) return 0;
    if (when < cst_busy_seen) return 1;
    if (when < cst_start_at + CST_END_EARLIEST) return 1;
    if (when > cst_start_at + CST_END_LATEST) return 0;
    return 2;
  endfunction

  function bit cst_holds(int c, longint unsigned when, bit cst_ended);
    int state;
    state = cst_state(c, when);
    return state == 1 || (state == 2 && !cst_ended);
  endfunction

  // JOIN_STATUS turns idle in the first cycle of the new group's reset step, which the
  // specification leaves open between the cycle the members' warm reset pins rise and the one
  // before (early)
  function bit join_running(longint unsigned when, bit early = 0);
    if (join_state != JOIN_IDLE || join_idle_since > when) return 1;
    return join_group >= 0 &&
        (group_reset_seen[join_group] == 0 || group_reset_seen[join_group] > when + early);
  endfunction

  // Groups for a join that opens in a given cycle, counting those dissolved since the cycle
  // before
  function int groups_at(longint unsigned when, bit triples_only);
    int count;
    count = 0;
    for (int g = 0; g < NUM_GROUPS; g++)
      if (group_state[g] != GROUP_NONE && (!triples_only || group_size[g] == 3)) count++;
    foreach (dissolved_at[i])
      if (dissolved_at[i] >= when && (!triples_only || dissolved_size[i] == 3)) count++;
    return count;
  endfunction

  function bit refuse_at(int size, longint unsigned when, bit cst_ended, bit released_free,
                         output string reason, input bit early = 0);
    core_mask_t snapshot;
    snapshot = eligible_at(when, cst_ended, released_free);
    reason = "";
    if (join_running(when - 1, early)) reason = "a join is running";
    else if (size != 2 && size != 3) reason = "size not 2 or 3";
    else if (size > $countones(snapshot)) reason = "too few eligible cores";
    else if (size == 3 && groups_at(when, 0) != 0) reason = "a group exists";
    else if (size == 2 && (groups_at(when, 0) >= 2 || groups_at(when, 1) != 0))
      reason = "no free group";
    return reason != "";
  endfunction

  function bit refuse_reason(int size, output string reason, input longint unsigned when = cycle);
    return refuse_at(size, when, 0, 0, reason);
  endfunction

  // Queue position order of the requests that met: by request cycle, then APB, REQUEST writes
  // by port and the trigger. The synchronizer may take a third cycle (shift).
  function int request_cycle(int i, int shift);
    return request_at[i] + ((request_source[i] == SRC_TRIGGER) ? shift : 0);
  endfunction

  function void request_order(ref int order[$], input int shift);
    order.sort() with (request_cycle(item, shift) * 16 + (request_source[item] == SRC_APB ? 0 :
                       request_source[item] == SRC_REQUEST ? 1 + request_port[item] : 8));
  endfunction

  // One way the frame may take the requests that met. The request cycle of a trigger is known
  // to a cycle (shift), a REQUEST write whose core was warm reset as it was
  // decoded may be dropped, and the end of a comparator self-test and the freedom of cores
  // released by an exit before the dissolve are not given to the cycle.
  function join_case_t plan_case(int order[$], int shift, bit cst_ended, bit released_free,
                                 bit drop, bit early);
    join_case_t plan;
    core_mask_t tested;
    plan = '0;
    plan.opened = -1;
    plan.shift = shift;
    plan.cst_ended = cst_ended;
    plan.released_free = released_free;
    plan.early = early;
    foreach (order[k]) begin
      int i;
      longint unsigned when;
      string reason;
      i = order[k];
      if (drop && request_drop[i]) begin
        plan.dropped[i] = 1;
        continue;
      end
      when = request_cycle(i, shift) + 1;
      if (plan.opened >= 0 ||
          refuse_at(request_size[i], when, cst_ended, released_free, reason, early)) begin
        plan.refused[i] = 1;
        continue;
      end
      plan.opened = i;
      plan.size = request_size[i];
      plan.open_request = request_cycle(i, shift);
      plan.call = eligible_at(when, cst_ended, released_free);
    end

    // A START that met the requests is refused only if the join came first, which it does when
    // the START is written in its request cycle or later, and called a core of its entry
    if (cst_pending && plan.opened >= 0 && cst_pending_at >= plan.open_request) begin
      tested = 0;
      tested[entry_first(cst_pending_entry)] = 1;
      tested[entry_second(cst_pending_entry)] = 1;
      plan.cst_refused = (plan.call & tested) != 0;
    end
    return plan;
  endfunction

  function bit same_case(join_case_t a, join_case_t b);
    return a.opened == b.opened && a.size == b.size && a.call == b.call &&
        a.refused == b.refused && a.dropped == b.dropped && a.cst_refused == b.cst_refused;
  endfunction

  // Every case the specification allows for the requests at the head of the queue
  function void plan_cases(int order[$]);
    bit timed;
    bit cst_open;
    bit released_open;
    bit drop_open;
    bit early_open;
    longint unsigned first;
    longint unsigned last;
    join_cases.delete();
    timed = 0;
    drop_open = 0;
    first = '1;
    last = 0;
    foreach (order[k]) begin
      if (request_source[order[k]] == SRC_TRIGGER) timed = 1;
      if (request_drop[order[k]]) drop_open = 1;
      if (request_at[order[k]] < first) first = request_at[order[k]];
      if (request_at[order[k]] > last) last = request_at[order[k]];
    end
    cst_open = 0;
    released_open = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (longint unsigned t = first; t <= last + 3; t++) if (cst_state(c, t) == 2) cst_open = 1;
      if (member[c] && released[c]) released_open = 1;
    end
    early_open = join_group >= 0 && group_reset_seen[join_group] != 0 &&
        group_reset_seen[join_group] + 2 >= first && group_reset_seen[join_group] <= last + 2;
    for (int shift = 0; shift <= (timed ? 1 : 0); shift++)
      for (int cst_ended = 0; cst_ended <= int'(cst_open); cst_ended++)
        for (int released_free = 0; released_free <= int'(released_open); released_free++)
          for (int drop = 0; drop <= int'(drop_open); drop++)
            for (int early = 0; early <= int'(early_open); early++) begin
              join_case_t plan;
              bit known;
              request_order(order, shift);
              plan = plan_case(order, shift, cst_ended, released_free, drop, early);
              known = 0;
              foreach (join_cases[k]) if (same_case(join_cases[k], plan)) known = 1;
              if (!known) join_cases.push_back(plan);
            end
    cases_deadline = last + (timed ? 4 : 2);
    cases_first = first;
    foreach (order[k]) if (request_source[order[k]] == SRC_TRIGGER) begin
      for (int g = 0; g < NUM_GROUPS; g++)
        if (group_state[g] == GROUP_EXIT || exit_success[g]) race_seen(RANDOM_RACE_TRIGGER_EXIT);
      foreach (dissolved_at[i])
        if (dissolved_at[i] + 4 >= cases_first && dissolved_at[i] <= last + 4)
          race_seen(RANDOM_RACE_TRIGGER_EXIT);
      for (int c = 0; c < NUM_CORES; c++)
        if ((held_since[c] + 4 >= cases_first && held_since[c] <= last + 4) ||
            (held_until[c] + 4 >= cases_first && held_until[c] <= last + 4))
          race_seen(RANDOM_RACE_TRIGGER_WARM);
    end
    if (cst_open) race_seen(RANDOM_RACE_CST_END);
    if (cst_pending || (cst_busy && cst_start_at + 3 >= cases_first && cst_start_at <= last + 3))
      race_seen(RANDOM_RACE_CST_START);
    for (int k = 0; k < order.size(); k++)
      for (int m = 0; m < order.size(); m++)
        if (request_source[order[k]] == SRC_TRIGGER && request_source[order[m]] == SRC_REQUEST)
          race_seen(RANDOM_RACE_TRIGGER_REQUEST);
  endfunction

  // The join call on the MSIP pins tells the cases apart. A core counts only while its own
  // platform line, and after a recent group that of every core, has been low.
  function void watch_call(longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (sb.obs.msip[c] === 1'b0) call_low_seen[c] = 1;
      else if (sb.obs.msip[c] === 1'b1 && call_low_seen[c]) call_rise_seen[c] = 1;
    end
  endfunction

  function core_mask_t call_readable(longint unsigned now);
    core_mask_t mask;
    int quiet;
    quiet = int'(now - cases_first) + 8;
    for (int c = 0; c < NUM_CORES; c++) begin
      mask[c] = call_low_seen[c] && sb.plat_msip_quiet[c] >= quiet;
      if (sb.member_until[c] + 12 > cases_first)
        for (int m = 0; m < NUM_CORES; m++) if (sb.plat_msip_quiet[m] < quiet) mask[c] = 0;
    end
    return mask;
  endfunction

  // Keep the cases that agree with what was seen
  function void filter_cases(core_mask_t readable, core_mask_t called);
    join_case_t kept[$];
    foreach (join_cases[k])
      if (((join_cases[k].call ^ called) & readable) == 0) kept.push_back(join_cases[k]);
    if (kept.size() == 0) begin
      tb_error($sformatf("join call %b on the MSIP pins (readable %b) fits no allowed case",
                         called & readable, readable));
      return;
    end
    join_cases = kept;
  endfunction

  // A REQUEST write's answer names the case: OKAY when its join opened, SLVERR when refused
  function void request_answered(int serial, logic [1:0] resp, longint unsigned now);
    join_case_t kept[$];
    int position;
    if (request_result.exists(serial)) return;
    if (!cases_open) process_requests(now, 1);
    if (request_result.exists(serial)) return;
    position = -1;
    foreach (request_serial[i]) if (request_serial[i] == serial) position = i;
    if (position < 0) return;
    if (!cases_open || request_at[position] > request_at[0] + 2) begin
      request_result[serial] = {1'b1, resp};
      return;
    end
    foreach (join_cases[k])
      if (!join_cases[k].dropped[position] &&
          ((resp == AXI_RESP_OKAY) == (join_cases[k].opened == position)))
        kept.push_back(join_cases[k]);
    if (kept.size() != 0) join_cases = kept;
    if (kept.size() == 0 || !cases_differ()) process_requests(now, 1);
    else request_result[serial] = {1'b1, resp};
  endfunction

  function bit cases_differ();
    foreach (join_cases[k]) if (!same_case(join_cases[k], join_cases[0])) return 1;
    return 0;
  endfunction

  // Requests are decided two cycles late, and several that met within two cycles are decided
  // together. Where the specification allows more than one outcome, the decision waits until
  // the call pins have shown which one the frame took.
  function void process_requests(longint unsigned now, bit at_once = 0);
    int order[$];
    if (request_at.size() == 0) return;
    if (now < request_at[0] + 2 && !at_once) return;
    for (int i = 0; i < request_at.size(); i++) if (request_at[i] <= request_at[0] + 2) order.push_back(i);
    if (!cases_open) begin
      plan_cases(order);
      cases_open = 1;
      cases_plural = join_cases.size() > 1;
      call_low_seen = 0;
      call_rise_seen = 0;
      for (longint unsigned t = cases_first - 1; t < now; t++) begin
        if (t + 7 < now) continue;
        for (int c = 0; c < NUM_CORES; c++) begin
          logic [3:0] line;
          line = sb.irq_hist[c][sb.hist_index(t)];
          if (line[1] === 1'b0) call_low_seen[c] = 1;
          else if (line[1] === 1'b1 && call_low_seen[c]) call_rise_seen[c] = 1;
        end
      end
      watch_call(now);
      if (cases_plural)
        tb_info($sformatf("model: %0d ways to take the join requests, decided by %0d",
                          join_cases.size(), cases_deadline));
    end
    if (cases_differ() && now < cases_deadline) return;
    if (cases_differ()) filter_cases(call_readable(now), call_rise_seen);
    take_case(order, now);
  endfunction

  function void take_case(int order[$], longint unsigned now);
    join_case_t plan;
    core_mask_t unsure;
    bit answer_open[int];
    plan = join_cases[0];
    unsure = 0;
    foreach (join_cases[k]) begin
      unsure |= join_cases[k].call ^ plan.call;
      foreach (order[m])
        if (join_cases[k].refused[order[m]] != plan.refused[order[m]] ||
            join_cases[k].dropped[order[m]] != plan.dropped[order[m]])
          answer_open[order[m]] = 1;
    end
    request_order(order, plan.shift);
    foreach (order[k]) begin
      int i;
      i = order[k];
      if (plan.dropped[i]) begin
        tb_info($sformatf("model: REQUEST write of core %0d dropped by its warm reset",
                          request_port[i]));
      end else if (plan.refused[i]) begin
        string reason;
        void'(refuse_at(request_size[i], request_cycle(i, plan.shift) + 1, plan.cst_ended,
                        plan.released_free, reason, plan.early));
        tb_info($sformatf("model: join request from %s of cycle %0d refused (%s)",
                          request_source[i].name(), request_cycle(i, plan.shift), reason));
        if (request_source[i] == SRC_REQUEST)
          request_result[request_serial[i]] = {1'(answer_open.exists(i)), AXI_RESP_SLVERR};
        else begin
          join_refused = 1;
          join_opened = 0;
        end
      end else begin
        join_source = request_source[i];
        open_join(plan.size, plan.open_request, plan.call, order.size() > 1 || cases_plural,
                  request_source[i] == SRC_APB ? 2 : 4);
        if (request_source[i] == SRC_REQUEST)
          request_result[request_serial[i]] = {1'(answer_open.exists(i)), AXI_RESP_OKAY};
      end
    end
    if (order.size() > 1 || cases_plural) join_status_loose = 1;
    if (unsure != 0)
      tb_info($sformatf("model: the call pins could not tell the cases apart on cores %b", unsure));
    take_cst(plan);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (call_pin[c].loose) call_pin[c].set(join_call[c]);
      if (unsure[c]) call_pin[c].free();
    end
    order.sort();
    for (int k = order.size() - 1; k >= 0; k--) begin
      request_queue_valid.delete(order[k]);
      request_source.delete(order[k]);
      request_size.delete(order[k]);
      request_port.delete(order[k]);
      request_id.delete(order[k]);
      request_at.delete(order[k]);
      request_serial.delete(order[k]);
      request_drop.delete(order[k]);
    end
    join_cases.delete();
    cases_open = 0;
    cases_plural = 0;
  endfunction

  // A START that met the requests, and what the call told of a self-test's end
  function void take_cst(join_case_t plan);
    core_mask_t tested;
    if (cst_pending) begin
      cst_pending = 0;
      if (plan.cst_refused) begin
        cst_refused = 1;
        tb_info("model: comparator self-test start refused behind the join");
      end else start_cst(cst_pending_entry, cst_pending_at);
      settle(cst_pending_at, 3);
    end
    if (!cst_known || !cst_busy || plan.opened < 0) return;
    tested = 0;
    tested[cst_first] = 1;
    tested[cst_second] = 1;
    if (cst_state(cst_first, plan.open_request + 1) != 2) return;
    if ((plan.call & tested) != 0) begin
      tb_info("model: the join called the cores of a comparator self-test that had ended");
      cst_end_seen = plan.open_request + 1;
      cst_finished(1, 0, plan.open_request + 1);
    end else if ((eligible_at(plan.open_request + 1, 1, plan.released_free) & tested) != 0)
      cst_busy_seen = plan.open_request + 2;
  endfunction

  function void open_join(int size, longint unsigned when, core_mask_t snapshot, bit ambiguous,
                          int slack);
    join_snapshot = snapshot;
    join_call = join_snapshot;
    join_size = size;
    join_state = JOIN_BARRIER;
    join_arrived = 0;
    join_accepted = 0;
    join_refused = 0;
    join_opened = 1;
    join_status_loose = ambiguous;
    join_open_at = when + 1;
    join_drained = 0;
    for (int c = 0; c < NUM_CORES; c++) if (join_call[c]) call_pin[c].change(1, when + 1, when + slack);
    tb_info($sformatf("model: join of %0d opened, call %b", size, join_call));
    settle(when + 4);
  endfunction

  // The call bit of a STATUS read may already show a join request the model has not decided,
  // and a read held behind earlier reads may be answered after the barrier has decided
  function void status_read(int p, axi_id_t id);
    sb.push_local_r(p, id, {2{status_word(p)}}, AXI_RESP_OKAY, 1, TAG_STATUS);
    if (request_at.size() != 0 || join_state == JOIN_BARRIER)
      sb.local_r[p][sb.local_r[p].size()-1].either = 1;
  endfunction

  // A JOIN read that met a queued request: if it counts as an arrival, its rejection is taken
  // back, unless the frame has already given it
  function void late_join_read(int c, axi_id_t id, longint unsigned arrival, int serial);
    int k;
    k = -1;
    foreach (sb.local_r[c][i]) if (sb.local_r[c][i].serial == serial) k = i;
    if (k < 0) return;
    if (!(join_state == JOIN_BARRIER && join_call[c] && !join_arrived[c] && arrival >= join_open_at &&
          !platform_held[c]))
      return;
    sb.local_r[c].delete(k);
    join_read(c, id, arrival);
  endfunction

  // A JOIN read decoded at the port of core c (one cycle after the core-side handshake)
  function void join_read(int c, axi_id_t id, longint unsigned arrival);
    // A warm reset request seen with the handshake wins, and the read is dropped unanswered
    if (platform_held[c]) return;

    // A join request still waiting in the queue may open the barrier before this arrival. The
    // rejection is expected at once all the same, and taken back if the read counts.
    if (join_state == JOIN_IDLE && request_at.size() != 0) begin
      sb.push_local_r(c, id, {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
      sb.local_r[c][sb.local_r[c].size()-1].serial = -serial_next;
      late_join_core.push_back(c);
      late_join_id.push_back(id);
      late_join_at.push_back(arrival);
      late_join_serial.push_back(-serial_next);
      serial_next++;
      return;
    end
    if (join_state == JOIN_BARRIER && join_call[c] && !join_arrived[c] && arrival >= join_open_at) begin
      join_arrived[c] = 1;
      join_arrive_at[c] = arrival;
      join_id[c] = id;
      arrivals_now[c] = 1;
      join_last_arrival = arrival;
      tb_info($sformatf("model: core %0d arrived at the barrier", c));
      settle(arrival);
    end else begin
      sb.push_local_r(c, id, {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
    end
  endfunction

  function void decide_join(longint unsigned now);
    int ranked[$];
    int accepted_count;
    int last_accepted;
    if (join_state != JOIN_BARRIER) return;

    // Only reads that have arrived by this cycle count, and later ones are rejected at once
    for (int c = 0; c < NUM_CORES; c++)
      if (join_arrived[c] && join_arrive_at[c] <= now) ranked.push_back(c);
    if (ranked.size() < join_size) return;
    join_last_arrival = 0;
    foreach (ranked[k])
      if (join_arrive_at[ranked[k]] > join_last_arrival) join_last_arrival = join_arrive_at[ranked[k]];
    for (int c = 0; c < NUM_CORES; c++)
      if (join_arrived[c] && join_arrive_at[c] > now)
        sb.push_local_r(c, join_id[c], {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
    ranked.sort() with (join_arrive_at[item] * 8 + ((item - join_pointer + NUM_CORES) % NUM_CORES));
    accepted_count = 0;
    last_accepted = 0;
    foreach (ranked[k]) begin
      if (accepted_count < join_size) begin
        join_accepted[ranked[k]] = 1;
        accepted_count++;
        last_accepted = ranked[k];
      end else begin
        sb.push_local_r(ranked[k], join_id[ranked[k]], {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1,
                        TAG_JOIN);
      end
    end
    join_pointer = (last_accepted + 1) % NUM_CORES;
    join_state = JOIN_DRAIN;
    join_decided_at = now;
    join_drain_at = join_last_arrival;
    for (int c = 0; c < NUM_CORES; c++)
      if (join_call[c]) call_pin[c].change(0, join_last_arrival, join_last_arrival + 2);
    join_call = 0;
    tb_info($sformatf("model: join decided, accepted %b, pointer %0d", join_accepted,
                      join_pointer));
    settle(now);
  endfunction

  function int free_group_index();
    for (int g = 0; g < NUM_GROUPS; g++) if (group_state[g] == GROUP_NONE) return g;
    return -1;
  endfunction

  // Drain done: the group is formed and its members go to reset
  function void form_group(longint unsigned now);
    int g;
    int slot;
    int members;
    g = free_group_index();
    if (g < 0) begin
      tb_error("model: no free group entry for an accepted join");
      return;
    end
    join_group = g;
    sb.diverged[g] = 0;
    group_state[g] = GROUP_RESET;
    group_members[g] = join_accepted;
    group_formed[g] = join_accepted;
    group_live[g] = join_accepted;
    group_size[g] = join_size;
    group_reset_at[g] = now;
    members = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!join_accepted[c]) continue;
      if (members == 0) group_port[g] = c;
      slot = (join_size == 2) ? members * 2 : members;
      members++;
      member[c] = 1;
      core_group[c] = g;
      core_slot[c] = slot;
      released[c] = 0;
      released_at[c] = 0;
      in_group_reset[c] = 0;
      reaction_pending[c] = 0;
      reaction_judged_at[c] = 0;
      reset_pin[c].change(1, now, now + RESET_CYCLES);
      lock_pin[c].change(1, now + 1, now + RESET_CYCLES + 1);
      sb.hold_from[c] = now;
    end
    join_state = JOIN_IDLE;
    join_accepted = 0;
    join_arrived = 0;
    join_snapshot = 0;
    join_drained = 1;
    timer_start[g] = now;
    timer_kind[g] = TIMER_RESET;
    timer_running[g] = 1;
    tb_info($sformatf("model: group %0d formed, members %b, port %0d", g, group_members[g],
                      group_port[g]));
    settle(now + 24);
  endfunction

  // Live member of the lowest slot
  function int first_live(int g);
    int best;
    best = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!group_members[g][c] || !group_live[g][c] || isolated[c]) continue;
      if (best < 0 || core_slot[c] < core_slot[best]) best = c;
    end
    return best;
  endfunction

  // The slot-0 member's warm reset fell (in a triple without slot 0, the cycle it would have):
  // the others follow one cycle per slot
  function void release_started(int g, longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!member[c] || core_group[c] != g || core_slot[c] == 0 || isolated[c]) continue;
      reset_pin[c].change(0, now + core_slot[c], now + core_slot[c]);
    end
    group_release_at[g] = now;
    group_state[g] = GROUP_LOCKED;
    timer_running[g] = 0;
    for (int c = 0; c < NUM_CORES; c++) if (group_members[g][c]) in_group_reset[c] = 0;
    if (!group_rewarm[g]) begin
      heartbeat_start = now;
      if (join_group == g) join_group = -1;
      fw_commit(now);
    end
    group_rewarm[g] = 0;
    settle(now + 4);
  endfunction

  // The group number is taken in the reset step, so a group that dissolved after the drain
  // completed leaves its lower number to the new one
  function void relocate_group(int from, int to);
    group_state[to] = group_state[from];
    group_members[to] = group_members[from];
    group_formed[to] = group_formed[from];
    group_live[to] = group_live[from];
    group_size[to] = group_size[from];
    group_port[to] = group_port[from];
    exit_arrived[to] = exit_arrived[from];
    exit_first_at[to] = exit_first_at[from];
    exit_last_at[to] = exit_last_at[from];
    exit_deciding[to] = exit_deciding[from];
    exit_idle_seen[to] = exit_idle_seen[from];
    exit_busy_seen[to] = exit_busy_seen[from];
    exit_free_since[to] = exit_free_since[from];
    exit_success[to] = exit_success[from];
    exit_released[to] = exit_released[from];
    exit_release_at[to] = exit_release_at[from];
    group_reset_at[to] = group_reset_at[from];
    group_release_at[to] = group_release_at[from];
    group_compare[to] = group_compare[from];
    group_degraded[to] = group_degraded[from];
    group_quiesce_wait[to] = group_quiesce_wait[from];
    group_rewarm[to] = group_rewarm[from];
    group_owner_vector[to] = group_owner_vector[from];
    group_reset_seen[to] = group_reset_seen[from];
    timer_start[to] = timer_start[from];
    timer_kind[to] = timer_kind[from];
    timer_running[to] = timer_running[from];
    sb.diverged[to] = sb.diverged[from];
    for (int c = 0; c < NUM_CORES; c++) if (group_members[to][c]) core_group[c] = to;
    if (join_group == from) join_group = to;
    if (fw_unsure_group == from) fw_unsure_group = to;
    clear_group(from);
    tb_info($sformatf("model: group %0d takes number %0d at its reset step", from, to));
  endfunction

  // A GROUP0, GROUP1 or GROUP_STATUS read tells the number of a group formed beside a
  // SAFE_RELEASE
  function void group_number_read(logic [11:0] addr, logic [31:0] data);
    int g;
    int c;
    int shown;
    if (!group_number_unsure) return;
    g = group_number_group;
    if (group_state[g] == GROUP_NONE) begin
      group_number_unsure = 0;
      return;
    end
    c = group_port[g];
    case (addr)
      12'h028: shown = (data[2:0] != 0) ? 0 : 1;
      12'h02C: shown = (data[2:0] != 0) ? 1 : 0;
      default: begin
        if (!data[c*8]) return;
        shown = data[c*8+1];
      end
    endcase
    group_number_unsure = 0;
    tb_info($sformatf("model: group %0d reads as number %0d", g, shown));
    if (shown != g && group_state[shown] == GROUP_NONE) relocate_group(g, shown);
  endfunction

  // A change of a core's warm reset pin that the model announced has landed
  function void reset_landed(int c, logic level, longint unsigned now);
    int g;
    g = core_group[c];
    if (!member[c] || g < 0) return;
    // The frame ends a group on SAFE_RELEASE in the cycle after the write or the one after that,
    // so a reset step in the cycle after the write may find group 0 taken or free
    if (level && group_state[g] == GROUP_RESET && !group_rewarm[g] && group_reset_seen[g] == 0 &&
        g > 0 && group_state[0] == GROUP_NONE) begin
      if (group_free_safe[0] && group_free_since[0] + 4 >= now) race_seen(RANDOM_RACE_SAFE_FORMING);
      if (group_free_since[0] + (group_free_safe[0] ? 1 : 0) <= now) begin
        relocate_group(g, 0);
        g = core_group[c];
      end else if (group_free_since[0] == now) begin
        group_number_unsure = 1;
        group_number_group = g;
        tb_info($sformatf("model: group %0d may take number 0 at its reset step", g));
      end
    end
    if (level && group_state[g] == GROUP_RESET && !group_rewarm[g] && group_reset_seen[g] == 0)
      fw_reset_step(g, now);
    if (level && group_state[g] == GROUP_RESET && !group_rewarm[g]) begin
      if (group_reset_seen[g] == 0) group_reset_seen[g] = now;
      else if (group_reset_seen[g] != now)
        tb_error($sformatf("members of group %0d entered warm reset in different cycles", g));
      lock_pin[c].change(1, now + 1, now + 1);
      if (core_slot[c] == 0) begin
        reset_pin[c].change(0, now + RESET_CYCLES, now + RESET_CYCLES);
        sb.note_reset_step(g, now);
      end
    end
    if (!level && c == first_live(g) && group_state[g] == GROUP_RESET)
      release_started(g, now - core_slot[c]);
  endfunction

  // Reserved-window access decoded at port p (for a write, once its data has arrived)
  function void window_access(int p, axi_ax_t ax, bit is_write, logic [127:0] wdata,
                              longint unsigned now);
    logic [11:0] offset;
    logic [63:0] lane;
    bit legal;
    offset = {ax.addr[11:3], 3'b000};
    legal = ax.len == 0 && ax.size <= 3;
    lane = wdata[63:0];
    if (!is_write) begin
      if (legal && offset == WIN_OFS_JOIN) join_read(p, ax.id, now + 1);
      else if (legal && offset == WIN_OFS_EXIT) exit_read(p, ax.id, now);
      else if (legal && offset == WIN_OFS_STATUS) status_read(p, ax.id);
      else sb.push_local_r(p, ax.id, 0, AXI_RESP_SLVERR, int'(ax.len) + 1, TAG_WINDOW);
    end else begin
      if (legal && offset == WIN_OFS_REQUEST) queue_request(SRC_REQUEST, lane[1:0], p, ax.id, now);
      else if (legal && offset == WIN_OFS_SELFTEST) begin
        // A group's write is the members', who are never untested, even when the port owner
        // has been outvoted and isolated
        if (!port_is_group(p)) selftest_write(p, lane, now);
        sb.push_local_b(p, ax.id, AXI_RESP_OKAY, TAG_SELFTEST);
      end else sb.push_local_b(p, ax.id, AXI_RESP_SLVERR, TAG_WINDOW);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Exit

  function void exit_arrival(int c, longint unsigned now);
    int g;
    g = core_group[c];
    if (g < 0 || !member[c] || released[c]) return;
    if (group_state[g] != GROUP_LOCKED && group_state[g] != GROUP_EXIT) return;
    if (exit_arrived[g] == 0) begin
      exit_first_at[g] = now;
      group_state[g] = GROUP_EXIT;
      timer_kind[g] = TIMER_EXIT;
      timer_running[g] = 1;

      // The timer counts from the first cycle the group is shown in EXIT, the one after the
      // arrival. After a BUSY answer handed over in b the group is shown LOCKED in b+2, so a
      // retry that arrives earlier starts the timer in b+3.
      timer_start[g] = now + 1;
      if (exit_busy_at[g] != 0 && timer_start[g] < exit_busy_at[g] + 3)
        timer_start[g] = exit_busy_at[g] + 3;
    end
    exit_arrived[g][c] = 1;
    exit_last_at[g] = now;
    if ((exit_arrived[g] & group_live[g]) == group_live[g]) begin
      exit_deciding[g] = 1;
      exit_idle_seen[g] = 0;
      exit_busy_seen[g] = 0;
    end
    settle(now);
  endfunction

  // The port's own EXIT read: answered once every member has arrived
  function void exit_read(int p, axi_id_t id, longint unsigned now);
    int g;
    g = port_group(p);
    if (g < 0 || !port_is_group(p) || group_state[g] == GROUP_SAFE) begin
      sb.push_local_r(p, id, {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_EXIT);
      return;
    end
    sb.push_local_r(p, id, 0, AXI_RESP_OKAY, 1, TAG_EXIT, g);
  endfunction

  // Check an EXIT answer as it reaches the port's core
  function bit exit_answer_ok(int g, logic [63:0] code, longint unsigned now);
    if (!exit_deciding[g]) begin
      tb_error($sformatf("EXIT answered for group %0d before every member arrived", g));
      return 0;
    end
    if (code == WIN_CODE_SUCCESS && !exit_idle_seen[g]) begin
      tb_error($sformatf("EXIT of group %0d answered SUCCESS with transfers outstanding", g));
      return 0;
    end
    if (code == WIN_CODE_BUSY && !exit_busy_seen[g]) begin
      tb_error($sformatf("EXIT of group %0d answered BUSY with nothing outstanding", g));
      return 0;
    end
    if (code != WIN_CODE_SUCCESS && code != WIN_CODE_BUSY) begin
      tb_error($sformatf("EXIT of group %0d answered %h", g, code));
      return 0;
    end
    exit_deciding[g] = 0;
    if (code == WIN_CODE_BUSY) begin
      exit_busy_at[g] = now;
      exit_arrived[g] = 0;
      group_state[g] = GROUP_LOCKED;
      timer_running[g] = 0;
      tb_info($sformatf("model: group %0d exit refused busy", g));
    end else begin
      exit_success[g] = 1;
      tb_info($sformatf("model: group %0d exit succeeded", g));
    end
    settle(now);
    return 1;
  endfunction

  // A member consumed the SUCCESS answer in its own view
  function void exit_consumed(int c, longint unsigned now);
    int g;
    g = core_group[c];
    if (g < 0 || !exit_success[g] || released[c]) return;

    // An outvoted member that takes the answer from the cycle after its judgment on (member 0
    // from the judgment cycle) is not released, and its isolation follows
    if (outvote_final(c, now)) begin
      tb_info($sformatf("model: outvoted core %0d took its EXIT answer in %0d, judged in %0d", c,
                        now, reaction_judged_at[c]));
      return;
    end

    // A member that took the answer before the error was judged was released before it, so the
    // reaction must leave it alone
    if (reaction_pending[c] && reaction_judged_at[c] != 0 && now < reaction_judged_at[c]) begin
      reset_pin[c].change(0, now, now);
      reaction_pending[c] = 0;
      reaction_judged_at[c] = 0;
    end

    // A member that takes the SUCCESS answer in the cycle a group error arrives is released
    // all the same, so its warm reset of the safe state is called off
    if (group_state[g] == GROUP_SAFE) reset_pin[c].change(0, now, now);
    released[c] = 1;
    released_at[c] = now + 1;
    exit_released[g][c] = 1;
    exit_release_at[g] = now + 1;
    sb.exit_release(g, c, now + 1);
    if (reaction_pending[c]) begin
      if (group_state[g] != GROUP_SAFE) late_isolation_until[c] = reset_pin[c].latest;
      else begin
        late_hold_until[c] = reset_pin[c].latest;
        lock_pin[group_port[g]].free();
      end
      reset_pin[c].free();
      lock_pin[c].free();
      reaction_pending[c] = 0;
    end else lock_pin[c].change(0, now + 2, now + 2);

    // A platform warm reset request still high at the release is acted on as for a free core
    if (platform_request[c]) begin
      platform_held[c] = 1;
      held_since[c] = now + 1;
      reset_pin[c].change(1, now + 1, now + 4);
    end
    exit_dissolve_check(g, now + 1);
    settle(now + 4);
  endfunction

  // An outvoted member that can no longer take the answer in cycle when
  function bit outvote_final(int c, longint unsigned when);
    int g;
    g = core_group[c];
    if (g < 0 || !reaction_pending[c] || group_state[g] == GROUP_SAFE || reaction_judged_at[c] == 0)
      return 0;
    return when > reaction_judged_at[c] || (core_slot[c] == 0 && when >= reaction_judged_at[c]);
  endfunction

  // The exit dissolves the group at the later of the last release and the isolation of an
  // outvoted member, which stays a member until its isolation takes effect
  function void exit_dissolve_check(int g, longint unsigned now);
    core_mask_t waiting;
    waiting = group_live[g] & ~exit_released[g];
    if (exit_released[g] == 0 || waiting != 0) return;

    // A member of a safe group that took its answer in the open window may still be held, and
    // the group dissolves only if it is not
    for (int c = 0; c < NUM_CORES; c++)
      if (group_members[g][c] && late_hold_until[c] != 0) begin
        if (exit_dissolve_due[g] == 0) exit_dissolve_due[g] = now;
        return;
      end
    dissolve(g, now);
  endfunction

  // Dissolves of the last cycles, for requests decided after them
  function void note_dissolve(int g, longint unsigned now);
    dissolved_at.push_back(now);
    dissolved_size.push_back(group_size[g]);
    while (dissolved_at.size() > 4) begin
      void'(dissolved_at.pop_front());
      void'(dissolved_size.pop_front());
    end
  endfunction

  function void dissolve(int g, longint unsigned now);
    int low;
    int high;
    sb.exit_tail(g);

    // A triple degraded to slots 0 and 1 compares its answer cycles in the cycle after
    low = -1;
    high = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!group_live[g][c]) continue;
      if (core_slot[c] == 0) low = c;
      if (core_slot[c] == 1) high = c;
    end
    if (group_size[g] == 3 && $countones(group_live[g]) == 2 && low >= 0 && high >= 0)
      for (int e = 0; e < NUM_ENTRIES; e++)
        if (entry_first(e) == low && entry_second(e) == high) entry_held_until[e] = now + 1;
    if (!group_live[g][group_port[g]]) lock_pin[group_port[g]].change(0, now + 1, now + 1);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (group_members[g][c]) begin
        member[c] = 0;
        core_group[c] = -1;
        released[c] = 0;
        free_since[c] = now;
      end
    end
    note_dissolve(g, now);
    clear_group(g);
    group_free_since[g] = now;
    group_free_safe[g] = 0;
    heartbeat_start = now;
    fw_commit(now);
    tb_info($sformatf("model: group %0d dissolved", g));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Error reaction

  function void enter_safe(int g, longint unsigned now, longint unsigned deadline = 0,
                           longint unsigned judged = 0);
    bit answered;
    if (deadline == 0) deadline = now + 8;
    if (group_state[g] == GROUP_SAFE) return;
    group_state[g] = GROUP_SAFE;
    safe_judged_at[g] = judged;
    sb.cancel_exit(g);
    answered = exit_success[g] || exit_deciding[g];
    if (!answered) begin
      exit_arrived[g] = 0;
      exit_deciding[g] = 0;
    end
    timer_running[g] = 0;

    // Once the EXIT answer is due, a member may take it and be released before the reaction
    // lands, which the specification does not order, so either is accepted then
    for (int c = 0; c < NUM_CORES; c++) begin
      if (group_members[g][c] && !isolated[c] && !released[c]) begin
        reset_pin[c].change(1, now, deadline);
        reaction_pending[c] = answered;
        reaction_judged_at[c] = judged;
      end
    end
    fw_commit(now);
    settle(now + 8);
    tb_info($sformatf("model: group %0d to safe state", g));
  endfunction

  function void dissolve_safe(int g, longint unsigned now);
    int forming;
    forming = forming_group();
    for (int h = 0; h < NUM_GROUPS; h++)
      if (h != g && group_state[h] == GROUP_RESET && !group_rewarm[h] &&
          group_reset_seen[h] != 0 && group_reset_seen[h] + 4 >= now)
        race_seen(RANDOM_RACE_SAFE_FORMING);
    if (forming >= 0) race_seen(RANDOM_RACE_SAFE_FORMING);
    note_dissolve(g, now + 1);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!group_members[g][c]) continue;
      member[c] = 0;
      core_group[c] = -1;
      if (!released[c]) begin
        isolated[c] = 1;
        untested[c] = 1;
        lock_pin[c].change(0, now + 1, now + 3);
      end
      released[c] = 0;
    end
    clear_group(g);
    group_free_since[g] = now + 1;
    group_free_safe[g] = 1;

    // A copy that waits for a boundary is made as soon as no group is left. The
    // specification does not give the cycle in which SAFE_RELEASE ends the group, and the
    // frame copies one cycle later than this, so a write handed over then may meet either set.
    // A group whose drain has completed but whose reset step the pins have not yet shown may
    // appear in either cycle, and then the copy may wait for its release.
    if (!group_exists()) begin
      fw_commit(now + 1);
      if (fw_changed == now + 1) fw_changed = now + 2;
    end else if (forming >= 0 && fw_pending && !group_shown_other(forming))
      fw_maybe(now + 1, now + 2, forming);
    settle(now + 4);
  endfunction

  function bit iso_release(core_mask_t mask, longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!mask[c]) continue;
      if (!isolated[c] || port_group(c) >= 0) return 1;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!mask[c]) continue;
      // An outvoted member leaves its degraded triple for good
      if (member[c] && core_group[c] >= 0) begin
        group_members[core_group[c]][c] = 0;
        member[c] = 0;
        core_group[c] = -1;
        free_since[c] = now;
      end
      isolated[c] = 0;
      untested[c] = 1;
      selftest_pass[c] = 0;
      selftest_fail[c] = 0;
      if (!platform_request[c]) reset_pin[c].change(0, now + 1, now + 3);
      else platform_held[c] = 1;
    end
    settle(now + 4);
    return 0;
  endfunction

  // A divergence seen at the cores' pins
  function void pair_mismatch(int g, longint unsigned seen, longint unsigned latest);
    core_mask_t named;
    named = group_live[g];
    if (group_state[g] == GROUP_SAFE) return;
    raise(ERR_MISMATCH, named, seen > 2 ? seen - 2 : 0, latest);
    enter_safe(g, seen, latest + 3, latest - 1);
  endfunction

  function void triple_outvote(int g, int c, longint unsigned seen, longint unsigned latest);
    if (group_state[g] == GROUP_SAFE) return;
    if (group_degraded[g] || c < 0) begin
      triple_no_majority(g, seen, latest);
      return;
    end
    raise(ERR_OUTVOTE, core_mask_t'(1 << c), seen > 2 ? seen - 2 : 0, latest);

    // Once the EXIT answer is due, the member may take it and be released before the isolation
    // lands, which the specification does not order, so it stays in the group until either
    if (exit_success[g] || exit_deciding[g]) begin
      if (!released[c]) begin
        reset_pin[c].change(1, seen, latest + 3);
        if (c != group_port[g]) lock_pin[c].change(0, seen, latest + 4);
        reaction_pending[c] = 1;
        reaction_judged_at[c] = latest - 1;
      end
      settle(latest + 4);
      return;
    end
    group_live[g][c] = 0;
    group_degraded[g] = 1;
    isolated[c] = 1;
    untested[c] = 1;
    exit_arrived[g][c] = 0;
    exit_live_changed(g);
    reset_pin[c].change(1, seen, latest + 3);
    if (c != group_port[g]) lock_pin[c].change(0, seen, latest + 4);
    settle(latest + 4);
  endfunction

  // After an isolation the group returns to LOCKED if no live member has arrived, and the answer
  // is due once every live member has
  function void exit_live_changed(int g);
    if (group_state[g] != GROUP_EXIT) return;
    if ((exit_arrived[g] & group_live[g]) == 0) begin
      group_state[g] = GROUP_LOCKED;
      timer_running[g] = 0;
      exit_deciding[g] = 0;
    end else if ((exit_arrived[g] & group_live[g]) == group_live[g] && !exit_deciding[g]) begin
      exit_deciding[g] = 1;
      exit_idle_seen[g] = 0;
      exit_busy_seen[g] = 0;
    end
  endfunction

  // An outvoted member whose isolation lands before it takes the EXIT answer leaves the live set
  // then, and the exit goes on with the others
  function void outvote_landed(int c, longint unsigned now);
    int g;
    g = core_group[c];
    reaction_pending[c] = 0;
    reaction_judged_at[c] = 0;
    group_live[g][c] = 0;
    group_degraded[g] = 1;
    isolated[c] = 1;
    untested[c] = 1;
    exit_arrived[g][c] = 0;
    if (!exit_success[g]) exit_live_changed(g);
    if (c != group_port[g]) lock_pin[c].change(0, now, now + 4);
    tb_info($sformatf("model: core %0d isolated before taking its EXIT answer", c));
    if (exit_success[g]) exit_dissolve_check(g, now);
    settle(now + 4);
  endfunction

  // A member of a safe group that took its answer in the open window, and whose warm reset then
  // rose: it is held and stays a member
  function void hold_late(int c, longint unsigned now);
    int g;
    g = core_group[c];
    late_hold_until[c] = 0;
    reset_pin[c].set(1);
    if (g < 0) return;
    released[c] = 0;
    released_at[c] = 0;
    exit_released[g][c] = 0;
    exit_dissolve_due[g] = 0;
    lock_pin[c].set(lock_pin[c].value);

    // The group's port keeps its lock in the safe state, unless its owner already left with the
    // answer, which frees the port from the cycle after that release
    if (released[group_port[g]] && exit_released[g][group_port[g]] && group_port[g] != c)
      lock_pin[group_port[g]].change(0, released_at[group_port[g]] + 1,
                                     released_at[group_port[g]] + 1);
    else lock_pin[group_port[g]].set(lock_pin[group_port[g]].value);
    tb_info($sformatf("model: core %0d held after taking its EXIT answer", c));
    settle(now + 4);
  endfunction

  // The open window closed without a hold: the release stands
  function void open_window_closed(int g, longint unsigned now);
    longint unsigned due;
    bit open;
    open = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!group_members[g][c] || late_hold_until[c] == 0) continue;
      if (now <= late_hold_until[c]) return;
      open = 1;
    end
    if (!open) return;
    due = exit_dissolve_due[g];
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!group_members[g][c] || late_hold_until[c] == 0) continue;
      late_hold_until[c] = 0;
      lock_pin[c].set(lock_pin[c].value);
    end
    lock_pin[group_port[g]].set(lock_pin[group_port[g]].value);
    if (due == 0) return;
    exit_dissolve_due[g] = 0;
    exit_dissolve_check(g, due);
  endfunction

  // An outvoted member that took its answer between the judgment and the isolation, and whose
  // warm reset then rose: the isolation won
  function void isolate_late(int c, longint unsigned now);
    late_isolation_until[c] = 0;
    isolated[c] = 1;
    untested[c] = 1;
    tb_info($sformatf("model: core %0d isolated after taking its EXIT answer", c));
    settle(now + 4);
  endfunction

  function void triple_no_majority(int g, longint unsigned seen, longint unsigned latest);
    if (group_state[g] == GROUP_SAFE) return;
    raise(ERR_NO_MAJORITY, group_live[g], seen > 2 ? seen - 2 : 0, latest);
    enter_safe(g, seen, latest + 3, latest - 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Comparator self-test

  // The stamp is the counter value of the cycle before the first error shows on the pins
  function void pin_landed(int p, bit avail, longint unsigned now);
    // A pin that still showed an earlier error lands only for a later one, which is not the
    // recorded error, so its stamp stays unknown
    if (first_valid && !first_stamp_known && first_pins[p] && first_avail == avail &&
        now >= first_low && now <= first_high) begin
      first_stamp_known = 1;
      first_stamp = now - 1 - frame_start;
    end
  endfunction

  function void cst_start(longint unsigned now);
    int first;
    int second;
    core_mask_t tested;
    core_mask_t joined;
    core_mask_t closing;
    bit refuse;
    if (cst_entry >= NUM_ENTRIES) begin
      cst_refused = 1;
      return;
    end
    first = entry_first(cst_entry);
    second = entry_second(cst_entry);
    tested = 0;
    tested[first] = 1;
    tested[second] = 1;
    joined = (join_state != JOIN_IDLE) ? (join_call | join_accepted) : 0;

    // The call drops in the cycle after the barrier decides or times out, and a START in that
    // cycle may still find its core called
    closing = 0;
    if (join_state == JOIN_DRAIN && now <= join_decided_at + 1) closing = join_snapshot;
    if (join_state == JOIN_IDLE && join_idle_since != 0 && now <= join_idle_since + 1)
      closing = join_call_closed;

    if ((join_state == JOIN_DRAIN && (tested & join_snapshot & ~join_accepted) != 0) ||
        (join_group >= 0 && group_reset_seen[join_group] == 0))
      race_seen(RANDOM_RACE_CST_START);

    // An outvoted member has left the member mask, so its entry can be tested
    refuse = cst_busy || cst_pending || cst_unsure || in_member_mask(first) ||
        in_member_mask(second) ||
        (entry_held_until[cst_entry] != 0 && now <= entry_held_until[cst_entry]) ||
        (tested & joined) != 0;
    if (refuse) begin
      cst_refused = 1;
      settle(now, 3);
      tb_info($sformatf("model: comparator self-test start of entry %0d refused", cst_entry));
      return;
    end
    settle(now, 3);
    tb_info($sformatf("model: comparator self-test start of entry %0d", cst_entry));
    if ((tested & closing) != 0) begin
      cst_unsure = 1;
      cst_pending_at = now;
      cst_pending_entry = cst_entry;
      tb_info("model: comparator self-test start meets the end of the join's call");
      race_seen(RANDOM_RACE_CST_START);
      return;
    end

    // A join request still to be decided may open its join before or after this start
    if (request_at.size() != 0) begin
      cst_pending = 1;
      cst_pending_at = now;
      cst_pending_entry = cst_entry;
      return;
    end
    start_cst(cst_entry, now);
  endfunction

  function void start_cst(logic [2:0] entry, longint unsigned now);
    cst_refused = 0;
    cst_busy = 1;
    cst_pass = 0;
    cst_fail = 0;
    cst_known = 1;
    cst_first = entry_first(entry);
    cst_second = entry_second(entry);
    cst_start_at = now;
    cst_busy_seen = 0;
    cst_end_seen = 0;
  endfunction

  // A CST_STATUS read tells whether a start that met the end of a call was taken
  function void cst_read(logic [31:0] data, longint unsigned now);
    if (cst_unsure) begin
      cst_unsure = 0;
      if (data[3]) cst_refused = 1;
      else start_cst(cst_pending_entry, cst_pending_at);
      tb_info($sformatf("model: comparator self-test start %s", data[3] ? "refused" : "taken"));
    end
    if (cst_busy && data[0] && now > cst_busy_seen) cst_busy_seen = now;
    if (cst_busy && !data[0] && cst_end_seen == 0) cst_end_seen = now;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Platform events

  function void platform_reset(int c, logic level, longint unsigned now);
    int g;
    tb_info($sformatf("model: warm reset request of core %0d seen %b", c, level));
    g = core_group[c];
    if (level && member[c] && g >= 0 && join_group == g && group_state[g] == GROUP_RESET &&
        !group_rewarm[g] && !reset_step_begun(g))
      unform_group(g, c, now);
    g = core_group[c];
    if (level) begin
      if (member[c] && g >= 0 && !released[c]) begin
        // A request seen from the answer's decision cycle on waits for the owner's release
        if (group_port[g] == c && group_state[g] inside {GROUP_LOCKED, GROUP_EXIT} &&
            !exit_success[g] && !sb.exit_answer_presented(g)) begin
          if (!group_live[g][c]) race_seen(RANDOM_RACE_ISOLATED_OWNER);
          group_state[g] = GROUP_QUIESCE;
          group_quiesce_wait[g] = 1;
          group_rewarm[g] = 1;
          group_owner_vector[g] = 1;
          for (int m = 0; m < NUM_CORES; m++) begin
            if (group_members[g][m] && group_live[g][m]) begin
              reset_pin[m].change(1, now, now + 4);
              in_group_reset[m] = 1;
            end
          end
          exit_arrived[g] = 0;
          exit_deciding[g] = 0;
          timer_start[g] = now;
          timer_kind[g] = TIMER_QUIESCE;
          timer_running[g] = 1;
          settle(now + 6);
        end
        return;
      end
      platform_held[c] = 1;
      held_since[c] = now;

      // A REQUEST write of this core still waiting for its answer. One whose data arrived in the
      // last two cycles may not have reached the sequencer before the flush.
      begin
        bit requesting;
        requesting = 0;
        foreach (sb.core_writes[c][i]) if (sb.core_writes[c][i].tag == TAG_REQUEST) requesting = 1;
        foreach (sb.local_b[c][i]) if (sb.local_b[c][i].tag == TAG_REQUEST) requesting = 1;
        if (requesting) race_seen(RANDOM_RACE_WARM_REQUEST);
        foreach (request_at[i])
          if (request_source[i] == SRC_REQUEST && request_port[i] == c && request_at[i] + 2 >= now &&
              !request_drop[i]) begin
            request_drop[i] = 1;
            cases_open = 0;
          end
      end
      if (join_accepted[c] && join_state == JOIN_DRAIN) begin
        abandon_join(c, now);
      end else if (join_state == JOIN_BARRIER && join_arrived[c]) begin
        join_arrived[c] = 0;
      end
      if (!isolated[c]) warm_reset_pin(c, 1, now + 1);
      settle(now, 4);
    end else begin
      if (platform_held[c]) begin
        platform_held[c] = 0;
        held_until[c] = now;
        if (!isolated[c]) begin
          longint unsigned release_at;
          release_at = frame_start + FRAME_RESET_CYCLES;
          if (now + 1 > release_at) warm_reset_pin(c, 0, now + 1);
          else reset_pin[c].change(0, release_at, release_at + 2);
        end
        settle(now, 4);
      end
    end
  endfunction

  // A free core's warm reset follows its request one cycle later. A change still to come is
  // called off by the opposite one, and one due by then lands first, as for a pulse of a
  // single cycle.
  function void warm_reset_pin(int c, logic level, longint unsigned when);
    if (reset_pin[c].pending && reset_pin[c].earliest > when) reset_pin[c].change(level, when, when);
    else reset_pin[c].change_next(level, when, when);
  endfunction

  // The model forms a group when the drain completes, but the frame takes it as formed only
  // from the first cycle of the reset step, in which the members' warm reset rises
  function bit reset_step_begun(int g);
    if (group_reset_seen[g] != 0) return 1;
    for (int m = 0; m < NUM_CORES; m++) if (group_members[g][m] && sb.obs.core_reset[m] === 1'b1) return 1;
    return 0;
  endfunction

  // A warm reset request of an accepted core before the reset step abandons the join
  function void unform_group(int g, int c, longint unsigned now);
    core_mask_t accepted;
    accepted = group_members[g];
    for (int m = 0; m < NUM_CORES; m++) begin
      if (!accepted[m]) continue;
      member[m] = 0;
      core_group[m] = -1;
      reset_pin[m].change(0, now, now);
      lock_pin[m].change(0, now, now);
      sb.hold_from[m] = '1;
      if (m != c) sb.push_local_r(m, join_id[m], {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
    end
    clear_group(g);
    join_group = -1;
    raise(ERR_JOIN_ABANDON, accepted, now, now + 4);
    tb_info($sformatf("model: join of %b abandoned before its reset step", accepted));
  endfunction

  function void abandon_join(int c, longint unsigned now);
    for (int m = 0; m < NUM_CORES; m++)
      if (join_accepted[m] && m != c)
        sb.push_local_r(m, join_id[m], {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
    raise(ERR_JOIN_ABANDON, join_accepted, now, now + 4);
    join_state = JOIN_IDLE;
    join_idle_since = now;
    join_call_closed = 0;
    join_accepted = 0;
    join_arrived = 0;
    join_snapshot = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Every cycle

  function void tick(longint unsigned now);
    if (cases_open) watch_call(now);
    process_requests(now);
    while (request_at.size() == 0 && late_join_core.size() != 0) begin
      late_join_read(late_join_core[0], late_join_id[0], late_join_at[0], late_join_serial[0]);
      void'(late_join_serial.pop_front());
      void'(late_join_core.pop_front());
      void'(late_join_id.pop_front());
      void'(late_join_at.pop_front());
    end

    // Join
    // Decided in the arrival cycle, in which a warm reset request can still withdraw a read
    if (join_state == JOIN_BARRIER) decide_join(now);
    arrivals_now = 0;
    // A limit lowered below the time a state has already lasted ends it at once
    if (join_state == JOIN_BARRIER && now >= join_open_at + timer_limit[TIMER_BARRIER]) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (join_arrived[c])
          sb.push_local_r(c, join_id[c], {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
        if (join_call[c]) call_pin[c].change(0, now - 1, now + 3);
      end
      raise(ERR_TIMER_BARRIER, join_call, now - 1, now + 4);

      // A request already queued may call again before the model decides it
      if (request_at.size() != 0) for (int c = 0; c < NUM_CORES; c++) call_pin[c].free();
      join_state = JOIN_IDLE;
      join_idle_since = now;
      join_call_closed = join_call;
      join_call = 0;
      join_arrived = 0;
      join_snapshot = 0;
    end
    if (join_state == JOIN_DRAIN) begin
      bit idle;
      idle = 1;
      for (int c = 0; c < NUM_CORES; c++) if (join_accepted[c] && !sb.port_idle(c, 1)) idle = 0;
      if (idle) begin
        longint unsigned done;
        done = join_last_arrival + 1;
        for (int c = 0; c < NUM_CORES; c++)
          if (join_accepted[c] && sb.last_response[c] + 1 > done) done = sb.last_response[c] + 1;
        sb.note_drain(done, join_last_arrival);
        form_group(done);
      end else if (now >= join_drain_at + timer_limit[TIMER_DRAIN]) begin
        for (int c = 0; c < NUM_CORES; c++)
          if (join_accepted[c])
            sb.push_local_r(c, join_id[c], {2{WIN_CODE_REJECT}}, AXI_RESP_OKAY, 1, TAG_JOIN);
        raise(ERR_TIMER_DRAIN, join_accepted, now - 1, now + 4);
        join_state = JOIN_IDLE;
        join_idle_since = now;
        join_call_closed = 0;
        join_accepted = 0;
        join_arrived = 0;
        join_snapshot = 0;
      end
    end

    // Groups
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_state[g] == GROUP_NONE) continue;
      open_window_closed(g, now);
      if (group_state[g] == GROUP_NONE) continue;
      if (exit_deciding[g]) begin
        if (sb.group_outstanding(g) == 0) exit_idle_seen[g] = 1;
        else exit_busy_seen[g] = 1;
      end
      if (!sb.exit_answer_free(g)) exit_free_since[g] = 0;
      else if (exit_free_since[g] == 0) exit_free_since[g] = now;
      if (group_state[g] == GROUP_QUIESCE && group_quiesce_wait[g] &&
          !platform_held_raw(group_port[g]) && sb.port_idle(group_port[g])) begin
        group_quiesce_wait[g] = 0;
        group_state[g] = GROUP_RESET;
        group_reset_at[g] = now;
        timer_start[g] = now;
        timer_kind[g] = TIMER_RESET;
        // Slot k leaves reset RESET_CYCLES + k cycles into the step, and the first live slot
        // is not slot 0 when the owner was isolated
        begin
          int first;
          first = first_live(g);
          if (first >= 0)
            reset_pin[first].change(0, now + RESET_CYCLES + core_slot[first],
                                    now + RESET_CYCLES + core_slot[first] + 4);
        end
        settle(now + RESET_CYCLES + 8);
      end
      if (timer_running[g] && now >= timer_start[g] + timer_limit[timer_kind[g]]) begin
        // Once every live member has arrived, only a read ahead of the EXIT answer or a core
        // that does not take it may let the timer expire. A free run of EXIT_ANSWER_WAIT cycles
        // before the expiry means no code was chosen.
        if (timer_kind[g] == TIMER_EXIT && exit_free_since[g] != 0 &&
            now >= exit_free_since[g] + EXIT_ANSWER_WAIT)
          tb_error($sformatf({"exit timer of group %0d expired in %0d with no EXIT answer, though ",
                              "every live member had arrived and its EXIT read waited at port %0d ",
                              "with nothing outstanding since %0d"}, g, now, group_port[g],
                             exit_free_since[g]));
        raise(err_src_e'(int'(ERR_TIMER_BARRIER) + timer_kind[g]), group_live[g], now - 1,
              now + 4);
        enter_safe(g, now, now + 7);
      end
    end

    // Heartbeat
    if (heartbeat != 0 && now == heartbeat_start + heartbeat) begin
      raise(ERR_HEARTBEAT, '1, now - 1, now + 6);
      heartbeat_start = now;
    end
  endfunction

  function bit platform_held_raw(int c);
    return platform_request[c];
  endfunction

  // The self-test finished as read from CST_STATUS, and only a pass is good
  function void cst_finished(bit pass, bit fail, longint unsigned now);
    if (!cst_busy) return;
    cst_busy = 0;
    cst_pass = 1;
    cst_fail = 0;
    if (!pass || fail) tb_error("comparator self-test did not pass");
    settle(now, 2);
  endfunction

  // SELFTEST window write of core c
  function void selftest_write(int c, logic [63:0] signature, longint unsigned now);
    if (!untested[c]) return;
    if (signature == selftest_expect) begin
      untested[c] = 0;
      selftest_pass[c] = 1;
      selftest_fail[c] = 0;
    end else begin
      selftest_pass[c] = 0;
      selftest_fail[c] = 1;
      raise(ERR_SELFTEST, core_mask_t'(1 << c), now, now + 6);
    end
    settle(now, 4);
  endfunction

  function logic [63:0] status_word(int c);
    win_status_t status;
    int g;
    status = '0;
    status.core = core_idx_t'(c);
    g = core_group[c];
    if (member[c] && g >= 0 && !released[c]) begin
      status.size = 2'(group_size[g]);
      status.group_id = (g > 0);
      status.slot = 2'(core_slot[c]);
      status.locked = 1;
    end
    status.isolated = untested[c] && !isolated[c];
    status.call = join_call[c];
    return status;
  endfunction

endclass
