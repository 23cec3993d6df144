// Scoreboard: follows every pin of pdl_rollback each cycle, feeds the reference model and checks
// the unit's answers, the manager port, the pins and the registers against it

typedef struct packed {
  logic rst_ni;
  axi_req_t group_req;
  axi_rsp_t group_rsp;
  axi_req_t port_req;
  axi_rsp_t port_rsp;
  logic [1:0] lock;
  logic [1:0] phase;
  logic [1:0] event_pair;
  logic [1:0] arm;
  logic [1:0] empty;
  logic [1:0] integrity;
  logic [1:0] unit_phase;
  axi_addr_t vector;
  logic irq;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
} rb_obs_t;

// The model's view of one cycle, for checks that allow a few cycles of latency
typedef struct packed {
  rb_epoch_state_e state;
  logic armed;
  logic empty;
  logic pass_recent;
  logic [1:0] arm_pin;
  logic [1:0] empty_pin;
  logic [RB_COUNT_W-1:0] count;
  logic overflow_seen;
  logic irrevocable_seen;
  rb_err_vec_t err_status;
  logic [RB_NUM_IRQ-1:0] irq_status;
  logic [RB_NUM_IRQ-1:0] irq_enable;
  logic [31:0] commits;
  logic [31:0] rollbacks;
  logic [31:0] overflows;
  logic bus_err_valid;
  logic err_first_valid;
  logic [3:0] err_first_src;
  logic [1:0] unit_phase;
} rb_snap_t;

// Epoch events for the coverage of the specification's table
localparam int RB_EV_LOCK = 0;
localparam int RB_EV_UNLOCK = 1;
localparam int RB_EV_ERROR = 2;
localparam int RB_EV_COMMIT = 3;
localparam int RB_EV_IRREVOCABLE = 4;
localparam int RB_EV_OVERFLOW = 5;
localparam int RB_EV_BUS_ERROR = 6;
localparam int RB_EV_QUIET = 7;
localparam int RB_EV_OWN_ERROR = 8;
localparam int RB_EV_REQUEST = 9;
localparam int RB_EV_DRAIN_ECC = 10;

// Review rows seen in a run
localparam int RB_ROW_1_CLEAN_MERGE = 1;
localparam int RB_ROW_2_IRREVOCABLE_FIRST = 2;
localparam int RB_ROW_2_DEVICE_READ_FIRST = 3;
localparam int RB_ROW_2_STATUS_BEHIND_READ = 4;
localparam int RB_ROW_3_EMPTY_AFTER_COMMIT = 5;
localparam int RB_ROW_5_LATENCY = 6;

class rb_deferred_beat;
  rb_request request;
  axi_w_t beat;
  axi_addr_t addr;
  longint unsigned when;
endclass

class rb_status_check;
  longint unsigned at;
  rb_status_t word;
  string what;
endclass

class rb_scoreboard;
  rb_model model;
  rb_targets targets;
  rb_obs_t prev;
  bit have_prev;
  bit in_reset;
  longint unsigned release_cycle;
  rb_snap_t snaps[128];
  int unsigned serial;
  bit measure;

  // Group requests not yet answered, in handshake order
  rb_request open_requests[$];
  rb_request locked_w[$];
  rb_request free_w[$];
  axi_w_t free_orphans[$];
  rb_port_access port_reads[$];
  rb_port_access port_writes[$];

  // Pins
  bit event_at[longint unsigned];
  longint unsigned last_armed_pin;
  longint unsigned last_event;
  logic [1:0] lock_pins_at_release;
  bit lock_pins_locked;
  bit lock_registered;
  bit lock_at_release;
  longint unsigned state_since;
  rb_epoch_state_e last_state;

  // Presentation tracking of channels
  longint unsigned group_aw_since;
  longint unsigned group_w_since;
  longint unsigned group_ar_since;
  longint unsigned group_b_since;
  longint unsigned port_r_last;
  longint unsigned group_r_last;
  rb_request last_r_request;

  rb_status_check status_checks[$];
  longint unsigned last_write;
  int unsigned w_stall_run;

  // Figures for the log and the coverage
  int unsigned transfers;
  int unsigned merged_beats;
  int unsigned local_answers;
  int unsigned register_reads;
  int unsigned drain_writes;
  int unsigned image_checks;
  int unsigned row_hits[int];
  // Review rows seen since the cover module last sampled them, tests' own included
  int rows_seen[$];

  bit trace;

  function void note(string message);
    if (trace) $display("TRACE %0d: %s", cycle, message);
  endfunction

  function new(rb_targets targets);
    this.targets = targets;
    trace = $test$plusargs("TRACE");
    model = new();
    in_reset = 1;
    last_armed_pin = 0;
    last_event = NEVER;
  endfunction

  function void row(int which);
    if (!row_hits.exists(which)) row_hits[which] = 0;
    row_hits[which]++;
    rows_seen.push_back(which);
  endfunction

  function rb_snap_t snap(longint unsigned when);
    return snaps[when % 128];
  endfunction

  function bit event_between(longint unsigned first, longint unsigned last);
    for (longint unsigned c = first; c <= last; c++) if (event_at.exists(c)) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset

  function void check_reset_outputs(rb_obs_t o);
    if (o.group_rsp.aw_ready || o.group_rsp.w_ready || o.group_rsp.ar_ready ||
        o.group_rsp.r_valid || o.group_rsp.b_valid)
      tb_error("a ready or valid toward the group is high during reset");
    if (o.port_req.aw_valid || o.port_req.w_valid || o.port_req.ar_valid || o.port_req.r_ready ||
        o.port_req.b_ready)
      tb_error("a valid or ready toward the interconnect is high during reset");
    if (o.arm !== 2'b01) tb_error($sformatf("arm pair %b during reset, expected 01", o.arm));
    if (o.empty !== 2'b10) tb_error($sformatf("empty pair %b during reset, expected 10", o.empty));
    if (o.integrity !== 2'b01)
      tb_error($sformatf("integrity pair %b during reset, expected 01", o.integrity));
    if (o.unit_phase !== 2'b01)
      tb_error($sformatf("phase pair %b during reset, expected 01", o.unit_phase));
    if (o.irq !== 1'b0) tb_error("interrupt high during reset");
  endfunction

  function void enter_reset();
    logic [7:0] keep_view[longint unsigned];
    keep_view = model.view;
    model.reset();
    model.view = keep_view;
    foreach (open_requests[i])
      if (open_requests[i].fate == FATE_BUFFER)
        foreach (open_requests[i].beats[k]) begin
          axi_addr_t addr;
          addr = beat_address(open_requests[i].ax, k);
          for (int b = 0; b < AXI_STRB_W; b++)
            if (open_requests[i].beats[k].strb[b]) model.discarded_byte[line_of(addr) * 16 + b] = 1;
        end
    open_requests.delete();
    ar_unsorted.delete();
    aw_unsorted.delete();
    retire_pass.delete();
    retire_end.delete();
    retire_ready = NEVER;
    late_discard_due = NEVER;
    overflow_commit = null;
    w_unrouted.delete();
    deferred.delete();
    locked_w.delete();
    free_w.delete();
    free_orphans.delete();
    port_reads.delete();
    port_writes.delete();
    status_checks.delete();
    last_armed_pin = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checker pins

  function void decode_pins(rb_obs_t o);
    bit phase_ok;
    // The frame's phase pair is 01 in reset and in the first cycle after it, so alternation
    // counts from the third cycle after release
    phase_ok = (o.phase == 2'b01 || o.phase == 2'b10) &&
        !(cycle >= release_cycle + 2 && o.phase == prev.phase);
    if (!phase_ok) begin
      model.own_error(RB_ERR_PHASE);
      event_at[cycle] = 1;
    end
    if (o.event_pair == 2'b00 || o.event_pair == 2'b11) begin
      model.own_error(RB_ERR_EVENT_CODE);
      event_at[cycle] = 1;
    end else if (phase_ok && o.event_pair == ~o.phase) event_at[cycle] = 1;
    if (o.lock == 2'b00 || o.lock == 2'b11) model.own_error(RB_ERR_LOCK_CODE);
    else if (phase_ok) lock_pins_locked = o.lock == ~o.phase;
    if (event_at.exists(cycle)) last_event = cycle;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI stability on both sides

  function void check_stability(rb_obs_t o);
    if (!have_prev || !prev.rst_ni) return;
    if (prev.group_rsp.r_valid && !prev.group_req.r_ready &&
        (!o.group_rsp.r_valid || o.group_rsp.r != prev.group_rsp.r))
      tb_error("R toward the group withdrawn or changed before RREADY");
    if (prev.group_rsp.b_valid && !prev.group_req.b_ready &&
        (!o.group_rsp.b_valid || o.group_rsp.b != prev.group_rsp.b))
      tb_error("B toward the group withdrawn or changed before BREADY");
    if (prev.port_req.aw_valid && !prev.port_rsp.aw_ready &&
        (!o.port_req.aw_valid || o.port_req.aw != prev.port_req.aw))
      tb_error("AW at the manager port withdrawn or changed before AWREADY");
    if (prev.port_req.w_valid && !prev.port_rsp.w_ready &&
        (!o.port_req.w_valid || o.port_req.w != prev.port_req.w))
      tb_error("W at the manager port withdrawn or changed before WREADY");
    if (prev.port_req.ar_valid && !prev.port_rsp.ar_ready &&
        (!o.port_req.ar_valid || o.port_req.ar != prev.port_req.ar))
      tb_error("AR at the manager port withdrawn or changed before ARREADY");
  endfunction

  function bit new_port_aw(rb_obs_t o);
    return o.port_req.aw_valid && !(have_prev && prev.port_req.aw_valid && !prev.port_rsp.aw_ready);
  endfunction

  function bit new_port_w(rb_obs_t o);
    return o.port_req.w_valid && !(have_prev && prev.port_req.w_valid && !prev.port_rsp.w_ready);
  endfunction

  function bit new_port_ar(rb_obs_t o);
    return o.port_req.ar_valid && !(have_prev && prev.port_req.ar_valid && !prev.port_rsp.ar_ready);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Free path

  function bit free_path();
    return model.path == PATH_FREE || model.path == PATH_SWITCH || model.path == PATH_RETURN;
  endfunction

  function int unsigned free_outstanding();
    int unsigned total;
    total = free_orphans.size();
    foreach (open_requests[i]) if (open_requests[i].fate == FATE_FREE) total++;
    return total;
  endfunction

  // A locked-path handshake on a free path, or a pass-through on the locked path
  function bit take_path(bit coincident, string what, longint unsigned valid_since,
                         bit follows_taken = 0);
    case (model.path)
      PATH_INIT: begin
        tb_error($sformatf("%s taken in the first cycle after reset", what));
        return coincident;
      end
      PATH_FREE: begin
        if (!coincident) tb_error($sformatf("%s on a free port was not passed through", what));
        targets.record($sformatf("free_added_%s", what), coincident ? 0 : 1);
        return 1;
      end
      PATH_SWITCH: begin
        if (coincident) begin
          if (valid_since > model.path_since && !follows_taken)
            tb_error($sformatf("%s presented after the lock was decoded was passed through", what));
          return 1;
        end
        if (free_outstanding() != 0)
          tb_error($sformatf("%s taken on the locked path while the pass-through is busy", what));
        switch_locked();
        return 0;
      end
      PATH_RETURN: begin
        if (!coincident) tb_error($sformatf("%s taken on the locked path after the unlock", what));
        model.path = PATH_FREE;
        model.path_since = cycle;
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  function void switch_locked();
    model.cover_epoch(RB_EV_LOCK);
    model.path = PATH_LOCKED;
    model.path_since = cycle;
    model.state = RB_EPOCH_FIXED;
  endfunction

  // Transactions outstanding on the pass-through at the start of this cycle and the last
  localparam int unsigned FREE_COUNT_FULL = 255;
  int unsigned free_writes_open;
  int unsigned free_reads_open;
  int unsigned free_writes_open_last;
  int unsigned free_reads_open_last;

  function void count_free_open();
    free_writes_open_last = free_writes_open;
    free_reads_open_last = free_reads_open;
    free_writes_open = 0;
    free_reads_open = 0;
    foreach (open_requests[i])
      if (open_requests[i].fate == FATE_FREE) begin
        if (open_requests[i].write) free_writes_open++;
        else free_reads_open++;
      end
  endfunction

  // A channel whose count is full is held: its valid toward the interconnect and its ready
  // toward the group are low. The hold is taken from registered counts, so it may last one
  // cycle after a transaction ends.
  function void check_pass_through(rb_obs_t o);
    axi_req_t port_req;
    axi_req_t group_req;
    axi_rsp_t port_rsp;
    axi_rsp_t group_rsp;
    if (!free_path()) return;
    if (free_writes_open >= FREE_COUNT_FULL && o.group_req.aw_valid && o.group_rsp.aw_ready)
      tb_error($sformatf("free port: AW passed with %0d writes outstanding", free_writes_open));
    if (free_reads_open >= FREE_COUNT_FULL && o.group_req.ar_valid && o.group_rsp.ar_ready)
      tb_error($sformatf("free port: AR passed with %0d reads outstanding", free_reads_open));
    // Responses pass until the locked path is selected
    if (model.path == PATH_SWITCH && free_outstanding() != 0 &&
        (o.group_rsp.b_valid != o.port_rsp.b_valid || o.group_req.b_ready != o.port_req.b_ready ||
         o.group_rsp.r_valid != o.port_rsp.r_valid || o.group_req.r_ready != o.port_req.r_ready ||
         (o.port_rsp.b_valid && o.group_rsp.b != o.port_rsp.b) ||
         (o.port_rsp.r_valid && o.group_rsp.r != o.port_rsp.r)))
      tb_error($sformatf("free port: responses not passed with %0d transactions outstanding before the switch",
                         free_outstanding()));
    if (model.path != PATH_FREE || cycle < model.path_since + 2 || lock_pins_locked) return;
    port_req = o.port_req;
    group_req = o.group_req;
    port_rsp = o.port_rsp;
    group_rsp = o.group_rsp;
    if (free_writes_open >= FREE_COUNT_FULL || free_writes_open_last >= FREE_COUNT_FULL) begin
      if (!port_req.aw_valid && !group_rsp.aw_ready) begin
        group_req.aw_valid = 0;
        port_rsp.aw_ready = 0;
      end
      if (!port_req.w_valid && !group_rsp.w_ready) begin
        group_req.w_valid = 0;
        group_req.w = port_req.w;
        port_rsp.w_ready = 0;
      end
    end
    if ((free_reads_open >= FREE_COUNT_FULL || free_reads_open_last >= FREE_COUNT_FULL) &&
        !port_req.ar_valid && !group_rsp.ar_ready) begin
      group_req.ar_valid = 0;
      port_rsp.ar_ready = 0;
    end
    if (port_req != group_req)
      tb_error($sformatf("free port: requests differ at the manager port (%h, group %h)", o.port_req,
                         o.group_req));
    if (group_rsp != port_rsp)
      tb_error("free port: responses toward the group differ from the interconnect's");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Group requests

  function rb_request new_request(bit write, axi_ax_t ax, longint unsigned valid_since);
    rb_request request;
    request = new();
    request.serial = serial++;
    request.write = write;
    request.ax = ax;
    request.taken = cycle;
    request.complete = cycle;
    request.valid_since = valid_since;
    request.check_data = 1;
    request.discards_at_issue = model.discards;
    request.sorted_in = model.state;
    transfers++;
    return request;
  endfunction

  // The front decodes the window hit, AxCACHE[1] and AxLOCK into its input register, so a
  // window or irrevocable access holds its kind from the handshake
  function bit decode_holds(rb_request request);
    return model.window_hit(request.ax.addr, request.taken) || !request.ax.cache[1] ||
        request.ax.lock;
  endfunction

  function bit holding(rb_request request);
    if (request.answered || request.fate == FATE_FREE) return 0;
    if (!request.sorted) return request.holds_kind;
    return request.fate inside {FATE_WINDOW, FATE_IRREVOCABLE};
  endfunction

  // Sorting on the locked path, in the cycle after the handshake at the earliest, from the
  // state of that cycle
  function void sort(rb_request request);
    bit near_event;
    request.sorted = 1;
    request.sort_cycle = cycle;
    request.sorted_in = model.state;
    near_event = event_between(cycle > 6 ? cycle - 6 : 0, cycle);
    // A request taken while the unit sinks stays sunk when it is sorted after the discard
    if (model.state == RB_EPOCH_DISCARD || unlock_sink || request.taken_sunk) begin
      request.fate = FATE_SINK;
      request.local_allowed = 1;
      if (!model.window_hit(request.ax.addr, request.taken) && !(request.ax.cache[1] && !request.ax.lock))
        model.cover_epoch(RB_EV_IRREVOCABLE);
      if (request.write && model.window_hit(request.ax.addr, request.taken) &&
          model.window_op(1, request.ax) == RB_WIN_COMMIT)
        model.cover_epoch(RB_EV_COMMIT);
      model.cover_epoch(RB_EV_REQUEST);
      // A COMMIT taken before the discard and sorted in it may be answered as waiting
      if (request.write && request.holds_kind && request.taken <= model.discard_entered &&
          model.window_hit(request.ax.addr, request.taken) &&
          model.window_op(1, request.ax) == RB_WIN_COMMIT)
        request.resp_any = 1;
      model.quiet = 0;
      return;
    end
    if (model.window_hit(request.ax.addr, request.taken)) begin
      request.fate = FATE_WINDOW;
      request.op = model.window_op(request.write, request.ax);
      request.local_allowed = 1;
    end else if (request.ax.cache[1] && !request.ax.lock) begin
      request.fate = request.write ? FATE_BUFFER : FATE_PASS;
      request.pass_allowed = !request.write;
    end else begin
      request.fate = FATE_IRREVOCABLE;
      request.pass_allowed = 1;
      irrevocable(request);
    end
    // An event in the last cycles may have put the unit in DISCARD first
    if (near_event) begin
      request.local_allowed = 1;
      request.sink_allowed = 1;
    end
    model.cover_epoch(RB_EV_REQUEST);
  endfunction

  function void irrevocable(rb_request request);
    model.cover_epoch(RB_EV_IRREVOCABLE);
    model.irrevocable_held++;
    model.irrevocable_seen = 1;
    case (model.state)
      RB_EPOCH_REVOCABLE: force_drain();
      RB_EPOCH_FIXED:
        if (model.dirty() || unstored_beats() || (request.write && older_writes_owe(request)))
          force_drain();
      RB_EPOCH_COMMIT: model.irrevocable_after_commit = 1;
      default: ;
    endcase
  endfunction

  // An irrevocable write is released only once every older write's beats are stored and
  // drained, so a later write of the same ID never lands under an older one's bytes
  function rb_request older_write_owing(rb_request request);
    foreach (open_requests[i])
      if (open_requests[i].write && open_requests[i].serial < request.serial &&
          open_requests[i].fate == FATE_BUFFER &&
          (!open_requests[i].all_beats() ||
           open_requests[i].strobed_stored < open_requests[i].strobed_taken))
        return open_requests[i];
    return null;
  endfunction

  function bit older_writes_owe(rb_request request);
    return older_write_owing(request) != null;
  endfunction

  function string release_blocker(rb_request request);
    rb_request older;
    older = older_write_owing(request);
    if (older != null)
      return $sformatf("%s has %0d of %0d beats taken, %0d of %0d strobed beats stored",
                       older.describe(), older.beats_taken, older.ax.len + 1, older.strobed_stored,
                       older.strobed_taken);
    return $sformatf("%0d dirty lines, %0d beats waiting", model.dirty_lines(), deferred.size());
  endfunction

  function bit release_blocked(rb_request request);
    return older_writes_owe(request) || model.dirty() || deferred.size() != 0 || model.overflow_waiting;
  endfunction

  // The irrevocable write sorted and not yet presented, if any
  function rb_request held_irrevocable_write();
    foreach (open_requests[i])
      if (open_requests[i].write && open_requests[i].fate == FATE_IRREVOCABLE &&
          open_requests[i].port == null && !open_requests[i].answered)
        return open_requests[i];
    return null;
  endfunction

  longint unsigned force_entered = NEVER;
  longint unsigned force_by_read = NEVER;
  longint unsigned force_start = NEVER;

  longint unsigned unlock_start = NEVER;

  // No W beat is taken while a pass runs, so a beat taken after the start the model assumed
  // shows that the pass had not started
  function void note_unlock_start();
    if (model.state != RB_EPOCH_UNLOCK || !model.pass_active ||
        (unlock_start != NEVER && last_write >= unlock_start))
      unlock_start = NEVER;
    else if (unlock_start == NEVER && cycle >= last_armed_pin + 1 + RB_ARM_SETTLE_CYCLES &&
             cycle >= last_write + model.confirm_cycles + 1 && !irrevocable_beats_owed())
      unlock_start = cycle;
  endfunction

  // A released irrevocable write must have shown all its beats at the manager port first
  function bit irrevocable_beats_owed();
    foreach (port_writes[i])
      if (!port_writes[i].drain && !port_writes[i].free_path &&
          port_writes[i].w_presented <= port_writes[i].ax.len)
        return 1;
    return 0;
  endfunction

  // A W beat taken after the start the model assumed, which only a write owed before a held
  // irrevocable write's release may be, shows that the pass had not started
  function void note_force_start();
    if (model.state != RB_EPOCH_FORCE || (force_start != NEVER && last_write >= force_start))
      force_start = NEVER;
    else if (force_start == NEVER && cycle >= last_armed_pin + 1 + RB_ARM_SETTLE_CYCLES &&
             cycle >= last_write + model.confirm_cycles + 1 && cycle > force_entered + 1 &&
             (deferred.size() == 0 || model.overflow_waiting) && !irrevocable_beats_owed())
      force_start = cycle;
  endfunction
  bit force_after_commit;
  bit commit_after_force;
  longint unsigned late_discard_due = NEVER;
  longint unsigned commit_finish_cycle;

  function void force_drain(int unsigned hold_delay = 1);
    model.prior = model.state;
    model.state = RB_EPOCH_FORCE;
    force_entered = cycle;
    hold_writes(cycle + hold_delay);
    start_pass(RB_DRAIN_FORCE);
  endfunction

  function void start_pass(rb_drain_kind_e kind);
    model.pass_active = 1;
    model.pass_kind = kind;
    model.pass_allowed_cycle = cycle;
    model.pass_first_beat = NEVER;
    model.pass_bus_error = 0;
    model.pass_bytes.delete();
  endfunction

  // Requests and W beats taken on the locked path and not yet sorted or routed
  rb_request ar_unsorted[$];
  rb_request aw_unsorted[$];
  rb_request w_unrouted[$];

  // Two entries per channel in the front's input register
  localparam int unsigned INPUT_DEPTH = 2;

  // No AW and no W beat is taken from the cycle COMMIT or FORCE is entered until it ends,
  // except the beats of an irrevocable write whose AW the manager port shows. The model
  // enters both a cycle before the unit, and an overflow two cycles later again.
  longint unsigned writes_held_from = NEVER;

  function void hold_writes(longint unsigned from);
    writes_held_from = from;
  endfunction

  // An irrevocable write whose AW the manager port shows must complete its burst, so the
  // group's W beats up to its last one are taken
  function bit irrevocable_burst_open();
    foreach (open_requests[i])
      if (open_requests[i].write && open_requests[i].fate == FATE_IRREVOCABLE &&
          open_requests[i].port != null && !open_requests[i].all_beats())
        return 1;
    return 0;
  endfunction

  // An irrevocable write waits from its sort, and the model sorts after the cycle's W
  // handshake, so an irrevocable AW due for its sort in this cycle waits as well
  function rb_request waiting_irrevocable_write();
    rb_request held;
    held = held_irrevocable_write();
    if (held != null) return held;
    if (aw_unsorted.size() != 0 && aw_unsorted[0].taken < cycle && !aw_unsorted[0].taken_sunk &&
        !unlock_sink && !model.window_hit(aw_unsorted[0].ax.addr, aw_unsorted[0].taken) &&
        (!aw_unsorted[0].ax.cache[1] || aw_unsorted[0].ax.lock))
      return aw_unsorted[0];
    return null;
  endfunction

  // A beat of a buffered write older than a waiting irrevocable write, taken in FORCE before
  // the drain presents a line: the write must be stored before the release
  function bit owed_before_release(rb_request request);
    rb_request held;
    held = waiting_irrevocable_write();
    return model.state == RB_EPOCH_FORCE && held != null && request.serial < held.serial &&
        model.pass_first_beat == NEVER;
  endfunction

  function bit writes_held();
    return cycle >= writes_held_from && model.state inside {RB_EPOCH_COMMIT, RB_EPOCH_FORCE};
  endfunction

  // A passed read is presented at the manager port from the input register from the cycle of
  // its sort and leaves it at its handshake there, so the next read is sorted in the cycle
  // after. Reads are sorted before the cycle's handshakes.
  function void sort_reads();
    if (ar_unsorted.size() != 0 && ar_unsorted[0].sorted) begin
      if (ar_unsorted[0].fate != FATE_PASS || (ar_unsorted[0].port != null && ar_unsorted[0].port.is_taken) ||
          ar_unsorted[0].answered)
        void'(ar_unsorted.pop_front());
    end
    if (ar_unsorted.size() != 0 && !ar_unsorted[0].sorted && ar_unsorted[0].taken < cycle) begin
      sort(ar_unsorted[0]);
      if (force_entered == cycle) force_by_read = cycle;
      if (ar_unsorted[0].fate != FATE_PASS) void'(ar_unsorted.pop_front());
    end
  endfunction

  // A W beat of a buffered write taken and not yet stored keeps the buffer from being empty
  function bit unstored_beats();
    foreach (open_requests[i])
      if (open_requests[i].write && open_requests[i].fate == FATE_BUFFER &&
          open_requests[i].strobed_stored < open_requests[i].strobed_taken)
        return 1;
    foreach (aw_unsorted[i])
      if (aw_unsorted[i].strobed_taken != 0 && !aw_unsorted[i].holds_kind) return 1;
    // The front sees the sink in the cycle after the model applies it, so a beat taken in that
    // cycle waits in the W input register as buffered and is dropped at its sort
    foreach (open_requests[i]) begin
      rb_request request;
      request = open_requests[i];
      if (request.write && request.fate == FATE_SINK && request.sunk_cycle == cycle &&
          request.beats_taken != 0 && request.beat_cycles[$] == cycle && request.beats[$].strb != '0)
        return 1;
    end
    return 0;
  endfunction

  function void sort_and_route();
    while (aw_unsorted.size() != 0 && aw_unsorted[0].taken < cycle)
      sort(aw_unsorted.pop_front());
    while (w_unrouted.size() != 0 && w_unrouted[0].sorted &&
           w_unrouted[0].beat_cycles[w_unrouted[0].beats_routed] < cycle)
      route_beat(w_unrouted.pop_front());
  endfunction

  // An answer handed over in the cycle of the next request's handshake counts as before it
  rb_request new_requests[$];

  function void check_new_requests();
    foreach (new_requests[i]) check_holds(new_requests[i]);
    new_requests.delete();
  endfunction

  // The ready of a kind is low from the cycle after a window or irrevocable handshake of that
  // kind until its answer is handed over
  function void check_holds(rb_request request);
    foreach (open_requests[i]) begin
      rb_request other;
      other = open_requests[i];
      if (other != request && other.write == request.write && other.taken < request.taken &&
          holding(other))
        tb_error($sformatf("%s taken while %s was pending", request.describe(), other.describe()));
    end
  endfunction

  function void group_ar(rb_obs_t o);
    rb_request request;
    bit coincident;
    coincident = o.port_req.ar_valid && o.port_rsp.ar_ready && o.port_req.ar == o.group_req.ar;
    request = new_request(0, o.group_req.ar, group_ar_since);
    if (take_path(coincident, "ar", group_ar_since)) begin
      rb_port_access access;
      request.fate = FATE_FREE;
      request.sorted = 1;
      access = new();
      access.free_path = 1;
      access.ax = o.port_req.ar;
      access.presented = cycle;
      access.taken = cycle;
      access.is_taken = 1;
      access.owner = request;
      request.port = access;
      port_reads.push_back(access);
    end else begin
      locked_handshake(request);
      request.tracked_at_take = tracked_reads();
      ar_unsorted.push_back(request);
      if (ar_unsorted.size() > INPUT_DEPTH)
        tb_error($sformatf("%s taken with %0d reads in the input register", request.describe(),
                           ar_unsorted.size() - 1));
    end
    open_requests.push_back(request);
  endfunction

  function void locked_handshake(rb_request request);
    request.holds_kind = decode_holds(request);
    request.taken_sunk = model.state == RB_EPOCH_DISCARD || unlock_sink;
    new_requests.push_back(request);
    if (model.state == RB_EPOCH_UNLOCK && cycle > state_since + 1)
      tb_error($sformatf("%s taken in UNLOCK", request.describe()));
  endfunction

  function void group_aw(rb_obs_t o);
    rb_request request;
    bit coincident;
    coincident = o.port_req.aw_valid && o.port_rsp.aw_ready && o.port_req.aw == o.group_req.aw;
    request = new_request(1, o.group_req.aw, group_aw_since);
    if (take_path(coincident, "aw", group_aw_since)) begin
      rb_port_access access;
      request.fate = FATE_FREE;
      request.sorted = 1;
      access = new();
      access.write = 1;
      access.free_path = 1;
      access.ax = o.port_req.aw;
      access.presented = cycle;
      access.taken = cycle;
      access.is_taken = 1;
      access.owner = request;
      request.port = access;
      port_writes.push_back(access);
      free_w.push_back(request);
      while (free_orphans.size() != 0 && !request.all_beats()) free_beat(request, free_orphans.pop_front());
    end else begin
      locked_handshake(request);
      if (writes_held())
        tb_error($sformatf("%s taken in %s", request.describe(), model.state.name()));
      last_write = cycle;
      if (locked_w.size() >= RB_ROUTE_DEPTH)
        tb_error($sformatf("%s taken with %0d AWs waiting for W beats", request.describe(),
                           locked_w.size()));
      locked_w.push_back(request);
      aw_unsorted.push_back(request);
      if (aw_unsorted.size() > INPUT_DEPTH)
        tb_error($sformatf("%s taken with %0d writes in the input register", request.describe(),
                           aw_unsorted.size() - 1));
    end
    open_requests.push_back(request);
  endfunction

  function void free_beat(rb_request request, axi_w_t beat);
    request.beats.push_back(beat);
    request.beat_cycles.push_back(cycle);
    request.beats_taken++;
    if (request.all_beats()) void'(free_w.pop_front());
  endfunction

  // AXI does not order writes of different IDs, so a passed-through write counts for the
  // memory image in the order of the interconnect's B responses
  function void free_write_done(rb_request request);
    foreach (request.beats[k]) begin
      axi_addr_t addr;
      addr = beat_address(request.ax, k);
      for (int b = 0; b < AXI_STRB_W; b++)
        if (request.beats[k].strb[b]) model.view[line_of(addr) * 16 + b] = request.beats[k].data[b*8+:8];
    end
  endfunction

  function void group_w(rb_obs_t o);
    bit coincident;
    rb_request request;
    coincident = o.port_req.w_valid && o.port_rsp.w_ready && o.port_req.w == o.group_req.w;
    if (model.path != PATH_LOCKED && !(model.path == PATH_SWITCH && !coincident)) begin
      void'(take_path(coincident, "w", group_w_since, free_w.size() != 0));
      if (free_w.size() != 0) free_beat(free_w[0], o.group_req.w);
      else free_orphans.push_back(o.group_req.w);
      return;
    end
    if (model.path == PATH_SWITCH) void'(take_path(coincident, "w", group_w_since, 1));
    if (locked_w.size() == 0) begin
      tb_error("W beat taken before its AW on the locked path");
      return;
    end
    request = locked_w[0];
    if (writes_held() && !irrevocable_burst_open() && !owed_before_release(request))
      tb_error($sformatf("W beat of %s taken in %s", request.describe(), model.state.name()));
    if (o.group_req.w.last != (request.beats_taken == request.ax.len))
      tb_error($sformatf("test stimulus: WLAST wrong for %s", request.describe()));
    request.beats.push_back(o.group_req.w);
    request.beat_cycles.push_back(cycle);
    request.beats_taken++;
    if (o.group_req.w.strb != '0) request.strobed_taken++;
    request.complete = cycle;
    last_write = cycle;
    if (request.all_beats()) void'(locked_w.pop_front());
    w_unrouted.push_back(request);
    if (w_unrouted.size() > INPUT_DEPTH)
      tb_error($sformatf("W beat of %s taken with %0d beats in the input register",
                         request.describe(), w_unrouted.size() - 1));
  endfunction

  // A W beat leaves the input register by the sort of its AW: buffered beats go to the
  // buffer, irrevocable ones to the confirmation delay line, the others are consumed
  function void route_beat(rb_request request);
    int unsigned k;
    axi_addr_t addr;
    axi_w_t beat;
    k = request.beats_routed++;
    addr = beat_address(request.ax, k);
    beat = request.beats[k];
    if (request.fate == FATE_BUFFER && (model.state == RB_EPOCH_DISCARD || unlock_sink))
      request.fate = FATE_SINK;
    // Beats after one that waits in the store path wait behind it, whatever their kind, except
    // a COMMIT beat that reaches the controller ahead of the overflow. Only the buffer's own
    // beats wait for a clean copy, so a COMMIT beat passes a beat that waits for one.
    if ((model.overflow_waiting && request != overflow_commit) ||
        (deferred.size() != 0 && !(request.fate == FATE_WINDOW && request.op == RB_WIN_COMMIT &&
                                   !model.overflow_waiting))) begin
      defer_beat(request, beat, addr);
      if (deferred.size() > INPUT_DEPTH + 1)
        tb_error($sformatf("W beat of %s taken with %0d beats waiting behind a stalled store",
                           request.describe(), deferred.size() - 1));
    end else if (!deliver_beat(request, beat, addr, request.beat_cycles[k]))
      defer_beat(request, beat, addr);
  endfunction

  // A routed beat reaches its destination: 0 if it must wait for a clean copy to retire
  function bit deliver_beat(rb_request request, axi_w_t beat, axi_addr_t addr,
                            longint unsigned when);
    if (request.fate == FATE_BUFFER && (model.state == RB_EPOCH_DISCARD || unlock_sink))
      request.fate = FATE_SINK;
    if (request.fate == FATE_BUFFER) begin
      case (model.store_beat(request, beat, addr, when))
        STORE_OVERFLOW: overflow(request, beat, addr);
        STORE_WAIT: begin
          if (!wait_clean_seen) note($sformatf("beat of %s waits for a clean copy", request.describe()));
          wait_clean_seen = 1;
          return 0;
        end
        default: if (beat.strb != '0) request.strobed_stored++;
      endcase
      wait_clean_seen = 0;
    end
    if (request.fate == FATE_WINDOW && request.op == RB_WIN_COMMIT && request.all_beats() &&
        request.beats_routed == request.beats_taken) begin
      if (model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE}) begin
        model.cover_epoch(RB_EV_COMMIT);
        begin_commit(request, request.complete);
      end else if (model.state == RB_EPOCH_FORCE && force_by_read == cycle) begin
        // The COMMIT and an irrevocable read sorted in the same cycle: the commit comes first
        // and the read is handled after it, as in REVOCABLE
        model.state = model.prior;
        model.pass_active = 0;
        force_entered = NEVER;
        force_by_read = NEVER;
        model.cover_epoch(RB_EV_COMMIT);
        begin_commit(request, request.complete);
        model.irrevocable_after_commit = 1;
      end else if (model.state == RB_EPOCH_FORCE) begin
        model.cover_epoch(RB_EV_COMMIT);
        model.commit_waiting = request;
      end else if (model.state == RB_EPOCH_UNLOCK) begin
        model.cover_epoch(RB_EV_COMMIT);
        request.expect_slverr = 1;
      end
    end
    return 1;
  endfunction

  bit wait_clean_seen;

  longint unsigned commit_begun;
  bit commit_pass_begun;

  // The cycles h to h+CONFIRM_CYCLES-1 alone decide the confirmation. The count restarts with
  // it, so an event after it counts even while the drain still waits for a store.
  function void confirm_commit();
    model.commit_confirmed = 1;
    model.count = 0;
  endfunction

  function void begin_commit(rb_request request, longint unsigned handshake);
    hold_writes(cycle + 1);
    model.commit_overflow = 0;
    commit_begun = cycle;
    model.commit_request = request;
    model.commit_h = handshake;
    model.prior = model.state;
    model.state = RB_EPOCH_COMMIT;
    model.commit_confirmed = 0;
    model.commit_drain_started = 0;
    commit_pass_begun = 0;
    model.commit_abandoned = 0;
    model.commit_failed = 0;
    model.commit_answer_due = 0;
    model.late_discard = 0;
    model.irrevocable_after_commit = 0;
    if (request == overflow_commit) begin
      overflow_commit = null;
      model.commit_overflow = 1;
      model.cover_epoch(RB_EV_OVERFLOW);
    end
  endfunction

  // Beats that wait in the store path: behind an overflowing beat, or for a clean copy to
  // retire, and those routed after them
  rb_deferred_beat deferred[$];

  function void defer_beat(rb_request request, axi_w_t beat, axi_addr_t addr);
    rb_deferred_beat entry;
    entry = new();
    entry.request = request;
    entry.beat = beat;
    entry.addr = addr;
    entry.when = cycle;
    deferred.push_back(entry);
  endfunction

  function void store_deferred();
    while (deferred.size() != 0 && !model.overflow_waiting) begin
      if (!deliver_beat(deferred[0].request, deferred[0].beat, deferred[0].addr, cycle)) break;
      void'(deferred.pop_front());
    end
  endfunction

  // The controller sees an overflow two cycles after the model routes its beat, and a COMMIT in
  // the cycle its beat is routed. So a COMMIT beat taken in the cycle that routes the
  // overflowing beat takes the epoch to COMMIT first.
  rb_request overflow_commit;

  function rb_request commit_behind();
    rb_request next;
    if (w_unrouted.size() == 0 || deferred.size() != 0) return null;
    next = w_unrouted[0];
    if (next.write && next.holds_kind && next.all_beats() &&
        model.window_hit(next.ax.addr, next.taken) && model.window_op(1, next.ax) == RB_WIN_COMMIT)
      return next;
    return null;
  endfunction

  function void overflow(rb_request request, axi_w_t beat, axi_addr_t addr);
    bit commit_first;
    commit_first = model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE} && commit_behind() != null;
    if (!commit_first) model.cover_epoch(RB_EV_OVERFLOW);
    tb_info($sformatf("overflow of set %0d by line %h", set_of(addr), line_of(addr)));
    model.overflows++;
    model.irq_status[RB_IRQ_OVERFLOW] = 1;
    model.overflow_seen = 1;
    model.overflow_waiting = 1;
    model.overflow_request = request;
    model.overflow_beat = beat;
    model.overflow_addr = addr;
    model.overflow_cycle = cycle;
    // A beat taken before COMMIT or FORCE that overflows waits for the running drain and is
    // stored after it, and a commit it meets ends in FIXED. In UNLOCK the unlock's pass drains
    // the set first.
    if (commit_first) overflow_commit = commit_behind();
    else if (model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE}) force_drain(3);
    else if (model.state == RB_EPOCH_COMMIT) model.commit_overflow = 1;
    else if (!(model.state inside {RB_EPOCH_FORCE, RB_EPOCH_UNLOCK}))
      tb_error($sformatf("overflow in %s", model.state.name()));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Manager port

  function void port_ar(rb_obs_t o);
    rb_request request;
    rb_port_access access;
    if (!new_port_ar(o) || free_path()) return;
    request = null;
    foreach (open_requests[i]) begin
      rb_request candidate;
      candidate = open_requests[i];
      if (request == null && !candidate.write && candidate.port == null &&
          candidate.pass_allowed && candidate.fate != FATE_FREE) begin
        if (candidate.ax == o.port_req.ar) request = candidate;
        else if (!candidate.local_allowed) begin
          tb_error($sformatf("AR at the manager port (%h) is not the oldest passed read, %s",
                             o.port_req.ar, candidate.describe()));
          return;
        end
      end
    end
    if (request == null) begin
      tb_error($sformatf("AR at the manager port that no group read explains: addr %h id %h",
                         o.port_req.ar.addr, o.port_req.ar.id));
      return;
    end
    request.local_allowed = 0;
    if (request.fate == FATE_SINK) request.fate = FATE_PASS;
    access = new();
    access.ax = o.port_req.ar;
    access.presented = cycle;
    access.owner = request;
    request.port = access;
    port_reads.push_back(access);
    if (request.fate == FATE_IRREVOCABLE) check_irrevocable(request, "AR");
    else if (measure) targets.record("locked_request_added", cycle - request.taken);
    // The front takes no AR while the merge tracker is full, counting the read in its input
    // register, so a passed read waits only for the manager port's ARREADY
    if (request.fate == FATE_PASS && !request.sink_allowed && cycle > request.taken + 1 &&
        port_ar_stall_last < request.taken)
      tb_error($sformatf("%s presented at the manager port %0d cycles after its handshake, with ARREADY high there (%0d reads tracked at the handshake)",
                         request.describe(), cycle - request.taken, request.tracked_at_take));
  endfunction

  longint unsigned port_ar_stall_last;

  // Reads of the group that the merge tracker holds or will hold
  function int unsigned tracked_reads();
    int unsigned total;
    total = 0;
    foreach (port_reads[i]) if (!port_reads[i].free_path) total++;
    return total;
  endfunction

  // ARREADY on the locked path is low only for a reason the specification gives: a window or
  // irrevocable read pending, a full input register or tracker, or the holds of COMMIT, FORCE,
  // DISCARD and UNLOCK. Controls are registered, so the check allows a few cycles.
  int unsigned ar_idle_run;

  function void check_ar_live(rb_obs_t o);
    bit unexplained;
    unexplained = model.path == PATH_LOCKED && lock_registered && !model.unlock_pending &&
        model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE} && cycle > state_since + 3 &&
        o.group_req.ar_valid && !o.group_rsp.ar_ready && ar_unsorted.size() == 0 &&
        tracked_reads() + 1 < RB_TRACK_DEPTH && !event_between(cycle > 4 ? cycle - 4 : 0, cycle);
    foreach (open_requests[i]) if (!open_requests[i].write && holding(open_requests[i])) unexplained = 0;
    if (last_read_handover + 3 > cycle) unexplained = 0;
    ar_idle_run = unexplained ? ar_idle_run + 1 : 0;
    if (ar_idle_run == 4)
      tb_error($sformatf("ARREADY low for 4 cycles in %s with no read pending and the tracker at %0d",
                         model.state.name(), tracked_reads()));
  endfunction

  function void check_irrevocable(rb_request request, string what);
    if (cycle < request.taken + model.confirm_cycles + 1)
      tb_error($sformatf("irrevocable %s presented %0d cycles after its handshake", what,
                         cycle - request.taken));
    if (event_between(request.taken, request.taken + model.confirm_cycles - 1))
      tb_error($sformatf("irrevocable %s presented though an event revoked it", what));
    if (cycle < last_armed_pin + 1 + RB_ARM_SETTLE_CYCLES)
      tb_error($sformatf("irrevocable %s presented %0d cycles after the arm pair last showed armed",
                         what, cycle - last_armed_pin));
    // A read sorted in FIXED that forced no drain waits only for its confirmation, so a
    // forced drain that a later access started may run while it is presented
    if (model.pass_active && model.pass_kind == RB_DRAIN_FORCE &&
        !(!request.write && request.sorted_in == RB_EPOCH_FIXED && force_entered > request.sort_cycle))
      tb_error($sformatf("irrevocable %s presented before its forced drain ended", what));
    if (model.irrevocable_held != 0) model.irrevocable_held--;
  endfunction

  function void port_aw(rb_obs_t o);
    rb_port_access access;
    axi_ax_t aw;
    if (!new_port_aw(o) || free_path()) return;
    aw = o.port_req.aw;
    access = new();
    access.write = 1;
    access.ax = aw;
    access.presented = cycle;
    if (aw.cache[1] && !aw.lock) begin
      access.drain = 1;
      access.line = line_of(aw.addr);
      if (aw.id != RB_DRAIN_ID || aw.len != 0 || aw.size != RB_DRAIN_SIZE ||
          aw.burst != AXI_BURST_INCR || aw.cache != RB_DRAIN_CACHE || aw.prot != model.drain_prot ||
          aw.qos != 0 || aw.addr[3:0] != 0)
        tb_error($sformatf("drain AW attributes wrong: %p", aw));
      // The drain takes the port only once no write of the group is outstanding there
      foreach (port_writes[i])
        if (!port_writes[i].drain && !port_writes[i].free_path)
          tb_error($sformatf("drain write of line %h presented while %s waits for its B",
                             access.line, port_writes[i].owner == null ? "a group write" :
                             port_writes[i].owner.describe()));
      if (!model.pass_active)
        tb_error($sformatf("drain write of line %h outside a drain pass (%s)", access.line,
                           model.state.name()));
      if (model.pass_first_beat == NEVER) model.pass_first_beat = cycle;
      if (model.pass_kind != RB_DRAIN_COMMIT && cycle < last_armed_pin + 1 + RB_ARM_SETTLE_CYCLES)
        tb_error($sformatf("drain write presented %0d cycles after the arm pair last showed armed",
                           cycle - last_armed_pin));
      if (model.pass_kind == RB_DRAIN_COMMIT && model.commit_request != null &&
          cycle < model.commit_h + model.confirm_cycles + 3)
        tb_error($sformatf("commit drain write presented %0d cycles after the COMMIT handshake",
                           cycle - model.commit_h));
      if (model.line_last_handshake(access.line) + model.confirm_cycles + 3 > cycle)
        tb_error($sformatf("drain write of line %h presented before its writes were confirmed",
                           access.line));
    end else begin
      rb_request request;
      request = null;
      foreach (open_requests[i])
        if (request == null && open_requests[i].write && open_requests[i].fate == FATE_IRREVOCABLE &&
            open_requests[i].port == null)
          request = open_requests[i];
      if (request == null) begin
        tb_error($sformatf("AW at the manager port that no group write explains: %p", aw));
        return;
      end
      if (request.ax != aw) tb_error($sformatf("irrevocable AW changed on its way: %p", aw));
      if (release_blocked(request))
        tb_error($sformatf("%s released while older buffered writes' beats are not all stored and drained (%s)",
                           request.describe(), release_blocker(request)));
      request.local_allowed = 0;
      access.owner = request;
      request.port = access;
      check_irrevocable(request, "AW");
    end
    port_writes.push_back(access);
  endfunction

  function void port_w(rb_obs_t o);
    rb_port_access access;
    if (!new_port_w(o) || free_path()) return;
    access = null;
    foreach (port_writes[i])
      if (access == null && !port_writes[i].free_path && port_writes[i].w_presented <= port_writes[i].ax.len)
        access = port_writes[i];
    if (access == null) begin
      tb_error("W at the manager port before its AW");
      return;
    end
    if (access.drain) drain_beat(access, o.port_req.w);
    else begin
      int unsigned k;
      rb_request request;
      axi_addr_t addr;
      request = access.owner;
      k = access.w_presented;
      // Beats that an event revoked after the AW was presented leave empty, so the burst ends
      // without writing anything of the epoch
      if (o.port_req.w.strb == '0 && o.port_req.w.data == '0 &&
          (k >= request.beats_taken ? event_between(request.taken, cycle) :
           event_between(request.taken, request.beat_cycles[k] + model.confirm_cycles - 1))) begin
        if (o.port_req.w.last != (k == request.ax.len))
          tb_error($sformatf("revoked irrevocable W beat %0d with WLAST %0d", k, o.port_req.w.last));
      end else if (k >= request.beats_taken) tb_error("irrevocable W beat at the port before it was taken");
      else begin
        if (request.beats[k] != o.port_req.w)
          tb_error($sformatf("irrevocable W beat %0d changed on its way", k));
        if (cycle < request.beat_cycles[k] + model.confirm_cycles + 1)
          tb_error($sformatf("irrevocable W beat presented %0d cycles after its handshake",
                             cycle - request.beat_cycles[k]));
        if (event_between(request.beat_cycles[k], request.beat_cycles[k] + model.confirm_cycles - 1))
          tb_error("irrevocable W beat presented though an event revoked it");
        addr = beat_address(request.ax, k);
        for (int b = 0; b < AXI_STRB_W; b++)
          if (o.port_req.w.strb[b]) model.view[line_of(addr) * 16 + b] = o.port_req.w.data[b*8+:8];
      end
    end
    access.w_presented++;
  endfunction

  function void drain_beat(rb_port_access access, axi_w_t beat);
    axi_strb_t mask;
    axi_data_t data;
    model.line_expect(access.line, mask, data);
    drain_writes++;
    if (!beat.last) tb_error("drain W without WLAST");
    if (!model.dirty_line.exists(access.line) || !model.dirty_line[access.line]) begin
      tb_error($sformatf("drain write of line %h, which is not dirty", access.line));
      return;
    end
    if (beat.strb != mask)
      tb_error($sformatf("drain write of line %h: strobes %h, the epoch's bytes %h", access.line,
                         beat.strb, mask));
    for (int b = 0; b < AXI_STRB_W; b++)
      if (mask[b] && beat.strb[b] && beat.data[b*8+:8] != data[b*8+:8])
        tb_error($sformatf("drain write of line %h: byte %0d is %h, expected %h", access.line, b,
                           beat.data[b*8+:8], data[b*8+:8]));
    model.drain_line(access.line, access);
    model.drain_out++;
  endfunction

  function void port_handshakes(rb_obs_t o);
    if (o.port_req.ar_valid && o.port_rsp.ar_ready && !free_path())
      foreach (port_reads[i])
        if (!port_reads[i].is_taken && port_reads[i].presented <= cycle) begin
          port_reads[i].is_taken = 1;
          port_reads[i].taken = cycle;
          break;
        end
    if (o.port_req.aw_valid && o.port_rsp.aw_ready && !free_path())
      foreach (port_writes[i])
        if (!port_writes[i].is_taken && !port_writes[i].free_path) begin
          port_writes[i].is_taken = 1;
          port_writes[i].taken = cycle;
          break;
        end
    if (o.port_req.w_valid && o.port_rsp.w_ready && !free_path())
      foreach (port_writes[i])
        if (!port_writes[i].free_path && port_writes[i].w_taken < port_writes[i].w_presented) begin
          port_writes[i].w_taken++;
          break;
        end
  endfunction

  function void port_r(rb_obs_t o);
    int found;
    if (!(o.port_rsp.r_valid && o.port_req.r_ready)) return;
    // Each beat belongs to the oldest read of its ID, which ends with the beat that carries RLAST
    found = -1;
    foreach (port_reads[i])
      if (found < 0 && port_reads[i].is_taken && port_reads[i].ax.id == o.port_rsp.r.id)
        found = i;
    if (found < 0) begin
      tb_error($sformatf("R beat from the interconnect for no read (id %h)", o.port_rsp.r.id));
      return;
    end
    port_reads[found].beats.push_back(o.port_rsp.r);
    port_reads[found].beat_cycles.push_back(cycle);
    if (o.port_rsp.r.last != (port_reads[found].beats.size() > port_reads[found].ax.len))
      tb_error($sformatf("test stimulus: RLAST %0d on beat %0d of a %0d-beat read", o.port_rsp.r.last,
                         port_reads[found].beats.size() - 1, port_reads[found].ax.len + 1));
    if (o.port_rsp.r.last) port_reads.delete(found);
  endfunction

  function void port_b(rb_obs_t o);
    int found;
    rb_port_access access;
    if (!(o.port_rsp.b_valid && o.port_req.b_ready)) return;
    found = -1;
    foreach (port_writes[i])
      if (found < 0 && port_writes[i].is_taken && port_writes[i].ax.id == o.port_rsp.b.id &&
          !port_writes[i].b_done)
        found = i;
    if (found < 0) begin
      tb_error($sformatf("B from the interconnect for no write (id %h)", o.port_rsp.b.id));
      return;
    end
    access = port_writes[found];
    port_writes.delete(found);
    access.b_done = 1;
    access.bresp = o.port_rsp.b.resp;
    access.b_cycle = cycle;
    if (access.drain) begin
      model.drain_out--;
      model.drain_b(access, cycle);
      if (access.bresp[1]) begin
        model.cover_epoch(RB_EV_BUS_ERROR);
        model.pass_bus_error = 1;
        model.irq_status[RB_IRQ_BUS_ERROR] = 1;
        if (!model.bus_err_valid) begin
          model.bus_err_valid = 1;
          model.bus_err_addr = access.ax.addr;
          model.bus_err_resp = access.bresp;
        end
      end
    end else if (access.owner != null) begin
      access.owner.port_resp = access.bresp;
      if (access.free_path) free_write_done(access.owner);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Answers to the group

  function bit read_outstanding_at_port();
    foreach (open_requests[i])
      if (!open_requests[i].write && open_requests[i].port != null && !open_requests[i].port.free_path)
        return 1;
    return 0;
  endfunction

  function void group_r(rb_obs_t o);
    rb_request request;
    axi_r_t beat;
    int unsigned k;
    int index;
    if (!(o.group_rsp.r_valid && o.group_req.r_ready)) return;
    beat = o.group_rsp.r;
    index = -1;
    foreach (open_requests[i])
      if (index < 0 && !open_requests[i].write && open_requests[i].ax.id == beat.id) index = i;
    if (index < 0) begin
      tb_error($sformatf("R beat toward the group for no read (id %h)", beat.id));
      return;
    end
    request = open_requests[index];
    k = request.beats_answered;
    if (beat.last != (k == request.ax.len))
      tb_error($sformatf("RLAST %0d on beat %0d of %s", beat.last, k, request.describe()));

    if (request.port != null && request.port.beats.size() > k) begin
      axi_r_t raw;
      raw = request.port.beats[k];
      if (beat.resp != raw.resp)
        tb_error($sformatf("RRESP %0d on beat %0d of %s, the interconnect gave %0d", beat.resp, k,
                           request.describe(), raw.resp));
      if (request.fate == FATE_FREE) begin
        targets.record("free_added_r", cycle - request.port.beat_cycles[k]);
        if (beat.data != raw.data) tb_error($sformatf("free port: R data changed, %s", request.describe()));
      end else begin
        if (measure) begin
          targets.record("locked_read_data_added", cycle - request.port.beat_cycles[k]);
          if (k != 0 && last_r_request == request && request.port.beat_cycles[k] == port_r_last + 1)
            targets.record("r_gap_cycles", cycle - group_r_last - 1);
        end
        port_r_last = request.port.beat_cycles[k];
        group_r_last = cycle;
        last_r_request = request;
        if (request.fate == FATE_IRREVOCABLE) begin
          if (beat.data != raw.data) tb_error($sformatf("irrevocable read data changed, %s", request.describe()));
        end else check_merge(request, k, beat, raw);
      end
    end else if (request.local_allowed) begin
      local_answers++;
      request.pass_allowed = 0;
      if (read_outstanding_at_port())
        tb_error($sformatf("local answer to %s while a read is outstanding at the manager port",
                           request.describe()));
      if (request.fate == FATE_WINDOW && request.op == RB_WIN_STATUS && cycle >= request.slverr_from &&
          (beat.resp != AXI_RESP_SLVERR || beat.data != 0))
        tb_error($sformatf("STATUS read waiting at an event in UNLOCK answered %0d with data %h, expected SLVERR and 0",
                           beat.resp, beat.data));
      if (request.fate == FATE_WINDOW && request.op == RB_WIN_STATUS && beat.resp == AXI_RESP_OKAY &&
          !(request.sink_allowed && beat.resp == AXI_RESP_SLVERR)) begin
        rb_status_check check;
        if (beat.data[63:0] != beat.data[127:64]) tb_error("STATUS halves differ");
        if (beat.data[63:32] != 0) tb_error("STATUS bits 63:32 not zero");
        if (!(beat.data[2:0] inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE, RB_EPOCH_UNLOCK}))
          tb_error($sformatf("STATUS answered in state %0d", beat.data[2:0]));
        check = new();
        check.at = cycle;
        check.word = beat.data[63:0];
        check.what = "STATUS";
        status_checks.push_back(check);
        foreach (open_requests[i])
          if (i < index && !open_requests[i].write && open_requests[i].ax.id == beat.id)
            tb_error("STATUS answered before an older read of its ID");
        last_status_cycle = cycle;
      end else begin
        if (beat.resp != AXI_RESP_SLVERR || beat.data != 0)
          tb_error($sformatf("local answer to %s: resp %0d data %h, expected SLVERR and 0",
                             request.describe(), beat.resp, beat.data));
        if (request.fate == FATE_WINDOW && request.op == RB_WIN_STATUS && !request.sink_allowed &&
            model.state != RB_EPOCH_DISCARD)
          tb_error("STATUS answered SLVERR outside a discard");
      end
    end else begin
      tb_error($sformatf("R beat of %s before its data came from the interconnect", request.describe()));
    end
    request.beats_answered++;
    if (request.beats_answered > request.ax.len) begin
      if (holding(request)) last_read_handover = cycle;
      request.answered = 1;
      request.answered_cycle = cycle;
      open_requests.delete(index);
      row_single_id(request);
    end
  endfunction

  longint unsigned last_read_handover;

  // Last answers per ID, for the RB-2 cover points
  longint unsigned last_status_cycle;
  rb_request last_read_answer[axi_id_t];
  rb_request last_write_answer[axi_id_t];

  function void row_single_id(rb_request request);
    axi_id_t id;
    id = request.ax.id;
    if (request.write) begin
      if (request.fate == FATE_BUFFER && last_write_answer.exists(id) &&
          last_write_answer[id].fate == FATE_IRREVOCABLE && last_write_answer[id].port != null &&
          last_write_answer[id].answered_cycle >= request.valid_since)
        row(RB_ROW_2_IRREVOCABLE_FIRST);
      last_write_answer[id] = request;
    end else begin
      if (last_read_answer.exists(id) && last_read_answer[id].answered_cycle >= request.valid_since) begin
        if (request.fate == FATE_PASS && last_read_answer[id].fate == FATE_IRREVOCABLE &&
            last_read_answer[id].port != null)
          row(RB_ROW_2_DEVICE_READ_FIRST);
        if (request.fate == FATE_WINDOW && request.op == RB_WIN_STATUS &&
            last_read_answer[id].fate == FATE_PASS)
          row(RB_ROW_2_STATUS_BEHIND_READ);
      end
      last_read_answer[id] = request;
    end
  endfunction

  bit ecc_error_planted;

  function void check_merge(rb_request request, int unsigned k, axi_r_t beat, axi_r_t raw);
    axi_addr_t addr;
    longint unsigned line;
    logic [7:0] choices[$];
    bit used_clean;
    merged_beats++;
    // A beat merged with an uncorrectable byte that a test planted carries no checked data
    if (ecc_error_planted) begin
      ecc_error_planted = 0;
      model.own_error(RB_ERR_ECC);
      return;
    end
    if (!request.check_data || request.discards_at_issue != model.discards) return;
    addr = beat_address(request.ax, k);
    line = line_of(addr);
    used_clean = 0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      logic [7:0] seen;
      bit ok;
      seen = beat.data[b*8+:8];
      model.merge_choices(request, line * 16 + b, raw.data[b*8+:8], request.port.beat_cycles[k],
                          cycle, choices);
      ok = 0;
      foreach (choices[i]) if (choices[i] == seen) ok = 1;
      if (!ok)
        tb_error($sformatf("merged byte %h of %s beat %0d is %h, allowed %p (memory gave %h)",
                           line * 16 + b, request.describe(), k, seen, choices, raw.data[b*8+:8]));
      if (model.bytes.exists(line * 16 + b) && model.bytes[line * 16 + b].clean &&
          seen != raw.data[b*8+:8] && seen == model.bytes[line * 16 + b].clean_value)
        used_clean = 1;
    end
    if (used_clean) row(RB_ROW_1_CLEAN_MERGE);
  endfunction

  function void group_b(rb_obs_t o);
    rb_request request;
    int index;
    logic [1:0] resp;
    if (!(o.group_rsp.b_valid && o.group_req.b_ready)) return;
    resp = o.group_rsp.b.resp;
    index = -1;
    foreach (open_requests[i])
      if (index < 0 && open_requests[i].write && open_requests[i].ax.id == o.group_rsp.b.id) index = i;
    if (index < 0) begin
      tb_error($sformatf("B toward the group for no write (id %h)", o.group_rsp.b.id));
      return;
    end
    request = open_requests[index];
    if (!request.all_beats()) tb_error($sformatf("B of %s before its last W beat", request.describe()));
    if (request.fate != FATE_FREE)
      foreach (open_requests[i])
        if (i < index && open_requests[i].write && open_requests[i].fate != FATE_FREE)
          tb_error($sformatf("B of %s overtook %s", request.describe(), open_requests[i].describe()));
    case (request.fate)
      FATE_FREE: begin
        if (request.port == null || !request.port.b_done) tb_error("free port: B before the interconnect's");
        else begin
          targets.record("free_added_b", cycle - request.port.b_cycle);
          if (resp != request.port.bresp) tb_error("free port: BRESP changed");
        end
      end
      FATE_BUFFER, FATE_SINK: begin
        // The B follows the store of the write's last beat, so a beat the model still holds
        // for a clean copy was stored: the copies it waited for have retired
        if (request.fate == FATE_BUFFER && request.strobed_stored < request.strobed_taken &&
            !model.overflow_waiting) begin
          while (retire_pass.size() != 0) begin
            model.retire_pass(retire_pass.pop_front());
            void'(retire_end.pop_front());
          end
          retire_ready = NEVER;
          store_deferred();
        end
        if (request.expect_slverr && !request.resp_any) begin
          if (resp != AXI_RESP_SLVERR)
            tb_error($sformatf("BRESP %0d for %s, a COMMIT waiting at a discard", resp,
                               request.describe()));
        end else if (resp != AXI_RESP_OKAY && !(request.resp_any && resp == AXI_RESP_SLVERR))
          tb_error($sformatf("BRESP %0d for %s, expected OKAY", resp, request.describe()));
        if (measure && request.fate == FATE_BUFFER)
          targets.record("buffered_b_after_last_w", group_b_since - request.complete);
      end
      FATE_WINDOW: begin
        if (request.op == RB_WIN_COMMIT) commit_answer(request, resp);
        else if (!(resp == AXI_RESP_SLVERR || (request.sink_allowed && resp == AXI_RESP_OKAY) ||
                   (model.state == RB_EPOCH_DISCARD && resp == AXI_RESP_OKAY)))
          tb_error($sformatf("BRESP %0d for %s, expected SLVERR", resp, request.describe()));
        if (irrevocable_write_outstanding())
          tb_error("local window write answer while a write is outstanding at the manager port");
        local_answers++;
      end
      FATE_IRREVOCABLE: begin
        if (request.port != null) begin
          if (!request.port.b_done) tb_error($sformatf("B of %s before the interconnect's", request.describe()));
          else if (resp != request.port.bresp)
            tb_error($sformatf("BRESP %0d for %s, the interconnect gave %0d", resp,
                               request.describe(), request.port.bresp));
        end else begin
          if (!request.local_allowed && !event_between(request.taken, cycle))
            tb_error($sformatf("%s answered without reaching the interconnect", request.describe()));
          if (resp != AXI_RESP_SLVERR && !(request.sink_allowed && resp == AXI_RESP_OKAY))
            tb_error($sformatf("BRESP %0d for revoked %s, expected SLVERR", resp, request.describe()));
          if (model.irrevocable_held != 0) model.irrevocable_held--;
        end
      end
      default: tb_error($sformatf("B for %s", request.describe()));
    endcase
    request.answered = 1;
    request.answered_cycle = cycle;
    open_requests.delete(index);
    row_single_id(request);
  endfunction

  function bit irrevocable_write_outstanding();
    foreach (open_requests[i])
      if (open_requests[i].write && open_requests[i].fate == FATE_IRREVOCABLE &&
          open_requests[i].port != null)
        return 1;
    return 0;
  endfunction

  function void commit_answer(rb_request request, logic [1:0] resp);
    if (request.expect_slverr) begin
      if (resp != AXI_RESP_SLVERR) tb_error($sformatf("COMMIT in UNLOCK answered %0d", resp));
      return;
    end
    if (request.commit_finished) begin
      if (resp != request.commit_resp)
        tb_error($sformatf("COMMIT answered %0d, expected %0d", resp, request.commit_resp));
      return;
    end
    if (model.commit_request != request) begin
      // Taken or completed in a discard
      if (resp != AXI_RESP_OKAY && resp != AXI_RESP_SLVERR)
        tb_error($sformatf("COMMIT in a discard answered %0d", resp));
      return;
    end
    if (model.commit_abandoned) begin
      if (resp != AXI_RESP_SLVERR) tb_error($sformatf("abandoned COMMIT answered %0d, expected SLVERR", resp));
      model.commit_request = null;
      return;
    end
    if (!model.commit_answer_due) begin
      tb_error("COMMIT answered before its drain ended");
      return;
    end
    finish_commit(!(model.commit_failed || model.pass_bus_error));
    if (resp != request.commit_resp)
      tb_error($sformatf("COMMIT answered %0d, expected %0d", resp, request.commit_resp));
  endfunction

  // The epoch leaves COMMIT two cycles after the drain's last B, so the model takes the new
  // state one cycle after it, or when the COMMIT's B is presented if that is earlier
  function void commit_presented(rb_obs_t o);
    rb_request oldest;
    if (!(o.group_rsp.b_valid && group_b_since == cycle)) return;
    oldest = null;
    foreach (open_requests[i])
      if (oldest == null && open_requests[i].write && open_requests[i].fate != FATE_FREE)
        oldest = open_requests[i];
    if (oldest == null || o.group_rsp.b.id != oldest.ax.id || oldest.commit_presented) return;
    if (oldest == model.commit_request && model.commit_answer_due && !model.commit_abandoned)
      finish_commit(!(model.commit_failed || model.pass_bus_error));
    if (!oldest.commit_finished) return;
    oldest.commit_presented = 1;
    oldest.commit_presented_cycle = cycle;
    if (o.group_rsp.b.resp != oldest.commit_resp)
      tb_error($sformatf("COMMIT answered %0d, expected %0d", o.group_rsp.b.resp, oldest.commit_resp));
    if (measure)
      targets.record("commit_cycles_less_lines", cycle - oldest.commit_h - oldest.commit_lines);
  endfunction

  function void finish_commit(bit success);
    rb_request request;
    bit revocable;
    revocable = success && !model.commit_overflow;
    request = model.commit_request;
    request.commit_finished = 1;
    request.commit_resp = success ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    request.commit_h = model.commit_h;
    request.commit_lines = model.commit_lines;
    model.commit_request = null;
    model.commit_answer_due = 0;
    if (model.overflow_waiting) store_overflowed();
    if (success) begin
      model.commits++;
      model.irrevocable_seen = model.irrevocable_after_commit;
      // The overflowing beat of an earlier write is not in memory, so memory is no checkpoint
      if (model.commit_overflow) model.state = RB_EPOCH_FIXED;
      else begin
        model.overflow_seen = 0;
        model.state = RB_EPOCH_REVOCABLE;
        if (!model.dirty()) row(RB_ROW_3_EMPTY_AFTER_COMMIT);
      end
    end else model.state = RB_EPOCH_FIXED;
    model.commit_overflow = 0;
    check_image("commit");
    // An irrevocable access held by the commit moves the new epoch to FORCE in the next cycle
    if (model.late_discard) discard(revocable, 0);
    else if (model.irrevocable_after_commit && model.irrevocable_held != 0 && success)
      force_after_commit = 1;
    model.irrevocable_after_commit = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Epochs over time

  // An event seen before the arm settle has passed counts even when the epoch is not revocable
  function void discard(bit revocable, bit counts = 1, bit unsettled = 0);
    if ((revocable && counts) || unsettled) begin
      model.count++;
      model.rollbacks++;
    end
    tb_info($sformatf("discard in %s, %s", model.state.name(), revocable ? "revocable" : "fixed"));
    model.drop_buffer();
    deferred.delete();
    model.discards++;
    model.discard_found_revocable = revocable;
    model.state = RB_EPOCH_DISCARD;
    model.quiet = 0;
    model.pass_active = 0;
    model.late_discard = 0;
    model.irrevocable_held = 0;
    model.discard_entered = cycle;
    model.commit_overflow = 0;
    overflow_commit = null;
    if (model.commit_waiting != null) begin
      model.commit_waiting.expect_slverr = 1;
      model.commit_waiting = null;
    end
    // A COMMIT still in the input register is answered SLVERR as well, unless it was taken so
    // late that it is sorted as sunk
    foreach (aw_unsorted[i])
      if (aw_unsorted[i].holds_kind && model.window_hit(aw_unsorted[i].ax.addr, aw_unsorted[i].taken) &&
          model.window_op(1, aw_unsorted[i].ax) == RB_WIN_COMMIT) begin
        if (aw_unsorted[i].taken + 1 < cycle) aw_unsorted[i].expect_slverr = 1;
        else aw_unsorted[i].resp_any = 1;
      end
    foreach (open_requests[i]) begin
      rb_request request;
      request = open_requests[i];
      if (request.fate == FATE_IRREVOCABLE && request.port == null) begin
        request.local_allowed = 1;
        request.pass_allowed = 0;
      end
      if (request.fate == FATE_BUFFER) begin
        request.fate = FATE_SINK;
        request.sunk_cycle = cycle;
      end
      if (request.fate == FATE_PASS && request.port == null) request.local_allowed = 1;
      // A waiting STATUS read gets SLVERR, whenever its answer leaves
      if (request.fate == FATE_WINDOW && !request.write) request.sink_allowed = 1;
      if (!request.write) request.check_data = 0;
    end
  endfunction

  function void apply_event(longint unsigned at);
    bit unsettled;
    // The frame may have judged it while the arm pair showed armed
    unsettled = last_armed_pin != 0 && at <= last_armed_pin + 3;
    model.cover_epoch(RB_EV_ERROR);
    case (model.state)
      RB_EPOCH_FREE: ;
      RB_EPOCH_FIXED: discard(0, 1, unsettled);
      RB_EPOCH_REVOCABLE: discard(1);
      RB_EPOCH_COMMIT: begin
        if (!model.commit_confirmed && !model.commit_abandoned &&
            at >= model.commit_h + model.confirm_cycles)
          confirm_commit();
        if (!model.commit_confirmed) begin
          model.commit_abandoned = 1;
          discard(model.prior == RB_EPOCH_REVOCABLE, 1, unsettled);
        end else begin
          // Each event finds the new checkpoint revocable, and counts at once
          model.count++;
          model.rollbacks++;
          model.late_discard = 1;
        end
      end
      RB_EPOCH_FORCE: begin
        // The event and the sort that moves to FORCE act together, and the discard wins.
        // A pass whose start command was registered before the event cannot be recalled, and
        // its first beat shows up to five cycles after the event.
        // The controller gives the start command as soon as the arm has settled, the last
        // write is confirmed, every beat taken is stored and a released irrevocable write has
        // shown its beats. An event decoded before that discards at once, and one decoded with
        // it or after it lets the pass finish.
        if (force_entered == cycle || force_start == NEVER || cycle < force_start)
          discard(model.prior == RB_EPOCH_REVOCABLE, 1, unsettled);
        else model.late_discard = 1;
      end
      RB_EPOCH_DISCARD: model.quiet = 0;
      RB_EPOCH_UNLOCK: begin
        // From the event the group's W beats are sunk, and the dirty lines are dropped at once
        // or when a running pass ends
        unlock_sink = 1;
        deferred.delete();
        // Reads not yet presented may be answered SLVERR, as in a discard
        foreach (open_requests[i]) begin
          if (!open_requests[i].write) open_requests[i].check_data = 0;
          if (open_requests[i].fate == FATE_BUFFER) begin
            open_requests[i].fate = FATE_SINK;
            open_requests[i].sunk_cycle = cycle;
          end
          if (open_requests[i].fate inside {FATE_PASS, FATE_IRREVOCABLE} && open_requests[i].port == null)
            open_requests[i].local_allowed = 1;
          // An irrevocable access not yet presented is answered SLVERR
          if (open_requests[i].fate == FATE_IRREVOCABLE && open_requests[i].port == null)
            open_requests[i].pass_allowed = 0;
          if (open_requests[i].fate == FATE_WINDOW) open_requests[i].sink_allowed = 1;
          // A waiting STATUS read gets SLVERR, once the decoded event has reached the front
          if (open_requests[i].fate == FATE_WINDOW && !open_requests[i].write &&
              open_requests[i].op == RB_WIN_STATUS && open_requests[i].beats_answered == 0)
            open_requests[i].slverr_from = cycle + 2;
        end
        // A pass that has taken its start command runs to its end, as in FORCE
        if (!model.pass_active) unlock_drop();
        else if (model.pass_first_beat != NEVER || (unlock_start != NEVER && cycle > unlock_start + 1))
          unlock_drop_after_pass = 1;
        else if (unlock_start == NEVER || cycle < unlock_start) begin
          unlock_drop();
          model.pass_active = 0;
        end else unlock_event = at;
      end
      default: ;
    endcase
  endfunction

  longint unsigned unlock_event = NEVER;
  bit unlock_sink;
  bit unlock_drop_after_pass;

  function void unlock_drop();
    model.drop_buffer();
    model.discards++;
  endfunction

  // An unlock pass whose first beat does not show within five cycles of the event had not
  // started, so the lines are dropped and the pass is over
  function void unlock_decision();
    if (unlock_event == NEVER) return;
    if (model.state != RB_EPOCH_UNLOCK || !model.pass_active) unlock_event = NEVER;
    else if (model.pass_first_beat != NEVER) begin
      unlock_drop_after_pass = 1;
      unlock_event = NEVER;
    end else if (cycle >= unlock_event + 5) begin
      unlock_event = NEVER;
      unlock_drop();
      model.pass_active = 0;
    end
  endfunction

  // The overflowing beat is stored once the drain has ended, or waits for its clean copies
  function void store_overflowed();
    rb_deferred_beat entry;
    model.overflow_waiting = 0;
    entry = new();
    entry.request = model.overflow_request;
    entry.beat = model.overflow_beat;
    entry.addr = model.overflow_addr;
    entry.when = cycle;
    deferred.push_front(entry);
    model.overflow_request = null;
    store_deferred();
  endfunction

  // Passes whose generation waits to retire: no read issued at the manager port up to the cycle
  // after the pass's last B may be outstanding, and older generations retire first. A beat
  // waiting for a clean copy is stored three cycles after that, through the retire pulse.
  longint unsigned retire_pass[$];
  longint unsigned retire_end[$];
  longint unsigned retire_ready = NEVER;

  function void retire_generations();
    while (retire_pass.size() != 0) begin
      if (retire_ready == NEVER) begin
        foreach (port_reads[i])
          if (!port_reads[i].free_path && port_reads[i].is_taken &&
              port_reads[i].taken <= retire_end[0])
            return;
        retire_ready = cycle + 3;
      end
      if (cycle < retire_ready) return;
      model.retire_pass(retire_pass.pop_front());
      void'(retire_end.pop_front());
      retire_ready = NEVER;
    end
  endfunction

  function void end_pass();
    retire_pass.push_back(model.passes);
    retire_end.push_back(cycle + 1);
    model.pass_active = 0;
    model.pass_end = cycle;
    model.passes++;
    model.last_pass_end = cycle;
    model.last_pass_kind = model.pass_kind;
    // The generation advances two cycles after the last B, so a read issued at the manager port
    // up to the cycle after that B still carries the pass's generation
    foreach (model.pass_bytes[i])
      if (model.bytes.exists(model.pass_bytes[i])) model.bytes[model.pass_bytes[i]].clean_end = cycle + 1;
    model.pass_bytes.delete();
    case (model.pass_kind)
      RB_DRAIN_COMMIT: begin
        model.commit_answer_due = 1;
        commit_finish_cycle = cycle + 1;
      end
      RB_DRAIN_FORCE: begin
        // An event during the pass discards in the cycle after the drain's finish, two
        // cycles after the last B, straight from FORCE
        if (model.late_discard) late_discard_due = cycle + 1;
        else begin
          model.state = RB_EPOCH_FIXED;
          // A COMMIT that waited for the forced drain is taken in the next cycle, from FIXED
          if (model.commit_waiting != null) commit_after_force = 1;
          if (model.overflow_waiting) store_overflowed();
        end
      end
      RB_DRAIN_UNLOCK: if (unlock_drop_after_pass) begin
        unlock_drop_after_pass = 0;
        unlock_drop();
      end else if (model.overflow_waiting) store_overflowed();
      default: ;
    endcase
  endfunction

  function bit quiet_cycle(rb_obs_t o);
    return !o.group_req.aw_valid && !o.group_req.w_valid && !o.group_req.ar_valid &&
        open_requests.size() == 0;
  endfunction

  // The pass-through counts its outstanding transactions in registers, so it shows idle in
  // the cycle after the last one ends
  longint unsigned free_idle_since = NEVER;

  function void tick(rb_obs_t o);
    if (free_outstanding() != 0) free_idle_since = NEVER;
    else if (free_idle_since == NEVER) free_idle_since = cycle;
    // Requests taken before this cycle are sorted with its state, then the pins registered on
    // entry act: first the event, then the lock
    sort_and_route();
    note_force_start();
    note_unlock_start();
    if (event_at.exists(cycle - 1)) apply_event(cycle - 1);

    case (model.path)
      PATH_INIT: begin
        if (cycle >= release_cycle) begin
          model.path_since = cycle + 1;
          if (lock_at_release) begin
            model.path = PATH_LOCKED;
            model.state = RB_EPOCH_FIXED;
          end else model.path = PATH_FREE;
        end
      end
      PATH_FREE: if (lock_registered && cycle > release_cycle) begin
        model.path = PATH_SWITCH;
        model.path_since = cycle;
      end
      PATH_SWITCH: begin
        // A lock that drops again before the switch leaves the port free
        if (!lock_registered) begin
          model.path = PATH_FREE;
          model.path_since = cycle;
        end else if (free_outstanding() == 0 && cycle > model.path_since && cycle > free_idle_since)
          switch_locked();
      end
      // A lock decoded again as the port returns makes it switch back as from FREE
      PATH_RETURN: if (lock_registered) begin
        model.path = PATH_SWITCH;
        model.path_since = cycle;
      end else if (cycle > model.path_since + 4) begin
        model.path = PATH_FREE;
        model.path_since = cycle;
      end
      default: ;
    endcase
    if (model.path == PATH_LOCKED && !lock_registered && !model.unlock_pending) begin
      model.unlock_pending = 1;
      model.cover_epoch(RB_EV_UNLOCK);
    end
    if (model.path == PATH_LOCKED && lock_registered && model.unlock_pending &&
        model.state != RB_EPOCH_UNLOCK)
      model.unlock_pending = 0;

    unlock_decision();
    if (late_discard_due <= cycle) begin
      late_discard_due = NEVER;
      if (model.state == RB_EPOCH_FORCE) discard(0);
    end
    if (commit_after_force) begin
      commit_after_force = 0;
      if (model.state == RB_EPOCH_FIXED && model.commit_waiting != null) begin
        model.cover_epoch(RB_EV_COMMIT);
        begin_commit(model.commit_waiting, model.commit_waiting.complete);
        model.commit_waiting = null;
      end
    end
    // An irrevocable write held in FIXED behind stored beats forces a drain
    begin
      rb_request held;
      held = held_irrevocable_write();
      if (model.state == RB_EPOCH_FIXED && held != null && model.irrevocable_held != 0 &&
          (model.dirty() || unstored_beats()))
        force_drain();
    end
    if (force_after_commit) begin
      force_after_commit = 0;
      if (model.state inside {RB_EPOCH_REVOCABLE, RB_EPOCH_FIXED} && model.irrevocable_held != 0)
        force_drain();
    end
    if (model.commit_request != null && model.commit_answer_due && !model.commit_abandoned &&
        cycle >= commit_finish_cycle)
      finish_commit(!(model.commit_failed || model.pass_bus_error));

    // Commit confirmation and drain, in the cycle after COMMIT is entered at the earliest
    if (model.state == RB_EPOCH_COMMIT && !commit_pass_begun && !model.commit_abandoned &&
        cycle >= model.commit_h + model.confirm_cycles && cycle > commit_begun + 1) begin
      if (!model.commit_confirmed) confirm_commit();
      commit_pass_begun = 1;
      model.commit_lines = model.dirty_lines();
      start_pass(RB_DRAIN_COMMIT);
    end
    // The drain itself starts once every beat taken is stored, except an overflowing one
    if (model.state == RB_EPOCH_COMMIT && commit_pass_begun && !model.commit_drain_started &&
        (deferred.size() == 0 || model.overflow_waiting))
      model.commit_drain_started = 1;
    // A pass takes its start command and its finish pulse, so it lasts two cycles at least. A
    // commit's pass starts in the model in the cycle before its start command is seen.
    if (model.pass_active && !model.dirty() && model.drain_out == 0 &&
        cycle >= model.pass_allowed_cycle + (model.pass_kind == RB_DRAIN_COMMIT ? 1 : 2) && (deferred.size() == 0 || model.overflow_waiting) &&
        (model.pass_kind == RB_DRAIN_COMMIT ||
         (cycle >= last_armed_pin + 1 + RB_ARM_SETTLE_CYCLES &&
          cycle >= last_write + model.confirm_cycles + 1)))
      end_pass();

    // Discard ends after the quiet cycles
    if (model.state == RB_EPOCH_DISCARD) begin
      if (quiet_cycle(o) && cycle > model.discard_entered + 1) model.quiet++;
      else model.quiet = 0;
      if (model.quiet >= RB_QUIET_CYCLES) begin
        model.cover_epoch(RB_EV_QUIET);
        model.state = model.discard_found_revocable ? RB_EPOCH_REVOCABLE : RB_EPOCH_FIXED;
        check_image("discard");
      end
    end

    // Unlock
    // A discard entered in this cycle shows for one cycle before the unlock
    if (model.unlock_pending && model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE, RB_EPOCH_DISCARD} &&
        !(model.state == RB_EPOCH_DISCARD && model.discard_entered == cycle)) begin
      // An unlock that follows a discard goes on sinking the group's requests
      if (model.state == RB_EPOCH_DISCARD) unlock_sink = 1;
      model.state = RB_EPOCH_UNLOCK;
      if (model.dirty()) start_pass(RB_DRAIN_UNLOCK);
    end
    if (model.state == RB_EPOCH_UNLOCK && !model.pass_active && model.dirty())
      start_pass(RB_DRAIN_UNLOCK);
    if (model.state == RB_EPOCH_UNLOCK && !model.pass_active && !model.dirty() &&
        open_requests.size() == 0 && port_writes.size() == 0) begin
      model.state = RB_EPOCH_FREE;
      model.path = PATH_RETURN;
      model.path_since = cycle;
      model.unlock_pending = 0;
      unlock_sink = 0;
      unlock_drop_after_pass = 0;
      model.count = 0;
      model.overflow_seen = 0;
      model.irrevocable_seen = 0;
      model.irrevocable_held = 0;
      check_image("unlock");
    end

    retire_generations();
    store_deferred();
    if (model.state !== last_state) begin
      state_since = cycle;
      last_state = model.state;
    end
  endfunction

  // Memory must hold what the group committed and nothing of a discarded epoch
  function void check_image(string when);
    if (memory == null) return;
    image_checks++;
    foreach (model.view[addr])
      if (memory.byte_value(axi_addr_t'(addr)) != model.view[addr])
        tb_error($sformatf("memory at %h holds %h after the %s, expected %h", addr,
                           memory.byte_value(axi_addr_t'(addr)), when, model.view[addr]));
    foreach (model.discarded_byte[addr]) begin
      logic [127:0] fill;
      fill = memory_fill(addr / 16);
      if (!model.view.exists(addr) && memory.byte_value(axi_addr_t'(addr)) != fill[(addr % 16)*8+:8])
        tb_error($sformatf("memory at %h holds %h after the %s, a byte of a discarded epoch", addr,
                           memory.byte_value(axi_addr_t'(addr)), when));
    end
  endfunction

  rb_memory memory;

  // ---------------------------------------------------------------------------------------------
  // Registers

  function logic [31:0] soft_read(logic [11:0] offset, output bit loose);
    loose = 0;
    case (offset)
      RB_REG_ID: return RB_ID_VALUE;
      RB_REG_VERSION: return RB_VERSION_VALUE;
      RB_REG_CTRL: return {25'h0, model.drain_prot, 3'h0, model.arm_enable};
      RB_REG_WIN_BASE: return {4'h0, model.win_base};
      RB_REG_VECTOR_LO: return model.vector_lo;
      RB_REG_VECTOR_HI: return {24'h0, model.vector_hi};
      RB_REG_ROLLBACK_LIMIT: return {28'h0, model.limit};
      RB_REG_IRQ_ENABLE: return {29'h0, model.irq_enable};
      default: begin
        loose = 1;
        return 0;
      end
    endcase
  endfunction

  function bit mapped(logic [11:0] offset);
    return offset inside {RB_REG_ID, RB_REG_VERSION, RB_REG_CTRL, RB_REG_WIN_BASE, RB_REG_VECTOR_LO,
                          RB_REG_VECTOR_HI, RB_REG_ROLLBACK_LIMIT, RB_REG_EPOCH, RB_REG_IRQ_ENABLE,
                          RB_REG_IRQ_STATUS, RB_REG_COMMITS, RB_REG_ROLLBACKS, RB_REG_OVERFLOWS,
                          RB_REG_BUS_ERR_LO, RB_REG_BUS_ERR_HI, RB_REG_BUS_ERR_INFO, RB_REG_ERR_STATUS,
                          RB_REG_ERR_FIRST, RB_REG_ERR_STAMP_LO, RB_REG_ERR_STAMP_HI, RB_REG_CYCLE_LO,
                          RB_REG_CYCLE_HI};
  endfunction

  function bit writable(logic [11:0] offset);
    return offset inside {RB_REG_CTRL, RB_REG_WIN_BASE, RB_REG_VECTOR_LO, RB_REG_VECTOR_HI,
                          RB_REG_ROLLBACK_LIMIT, RB_REG_IRQ_ENABLE, RB_REG_IRQ_STATUS,
                          RB_REG_BUS_ERR_INFO, RB_REG_ERR_STATUS, RB_REG_ERR_FIRST};
  endfunction

  // A value read within a few cycles of a change may be the old one or the new one
  function bit soft_match(logic [11:0] offset, logic [31:0] data, longint unsigned at);
    for (longint unsigned c = (at > 4 ? at - 4 : 0); c <= at; c++) begin
      rb_snap_t s;
      logic [31:0] value;
      s = snap(c);
      case (offset)
        RB_REG_IRQ_STATUS: value = {29'h0, s.irq_status};
        RB_REG_COMMITS: value = s.commits;
        RB_REG_ROLLBACKS: value = s.rollbacks;
        RB_REG_OVERFLOWS: value = s.overflows;
        RB_REG_ERR_STATUS: value = {20'h0, s.err_status};
        RB_REG_ERR_FIRST: value = {s.err_first_valid, 27'h0, s.err_first_src};
        default: value = 32'hx;
      endcase
      if (value === data) return 1;
    end
    return 0;
  endfunction

  function void apb(rb_obs_t o);
    logic [11:0] offset;
    logic [31:0] data;
    logic [31:0] expect_data;
    bit loose;
    bit slverr;
    if (!(o.apb_req.psel && o.apb_req.penable)) return;
    if (!o.apb_rsp.pready) begin
      tb_error("APB wait state");
      return;
    end
    offset = {o.apb_req.paddr[11:2], 2'b00};
    data = o.apb_req.pwdata;
    slverr = !mapped(offset) || (o.apb_req.pwrite && !writable(offset));
    if (o.apb_rsp.pslverr != slverr)
      tb_error($sformatf("APB %s of %h: PSLVERR %0d, expected %0d", o.apb_req.pwrite ? "write" : "read",
                         offset, o.apb_rsp.pslverr, slverr));
    if (!o.apb_req.pwrite) begin
      register_reads++;
      if (!mapped(offset)) begin
        if (o.apb_rsp.prdata != 0) tb_error($sformatf("unmapped %h reads %h", offset, o.apb_rsp.prdata));
        return;
      end
      expect_data = soft_read(offset, loose);
      if (!loose) begin
        if (o.apb_rsp.prdata != expect_data)
          tb_error($sformatf("register %h reads %h, expected %h", offset, o.apb_rsp.prdata, expect_data));
      end else read_soft(offset, o.apb_rsp.prdata);
      return;
    end
    if (slverr) return;
    case (offset)
      RB_REG_CTRL: begin
        if (o.apb_req.pstrb[0]) begin
          model.arm_enable = data[0];
          model.drain_prot = data[6:4];
        end
      end
      RB_REG_WIN_BASE: begin
        logic [31:0] value;
        value = {4'h0, model.win_base};
        for (int b = 0; b < 4; b++) if (o.apb_req.pstrb[b]) value[b*8+:8] = data[b*8+:8];
        model.win_base_old = model.win_base;
        model.win_base = value[27:0];
        model.win_changed = cycle;
      end
      RB_REG_VECTOR_LO:
        for (int b = 0; b < 4; b++) if (o.apb_req.pstrb[b]) model.vector_lo[b*8+:8] = data[b*8+:8];
      RB_REG_VECTOR_HI: if (o.apb_req.pstrb[0]) model.vector_hi = data[7:0];
      RB_REG_ROLLBACK_LIMIT: if (o.apb_req.pstrb[0]) model.limit = data[3:0];
      RB_REG_IRQ_ENABLE: if (o.apb_req.pstrb[0]) model.irq_enable = data[2:0];
      RB_REG_IRQ_STATUS: model.irq_status &= ~data[2:0];
      RB_REG_BUS_ERR_INFO: if (data[31]) model.bus_err_valid = 0;
      RB_REG_ERR_STATUS: model.err_status &= ~data[11:0];
      RB_REG_ERR_FIRST: if (data[31]) model.err_first_valid = 0;
      default: ;
    endcase
  endfunction

  function void read_soft(logic [11:0] offset, logic [31:0] data);
    case (offset)
      RB_REG_EPOCH: begin
        rb_status_check check;
        check = new();
        check.at = cycle;
        check.word = {32'h0, data};
        check.what = "EPOCH";
        status_checks.push_back(check);
      end
      RB_REG_BUS_ERR_LO: if (model.bus_err_valid && data != model.bus_err_addr[31:0])
        tb_error($sformatf("BUS_ERR_LO %h, expected %h", data, model.bus_err_addr[31:0]));
      RB_REG_BUS_ERR_HI: if (model.bus_err_valid && data != {24'h0, model.bus_err_addr[39:32]})
        tb_error($sformatf("BUS_ERR_HI %h, expected %h", data, model.bus_err_addr[39:32]));
      RB_REG_BUS_ERR_INFO:
        if (data != {model.bus_err_valid, 29'h0, model.bus_err_valid ? model.bus_err_resp : data[1:0]})
          tb_error($sformatf("BUS_ERR_INFO %h, expected valid %0d resp %0d", data,
                             model.bus_err_valid, model.bus_err_resp));
      RB_REG_ERR_STAMP_LO: if (model.err_first_valid) begin
        longint unsigned stamp;
        stamp = model.counter_at(model.err_first_cycle);
        if (data < stamp[31:0] || data > stamp[31:0] + 6)
          tb_error($sformatf("ERR_STAMP_LO %0d, first error at counter %0d", data, stamp));
      end
      RB_REG_ERR_STAMP_HI: if (data != 0) tb_error($sformatf("ERR_STAMP_HI %h", data));
      RB_REG_CYCLE_LO: begin
        longint unsigned now;
        now = model.counter_at(cycle);
        if (data != now[31:0]) tb_error($sformatf("CYCLE_LO %0d, expected %0d", data, now));
        model.cycle_hi_latch = now[47:32];
      end
      RB_REG_CYCLE_HI: if (data != {16'h0, model.cycle_hi_latch})
        tb_error($sformatf("CYCLE_HI %h, expected %h", data, model.cycle_hi_latch));
      default: if (!soft_match(offset, data, cycle))
        tb_error($sformatf("register %h reads %h, not a value the model held in the last cycles",
                           offset, data));
    endcase
  endfunction

  // STATUS and EPOCH words, checked field by field once the cycles around them are known
  function void check_status(rb_status_check check);
    bit ok_state, ok_count, ok_flags, ok_commits, ok_armed, ok_empty, ok_error;
    rb_status_t word;
    word = check.word;
    ok_state = 0;
    ok_count = 0;
    ok_flags = 0;
    ok_commits = 0;
    ok_armed = 0;
    ok_empty = 0;
    ok_error = 0;
    for (longint unsigned c = check.at - 4; c <= check.at + 4; c++) begin
      rb_snap_t s;
      s = snap(c);
      if (word.state == s.state && word.revocable == (s.state == RB_EPOCH_REVOCABLE)) ok_state = 1;
      if (word.count == s.count) ok_count = 1;
      if (word.overflow_seen == s.overflow_seen && word.irrevocable_seen == s.irrevocable_seen) ok_flags = 1;
      if (word.commits == s.commits[15:0]) ok_commits = 1;
      if (word.armed == (s.arm_pin == 2'b10)) ok_armed = 1;
      if (word.empty == (s.empty_pin == 2'b10)) ok_empty = 1;
      if (word.own_error == (s.err_status != 0) && word.bus_error == s.irq_status[RB_IRQ_BUS_ERROR])
        ok_error = 1;
    end
    if (word.reserved_low != 0) tb_error($sformatf("%s reserved bits set: %h", check.what, word));
    if (!ok_state) tb_error($sformatf("%s at %0d shows state %s (revocable %0d), the model has %s",
                                      check.what, check.at, word.state.name(),
                                      word.revocable, snap(check.at).state.name()));
    if (!ok_count) tb_error($sformatf("%s at %0d shows count %0d, the model has %0d", check.what,
                                      check.at, word.count, snap(check.at).count));
    if (!ok_flags) tb_error($sformatf("%s at %0d shows overflow %0d irrevocable %0d, the model has %0d %0d",
                                      check.what, check.at, word.overflow_seen, word.irrevocable_seen,
                                      snap(check.at).overflow_seen, snap(check.at).irrevocable_seen));
    if (!ok_commits) tb_error($sformatf("%s at %0d shows commits %0d, the model has %0d", check.what,
                                        check.at, word.commits, snap(check.at).commits));
    if (!ok_armed) tb_error($sformatf("%s at %0d shows armed %0d, unlike the arm pair", check.what,
                                      check.at, word.armed));
    if (!ok_empty) tb_error($sformatf("%s at %0d shows empty %0d, unlike the empty pair", check.what,
                                      check.at, word.empty));
    if (!ok_error) tb_error($sformatf("%s at %0d shows own error %0d bus error %0d, the model has %0d %0d",
                                      check.what, check.at, word.own_error, word.bus_error,
                                      snap(check.at).err_status != 0,
                                      snap(check.at).irq_status[RB_IRQ_BUS_ERROR]));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Output pins

  function void check_pins(rb_obs_t o);
    rb_snap_t s;
    if (!(o.arm inside {2'b01, 2'b10})) tb_error($sformatf("arm pair %b", o.arm));
    if (!(o.empty inside {2'b01, 2'b10})) tb_error($sformatf("empty pair %b", o.empty));
    if (o.arm == 2'b10) last_armed_pin = cycle;
    if (cycle > release_cycle + 1) begin
      if (!(o.unit_phase inside {2'b01, 2'b10}) || o.unit_phase == prev.unit_phase)
        tb_error($sformatf("phase pair %b after %b", o.unit_phase, prev.unit_phase));
    end
    if (o.vector != {model.vector_hi, model.vector_lo} && cycle > last_vector_change + 1)
      tb_error($sformatf("rollback vector %h, expected %h since the APB write in %0d", o.vector,
                         {model.vector_hi, model.vector_lo}, last_vector_change));
  endfunction

  longint unsigned last_vector_change;
  logic [39:0] last_vector_value;

  // Arm, empty, integrity and interrupt against the model, a few cycles behind
  function void check_pins_late(longint unsigned at);
    rb_snap_t s;
    bit arm_ok, empty_ok, integrity_ok, irq_ok;
    int unsigned window;
    s = snap(at);
    window = 3;
    arm_ok = 0;
    empty_ok = 0;
    integrity_ok = 0;
    irq_ok = 0;
    for (longint unsigned c = at - 1 - window; c <= at - 1 + window; c++) begin
      rb_snap_t m;
      m = snap(c);
      if ((s.arm_pin == 2'b10) == m.armed) arm_ok = 1;
      if ((s.empty_pin == 2'b10) == m.empty) empty_ok = 1;
      // A pass runs a few cycles after the model has ended it, even with no line
      if (s.empty_pin == 2'b01 && m.pass_recent) empty_ok = 1;
    end
    if (!arm_ok)
      tb_error($sformatf("arm pair %b at %0d, the model had %0d around it (%s)", s.arm_pin, at,
                         snap(at - 1).armed, snap(at - 1).state.name()));
    if (!empty_ok)
      tb_error($sformatf("empty pair %b at %0d, the model had %0d around it", s.empty_pin, at,
                         snap(at - 1).empty));
  endfunction

  function void check_integrity(rb_obs_t o);
    bit clear, set, irq_on, irq_off;
    clear = 1;
    set = 1;
    irq_on = 1;
    irq_off = 1;
    // A pin error is decoded in the cycle after the pins, and the pins show it 3 cycles later.
    // An overflow found in the store pipeline reaches the interrupt 5 cycles after its beat.
    for (longint unsigned c = cycle - 6; c <= cycle; c++) begin
      rb_snap_t s;
      s = snap(c);
      if (c >= cycle - 4) begin
        if (s.err_status != 0) clear = 0;
        else set = 0;
      end
      if ((s.irq_status & s.irq_enable) != 0) irq_off = 0;
      else irq_on = 0;
    end
    if (clear && o.integrity != o.unit_phase)
      tb_error($sformatf("integrity pair %b with no own error (phase %b)", o.integrity, o.unit_phase));
    if (set && o.integrity != 2'b00)
      tb_error($sformatf("integrity pair %b with an own error set", o.integrity));
    if (irq_on && !o.irq) tb_error("interrupt low with an enabled status bit set");
    if (irq_off && o.irq) tb_error("interrupt high with no enabled status bit set");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle

  function void sample(rb_obs_t o);
    rb_snap_t s;
    if (o.rst_ni !== 1'b1) begin
      check_reset_outputs(o);
      if (o.lock == ~o.phase && o.phase inside {2'b01, 2'b10}) lock_pins_locked = 1;
      if (o.lock == o.phase && o.phase inside {2'b01, 2'b10}) lock_pins_locked = 0;
      lock_at_release = lock_pins_locked;
      if (!in_reset) enter_reset();
      in_reset = 1;
      prev = o;
      have_prev = 1;
      return;
    end
    if (in_reset) begin
      in_reset = 0;
      release_cycle = cycle;
      model.release_cycle = cycle;
      model.path = PATH_INIT;
      model.state = RB_EPOCH_FREE;
      state_since = cycle;
      last_vector_change = cycle;
    end
    model.cover_states.delete();
    model.cover_events.delete();
    lock_registered = lock_pins_locked;
    decode_pins(o);
    if (trace) begin
      if (o.group_req.ar_valid && o.group_rsp.ar_ready) note($sformatf("group AR %h id %h len %0d", o.group_req.ar.addr, o.group_req.ar.id, o.group_req.ar.len));
      if (o.group_req.aw_valid && o.group_rsp.aw_ready) note($sformatf("group AW %h id %h len %0d cache %b", o.group_req.aw.addr, o.group_req.aw.id, o.group_req.aw.len, o.group_req.aw.cache));
      if (o.group_req.w_valid && o.group_rsp.w_ready) note($sformatf("group W strb %h last %0d", o.group_req.w.strb, o.group_req.w.last));
      if (o.group_rsp.r_valid && o.group_req.r_ready) note($sformatf("group R id %h resp %0d last %0d data %h", o.group_rsp.r.id, o.group_rsp.r.resp, o.group_rsp.r.last, o.group_rsp.r.data));
      if (o.group_rsp.b_valid && o.group_req.b_ready) note($sformatf("group B id %h resp %0d", o.group_rsp.b.id, o.group_rsp.b.resp));
      if (o.port_req.ar_valid && o.port_rsp.ar_ready) note($sformatf("port AR %h id %h len %0d", o.port_req.ar.addr, o.port_req.ar.id, o.port_req.ar.len));
      if (o.port_req.aw_valid && o.port_rsp.aw_ready) note($sformatf("port AW %h id %h len %0d", o.port_req.aw.addr, o.port_req.aw.id, o.port_req.aw.len));
      if (o.port_req.w_valid && o.port_rsp.w_ready) note($sformatf("port W strb %h data %h", o.port_req.w.strb, o.port_req.w.data));
      if (o.port_rsp.r_valid && o.port_req.r_ready) note($sformatf("port R id %h data %h", o.port_rsp.r.id, o.port_rsp.r.data));
      if (o.port_rsp.b_valid && o.port_req.b_ready) note($sformatf("port B id %h resp %0d", o.port_rsp.b.id, o.port_rsp.b.resp));
      if (event_at.exists(cycle)) note("event");
      note($sformatf("model %s path %0d arm %b empty %b integrity %b irq %b err %h", model.state.name(),
                     model.path, o.arm, o.empty, o.integrity, o.irq, model.err_status));
    end
    check_stability(o);
    count_free_open();
    sort_reads();
    apb(o);
    if ({model.vector_hi, model.vector_lo} !== last_vector_value) begin
      last_vector_change = cycle;
      last_vector_value = {model.vector_hi, model.vector_lo};
    end

    if (o.group_req.aw_valid && !(have_prev && prev.group_req.aw_valid && !prev.group_rsp.aw_ready))
      group_aw_since = cycle;
    if (o.group_req.w_valid && !(have_prev && prev.group_req.w_valid && !prev.group_rsp.w_ready))
      group_w_since = cycle;
    if (o.group_req.ar_valid && !(have_prev && prev.group_req.ar_valid && !prev.group_rsp.ar_ready))
      group_ar_since = cycle;
    if (o.group_rsp.b_valid && !(have_prev && prev.group_rsp.b_valid && !prev.group_req.b_ready))
      group_b_since = cycle;
    if (o.group_rsp.b_valid && group_b_since == cycle)
      note($sformatf("group B presented id %h resp %0d", o.group_rsp.b.id, o.group_rsp.b.resp));

    if (o.group_req.ar_valid && o.group_rsp.ar_ready) group_ar(o);
    if (o.group_req.aw_valid && o.group_rsp.aw_ready) group_aw(o);
    if (o.group_req.w_valid && o.group_rsp.w_ready) group_w(o);
    if (measure && model.path == PATH_LOCKED && o.group_req.w_valid && locked_w.size() != 0 &&
        locked_w[0].beats_taken != 0 && locked_w[0].fate == FATE_BUFFER) begin
      if (!o.group_rsp.w_ready) w_stall_run++;
      else begin
        targets.record("w_stall_cycles", w_stall_run);
        w_stall_run = 0;
      end
    end else w_stall_run = 0;
    port_ar(o);
    if (o.port_req.ar_valid && !o.port_rsp.ar_ready) port_ar_stall_last = cycle;
    port_aw(o);
    port_w(o);
    port_handshakes(o);
    port_r(o);
    port_b(o);
    group_r(o);
    commit_presented(o);
    group_b(o);
    check_new_requests();
    check_ar_live(o);
    check_pass_through(o);
    check_pins(o);
    tick(o);

    s.state = model.state;
    s.armed = model.armed();
    s.empty = model.empty() && !unstored_beats();
    s.pass_recent = model.pass_active || (model.passes != 0 && cycle <= model.pass_end + 6);
    s.arm_pin = o.arm;
    s.empty_pin = o.empty;
    s.count = RB_COUNT_W'(model.count);
    s.overflow_seen = model.overflow_seen;
    s.irrevocable_seen = model.irrevocable_seen;
    s.err_status = model.err_status;
    s.irq_status = model.irq_status;
    s.irq_enable = model.irq_enable;
    s.commits = model.commits;
    s.rollbacks = model.rollbacks;
    s.overflows = model.overflows;
    s.bus_err_valid = model.bus_err_valid;
    s.err_first_valid = model.err_first_valid;
    s.err_first_src = model.err_first_src;
    s.unit_phase = o.unit_phase;
    snaps[cycle % 128] = s;

    if (cycle > release_cycle + 10) begin
      check_pins_late(cycle - 5);
      check_integrity(o);
    end
    while (status_checks.size() != 0 && status_checks[0].at + 5 <= cycle)
      check_status(status_checks.pop_front());
    prev = o;
    have_prev = 1;
  endfunction

  function void final_check(bit expect_idle);
    if (!expect_idle) return;
    foreach (open_requests[i]) tb_error($sformatf("%s never answered", open_requests[i].describe()));
    if (model.pass_active) tb_error("a drain pass never ended");
  endfunction
endclass
