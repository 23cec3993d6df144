// Invariants of the rollback unit at its ports, bound into pdl_rollback: the free path, the
// confirmation of everything of the group that leaves the manager port, the arm settle and
// the drain's attributes
// The checker takes whole structs and reads the fields its properties need
/* verilator lint_off UNUSEDSIGNAL */
module pdl_rb_checker
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input axi_req_t             frame_rb_req_i,
    input axi_rsp_t             rb_frame_rsp_o,
    input axi_req_t             rb_port_req_o,
    input axi_rsp_t             port_rb_rsp_i,
    input logic           [1:0] frame_rb_phase_i,
    input logic           [1:0] frame_rb_event_i,
    input logic           [1:0] rb_frame_arm_o,
    input rb_cfg_t              regs_cfg,
    input rb_epoch_ctrl_t       epoch_front_ctrl,
    input rb_drain_cmd_t        epoch_drain_cmd,
    input rb_drain_stat_t       drain_epoch_stat
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned AGE_W = 8;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] CONFIRMED_AGE = AGE_W'(CONFIRM_CYCLES + 1);
  localparam logic [AGE_W-1:0] SETTLED_AGE = AGE_W'(RB_ARM_SETTLE_CYCLES + 1);
  localparam int unsigned HISTORY_W = 16;
  localparam int unsigned W_DEPTH = 16;
  localparam int unsigned W_INDEX_W = $clog2(W_DEPTH);

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return (age == AGE_MAX) ? age : age + AGE_W'(1);
  endfunction

  // Checks run from the first cycle after reset
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  initial begin
    a_confirm_cycles_range : assert (CONFIRM_CYCLES >= 1 && CONFIRM_CYCLES <= 15);
  end

  // Pins. A bad phase or event code counts as an event, as in the unit.
  logic event_pin;
  logic armed;
  logic [HISTORY_W-1:0] event_history_q;

  assign event_pin = frame_rb_event_i != frame_rb_phase_i
                     || frame_rb_phase_i[1] == frame_rb_phase_i[0];
  assign armed = rb_frame_arm_o == 2'b10;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_history_q <= '0;
    else event_history_q <= {event_history_q[HISTORY_W-2:0], event_pin};
  end

  // Handshakes, and requests newly presented at the manager port
  logic locked;
  logic draining;
  logic group_aw_fire;
  logic group_w_fire;
  logic group_ar_fire;
  logic port_aw_wait_q;
  logic port_w_wait_q;
  logic port_ar_wait_q;
  logic port_aw_new;
  logic port_w_new;
  logic port_ar_new;
  logic group_aw_new;
  logic group_w_new;
  logic group_ar_new;
  logic port_ar_irrevocable;

  assign locked = epoch_front_ctrl.locked_path;
  assign draining = drain_epoch_stat.busy;
  assign group_aw_fire = frame_rb_req_i.aw_valid && rb_frame_rsp_o.aw_ready;
  assign group_w_fire = frame_rb_req_i.w_valid && rb_frame_rsp_o.w_ready;
  assign group_ar_fire = frame_rb_req_i.ar_valid && rb_frame_rsp_o.ar_ready;
  assign port_aw_new = rb_port_req_o.aw_valid && !port_aw_wait_q;
  assign port_w_new = rb_port_req_o.w_valid && !port_w_wait_q;
  assign port_ar_new = rb_port_req_o.ar_valid && !port_ar_wait_q;
  assign port_ar_irrevocable = !rb_port_req_o.ar.cache[1] || rb_port_req_o.ar.lock;

  // The drain takes the write channels once no write of the group is outstanding at the
  // manager port and keeps them to the end of its pass, so a write there while the drain
  // owns the port is the drain's and any other is the group's. A pass may start while an
  // irrevocable write still waits for its B.
  logic drain_owns;
  logic drain_owns_q;
  logic [7:0] group_writes_q;

  assign drain_owns   = draining && (drain_owns_q || group_writes_q == '0);
  assign group_aw_new = locked && port_aw_new && !drain_owns;
  assign group_w_new  = locked && port_w_new && !drain_owns;
  assign group_ar_new = locked && port_ar_new && port_ar_irrevocable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_owns_q   <= 1'b0;
      group_writes_q <= '0;
    end else begin
      drain_owns_q <= drain_owns;
      group_writes_q <= group_writes_q + 8'(group_aw_new)
                        - 8'(port_rb_rsp_i.b_valid && rb_port_req_o.b_ready && !drain_owns
                             && group_writes_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_aw_wait_q <= 1'b0;
      port_w_wait_q  <= 1'b0;
      port_ar_wait_q <= 1'b0;
    end else begin
      port_aw_wait_q <= rb_port_req_o.aw_valid && !port_rb_rsp_i.aw_ready;
      port_w_wait_q  <= rb_port_req_o.w_valid && !port_rb_rsp_i.w_ready;
      port_ar_wait_q <= rb_port_req_o.ar_valid && !port_rb_rsp_i.ar_ready;
    end
  end

  // Free path: a single select and the hold gate, with no added cycle. The front may follow
  // the registered controls one cycle later, so the check waits for them to be steady.
  logic free_q;
  logic free;

  assign free = !epoch_front_ctrl.locked_path && !epoch_front_ctrl.hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) free_q <= 1'b0;
    else free_q <= free;
  end

  // Transactions outstanding on the pass-through, counted from the manager port's handshakes
  // one bit wider than the unit's counts. A channel whose count is full may be held once
  // nothing shown there waits.
  localparam int unsigned FREE_W = 10;
  localparam logic signed [FREE_W-1:0] FREE_MAX = FREE_W'(255);

  logic locked_q;
  logic signed [FREE_W-1:0] free_reads_q;
  logic signed [FREE_W-1:0] free_writes_q;
  logic signed [FREE_W-1:0] free_lead_q;
  logic free_burst_q;
  logic free_w_fire;
  logic aw_full_held;
  logic w_full_held;
  logic ar_full_held;

  assign free_w_fire = !locked && rb_port_req_o.w_valid && port_rb_rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      free_reads_q  <= '0;
      free_writes_q <= '0;
      free_lead_q   <= '0;
      free_burst_q  <= 1'b0;
    end else begin
      locked_q <= locked;
      if (!locked) begin
        free_reads_q <= free_reads_q
            + FREE_W'(rb_port_req_o.ar_valid && port_rb_rsp_i.ar_ready)
            - FREE_W'(port_rb_rsp_i.r_valid && rb_port_req_o.r_ready && port_rb_rsp_i.r.last);
        free_writes_q <= free_writes_q
            + FREE_W'(rb_port_req_o.aw_valid && port_rb_rsp_i.aw_ready)
            - FREE_W'(port_rb_rsp_i.b_valid && rb_port_req_o.b_ready);
        free_lead_q <= free_lead_q + FREE_W'(free_w_fire && !free_burst_q)
            - FREE_W'(rb_port_req_o.aw_valid && port_rb_rsp_i.aw_ready);
        if (free_w_fire) free_burst_q <= !rb_port_req_o.w.last;
      end
    end
  end

  assign aw_full_held = free_writes_q == FREE_MAX && !port_aw_wait_q;
  assign w_full_held  = free_lead_q == FREE_MAX && !free_burst_q && !port_w_wait_q;
  assign ar_full_held = free_reads_q == FREE_MAX && !port_ar_wait_q;

  a_free_counts_bound :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      free_reads_q <= FREE_MAX && free_writes_q <= FREE_MAX && free_lead_q <= FREE_MAX);

  a_free_idle_at_lock :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      locked && !locked_q |-> free_reads_q == '0 && free_writes_q == '0 && free_lead_q == '0
      && !free_burst_q);

  // The pass-through with its valids and readys set aside, which are checked one by one
  axi_req_t port_req_rest;
  axi_req_t frame_req_rest;
  axi_rsp_t frame_rsp_rest;
  axi_rsp_t port_rsp_rest;

  always_comb begin
    port_req_rest = rb_port_req_o;
    port_req_rest.aw_valid = 1'b0;
    port_req_rest.w_valid = 1'b0;
    port_req_rest.ar_valid = 1'b0;
    frame_req_rest = frame_rb_req_i;
    frame_req_rest.aw_valid = 1'b0;
    frame_req_rest.w_valid = 1'b0;
    frame_req_rest.ar_valid = 1'b0;
    frame_rsp_rest = rb_frame_rsp_o;
    frame_rsp_rest.aw_ready = 1'b0;
    frame_rsp_rest.w_ready = 1'b0;
    frame_rsp_rest.ar_ready = 1'b0;
    port_rsp_rest = port_rb_rsp_i;
    port_rsp_rest.aw_ready = 1'b0;
    port_rsp_rest.w_ready = 1'b0;
    port_rsp_rest.ar_ready = 1'b0;
  end

  a_free_requests_pass :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      free && free_q |-> port_req_rest == frame_req_rest
      && (rb_port_req_o.aw_valid == frame_rb_req_i.aw_valid
          || (frame_rb_req_i.aw_valid && aw_full_held))
      && (rb_port_req_o.w_valid == frame_rb_req_i.w_valid
          || (frame_rb_req_i.w_valid && w_full_held))
      && (rb_port_req_o.ar_valid == frame_rb_req_i.ar_valid
          || (frame_rb_req_i.ar_valid && ar_full_held)));

  a_free_responses_pass :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      free && free_q |-> frame_rsp_rest == port_rsp_rest
      && (rb_frame_rsp_o.aw_ready == port_rb_rsp_i.aw_ready
          || (port_rb_rsp_i.aw_ready && aw_full_held))
      && (rb_frame_rsp_o.w_ready == port_rb_rsp_i.w_ready
          || (port_rb_rsp_i.w_ready && w_full_held))
      && (rb_frame_rsp_o.ar_ready == port_rb_rsp_i.ar_ready
          || (port_rb_rsp_i.ar_ready && ar_full_held)));

  // Sorting mirror: each request taken on the locked path is sorted in the next cycle with
  // the window base of that cycle; requests taken while sinking are answered locally
  logic aw_taken_q;
  logic ar_taken_q;
  logic w_taken_q;
  axi_ax_t aw_q;
  axi_ax_t ar_q;
  logic aw_irrevocable;
  logic ar_irrevocable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q <= 1'b0;
      ar_taken_q <= 1'b0;
      w_taken_q <= 1'b0;
      aw_q <= '0;
      ar_q <= '0;
    end else begin
      aw_taken_q <= locked && group_aw_fire;
      ar_taken_q <= locked && group_ar_fire;
      w_taken_q  <= locked && group_w_fire;
      if (group_aw_fire) aw_q <= frame_rb_req_i.aw;
      if (group_ar_fire) ar_q <= frame_rb_req_i.ar;
    end
  end

  function automatic logic irrevocable_of(axi_ax_t ax, granule_t base);
    return !window_hit(ax.addr, base) && (!ax.cache[1] || ax.lock);
  endfunction

  assign aw_irrevocable = aw_taken_q && !epoch_front_ctrl.sink && irrevocable_of(
      aw_q, regs_cfg.win_base
  );
  assign ar_irrevocable = ar_taken_q && !epoch_front_ctrl.sink && irrevocable_of(
      ar_q, regs_cfg.win_base
  );

  // The irrevocable access of each kind: its age from its handshake, and whether an event
  // fell in its confirmation window. One of a kind waits at a time.
  typedef struct packed {
    logic valid;
    logic [AGE_W-1:0] age;
    logic tainted;
  } held_t;

  function automatic held_t held_new(logic event_at_handshake, logic event_now);
    held_t held;
    held.valid = 1'b1;
    held.age = AGE_W'(1);
    held.tainted = event_at_handshake || (event_now && CONFIRM_CYCLES > 1);
    return held;
  endfunction

  function automatic held_t held_next(held_t held, logic event_now);
    held_t next;
    next = held;
    next.tainted = held.tainted || (event_now && held.age < AGE_W'(CONFIRM_CYCLES));
    next.age = older(held.age);
    return next;
  endfunction

  held_t aw_held_q;
  held_t ar_held_q;
  held_t aw_held;
  held_t ar_held;

  assign aw_held = aw_irrevocable ? held_new(event_history_q[0], event_pin) : aw_held_q;
  assign ar_held = ar_irrevocable ? held_new(event_history_q[0], event_pin) : ar_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= '0;
      ar_held_q <= '0;
    end else begin
      aw_held_q <= (group_aw_new || epoch_front_ctrl.discard) ? '0 : held_next(aw_held, event_pin);
      ar_held_q <= (group_ar_new || epoch_front_ctrl.discard) ? '0 : held_next(ar_held, event_pin);
    end
  end

  a_one_irrevocable_write :
  assert property (@(posedge clk_i) disable iff (!checking_q) aw_irrevocable |-> !aw_held_q.valid);

  a_one_irrevocable_read :
  assert property (@(posedge clk_i) disable iff (!checking_q) ar_irrevocable |-> !ar_held_q.valid);

  // Only an irrevocable write of the group reaches the manager port, and only confirmed
  a_group_aw_irrevocable :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      group_aw_new |-> !rb_port_req_o.aw.cache[1] || rb_port_req_o.aw.lock);

  a_group_aw_confirmed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      group_aw_new |-> aw_held.valid && aw_held.age >= CONFIRMED_AGE && !aw_held.tainted);

  a_group_ar_confirmed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      group_ar_new |-> ar_held.valid && ar_held.age >= CONFIRMED_AGE && !ar_held.tainted);

  // W routing mirror: the destination of each AW in order, and the age of each W beat of an
  // irrevocable write until it is presented
  logic [W_DEPTH-1:0] route_irrevocable_q;
  logic [W_DEPTH-1:0][8:0] route_beats_q;
  logic [W_INDEX_W-1:0] route_head_q;
  logic [W_INDEX_W:0] route_count_q;
  logic [8:0] route_taken_q;
  held_t [W_DEPTH-1:0] beat_q;
  logic [W_INDEX_W:0] beat_count_q;
  logic [15:0] owed_q;
  logic owed_unchecked_q;
  logic beat_irrevocable;
  held_t beat_head;

  assign beat_head = beat_q[0];

  // A beat taken with its AW in the same cycle is routed by that AW
  assign beat_irrevocable = (route_count_q != '0) ? route_irrevocable_q[route_head_q]
                                                  : aw_irrevocable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_irrevocable_q <= '0;
      route_beats_q <= '0;
      route_head_q <= '0;
      route_count_q <= '0;
      route_taken_q <= '0;
      beat_q <= '0;
      beat_count_q <= '0;
      owed_q <= '0;
      owed_unchecked_q <= 1'b0;
    end else if (!locked) begin
      route_head_q <= '0;
      route_count_q <= '0;
      route_taken_q <= '0;
      beat_count_q <= '0;
      owed_q <= '0;
      owed_unchecked_q <= 1'b0;
    end else begin
      logic [W_INDEX_W:0] count;
      logic [W_INDEX_W-1:0] head;
      logic [8:0] beats;
      held_t [W_DEPTH-1:0] beat;
      logic [W_INDEX_W:0] beat_count;

      // Routes
      count = route_count_q;
      head  = route_head_q;
      if (aw_taken_q) begin
        route_irrevocable_q[W_INDEX_W'(head+W_INDEX_W'(count))] <= aw_irrevocable;
        route_beats_q[W_INDEX_W'(head+W_INDEX_W'(count))] <= 9'(aw_q.len) + 9'd1;
        count = count + 1'b1;
      end
      beats = (route_count_q != '0) ? route_beats_q[route_head_q] : 9'(aw_q.len) + 9'd1;

      // Beats of irrevocable writes age until they are presented. While the unit sinks,
      // the beats it takes are dropped or complete a burst already presented.
      beat = beat_q;
      beat_count = beat_count_q;
      for (int unsigned i = 0; i < W_DEPTH; i++) beat[i] = held_next(beat[i], event_pin);
      if (group_w_new && beat_count != '0) begin
        beat = beat >> $bits(held_t);
        beat_count = beat_count - 1'b1;
      end
      if (w_taken_q) begin
        if (beat_irrevocable && !epoch_front_ctrl.sink
            && beat_count < (W_INDEX_W + 1)'(W_DEPTH)) begin
          beat[beat_count[W_INDEX_W-1:0]] =
              held_next(held_new(event_history_q[0], event_pin), 1'b0);
          beat_count = beat_count + 1'b1;
        end
        if (route_taken_q + 9'd1 == beats) begin
          route_taken_q <= '0;
          head  = head + 1'b1;
          count = count - 1'b1;
        end else begin
          route_taken_q <= route_taken_q + 9'd1;
        end
      end
      if (epoch_front_ctrl.discard) beat_count = '0;

      route_head_q <= head;
      route_count_q <= count;
      beat_q <= beat;
      beat_count_q <= beat_count;

      // Beats owed to irrevocable AWs already presented. Those still owed at a discard are
      // sent to complete their burst without a beat record.
      owed_q <= owed_q + (group_aw_new ? 16'(rb_port_req_o.aw.len) + 16'd1 : 16'd0)
                - 16'(group_w_new);
      if (epoch_front_ctrl.discard && owed_q != '0) owed_unchecked_q <= 1'b1;
      else if (owed_q == '0) owed_unchecked_q <= 1'b0;
    end
  end

  a_group_w_owed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      group_w_new |-> owed_q != '0 || group_aw_new);

  a_group_w_confirmed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      group_w_new && !owed_unchecked_q
      |-> beat_count_q != '0 && beat_head.age >= CONFIRMED_AGE && !beat_head.tainted);

  a_route_room :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      route_count_q < (W_INDEX_W + 1)'(W_DEPTH));

  // The last write that can drain, aged from its handshake like a held access. A discard
  // drops every write taken before it, and a sunk write never drains.
  localparam held_t WRITE_NONE = '{valid: 1'b0, age: AGE_MAX, tainted: 1'b0};

  logic write_live;
  held_t write_held_q;
  held_t write_held;

  assign write_live = (group_aw_fire || group_w_fire) && !epoch_front_ctrl.sink;
  assign write_held = write_live ? '{valid: 1'b1, age: '0, tainted: 1'b0} : write_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_held_q <= WRITE_NONE;
    else if (epoch_front_ctrl.discard) write_held_q <= WRITE_NONE;
    else write_held_q <= held_next(write_held, event_pin);
  end

  // A drain starts only with every write taken confirmed: the last write handshake is
  // CONFIRM_CYCLES + 1 cycles old and no event showed in its window. Events after the window
  // do not matter.
  a_drain_start_confirmed :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      epoch_drain_cmd.start |-> write_held.age >= CONFIRMED_AGE && !write_held.tainted);

  // Arm settle: no forced or unlock drain beat and no irrevocable request at the manager
  // port before the arm pair has shown not armed for RB_ARM_SETTLE_CYCLES + 1 cycles
  logic [AGE_W-1:0] disarmed_q;
  logic [AGE_W-1:0] disarmed;
  logic drain_aw_new;
  logic drain_forced;

  assign disarmed = armed ? '0 : older(disarmed_q);
  assign drain_aw_new = locked && port_aw_new && drain_owns;
  assign drain_forced = epoch_drain_cmd.kind != RB_DRAIN_COMMIT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) disarmed_q <= AGE_MAX;
    else disarmed_q <= disarmed;
  end

  a_settled_group :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      group_aw_new || group_w_new || group_ar_new |-> disarmed >= SETTLED_AGE);

  a_settled_drain :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      drain_aw_new && drain_forced |-> disarmed >= SETTLED_AGE);

  a_drain_start_settled :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      epoch_drain_cmd.start && epoch_drain_cmd.kind != RB_DRAIN_COMMIT |-> !armed);

  // Nothing irrevocable of the group leaves once the unit sinks
  a_sink_holds_group :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      epoch_front_ctrl.sink |-> !group_aw_new && !group_ar_new);

  // Drain writes: one 16-byte beat under the unit's own ID and attributes
  a_drain_aw_attributes :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      drain_aw_new |-> rb_port_req_o.aw.id == RB_DRAIN_ID && rb_port_req_o.aw.len == '0
      && rb_port_req_o.aw.size == RB_DRAIN_SIZE && rb_port_req_o.aw.burst == AXI_BURST_INCR
      && rb_port_req_o.aw.cache == RB_DRAIN_CACHE && rb_port_req_o.aw.lock == 1'b0
      && rb_port_req_o.aw.prot == regs_cfg.drain_prot && rb_port_req_o.aw.qos == '0);

  a_drain_w_single :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      locked && port_w_new && drain_owns |-> rb_port_req_o.w.last);

  // One irrevocable or window access of a kind pending: no request of its kind is taken in
  // the cycle after its handshake, in which it is sorted
  logic aw_locked_take;
  logic ar_locked_take;
  logic aw_holds_kind;
  logic ar_holds_kind;

  assign aw_locked_take = epoch_front_ctrl.locked_path && frame_rb_req_i.aw_valid
                          && rb_frame_rsp_o.aw_ready;
  assign ar_locked_take = epoch_front_ctrl.locked_path && frame_rb_req_i.ar_valid
                          && rb_frame_rsp_o.ar_ready;
  assign aw_holds_kind = aw_locked_take && !epoch_front_ctrl.sink && !epoch_front_ctrl.discard
                         && (window_hit(frame_rb_req_i.aw.addr, regs_cfg.win_base)
                             || !frame_rb_req_i.aw.cache[1] || frame_rb_req_i.aw.lock);
  assign ar_holds_kind = ar_locked_take && !epoch_front_ctrl.sink && !epoch_front_ctrl.discard
                         && (window_hit(frame_rb_req_i.ar.addr, regs_cfg.win_base)
                             || !frame_rb_req_i.ar.cache[1] || frame_rb_req_i.ar.lock);

  a_aw_one_pending :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      aw_holds_kind |=> !aw_locked_take || epoch_front_ctrl.sink || epoch_front_ctrl.discard);

  a_ar_one_pending :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      ar_holds_kind |=> !ar_locked_take || epoch_front_ctrl.sink || epoch_front_ctrl.discard);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pdl_rollback pdl_rb_checker #(
    .CONFIRM_CYCLES(CONFIRM_CYCLES)
) u_rb_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .frame_rb_req_i  (frame_rb_req_i),
    .rb_frame_rsp_o  (rb_frame_rsp_o),
    .rb_port_req_o   (rb_port_req_o),
    .port_rb_rsp_i   (port_rb_rsp_i),
    .frame_rb_phase_i(frame_rb_phase_i),
    .frame_rb_event_i(frame_rb_event_i),
    .rb_frame_arm_o  (rb_frame_arm_o),
    .regs_cfg        (regs_cfg),
    .epoch_front_ctrl(epoch_front_ctrl),
    .epoch_drain_cmd (epoch_drain_cmd),
    .drain_epoch_stat(drain_epoch_stat)
);
