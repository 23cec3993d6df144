// One copy of the epoch controller: the sampled pins, the epoch state with its counts and
// flags, and the registered controls, arm, empty and phase bits. The decode of the pins,
// every transition of the epoch table and every control are formed here from this copy's
// own flops. The complement copy stores every bit inverted, so a stuck flop in either copy
// shows as a pair of equal rails at the compare in the controller.
module pdl_rb_epoch_copy
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter bit          COMPLEMENT     = 1'b0,
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Frame pins
    input  logic             [1:0] frame_epoch_lock_i,
    input  logic             [1:0] frame_epoch_phase_i,
    input  logic             [1:0] frame_epoch_event_i,
    // Registers; the shared configuration also carries the window base, the vector and
    // the drain attributes
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_cfg_t                regs_epoch_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   regs_epoch_err_active_i,
    // Unit state. A passed irrevocable access shows as its waiting flag falling, and the
    // forced drain's boundary is its start command, so neither the front's passed pulse
    // nor the drain's first-beat flag is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_front_stat_t         front_epoch_stat_i,
    input  rb_drain_stat_t         drain_epoch_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rb_buffer_stat_t        buffer_epoch_stat_i,
    // This copy as stored, and its reports of this cycle
    output rb_epoch_copy_t         stored_o,
    output rb_epoch_pins_t         stored_pins_o,
    output rb_epoch_report_t       report_o
);

  localparam rb_epoch_copy_t STATE_FLIP = COMPLEMENT ? '1 : '0;
  localparam rb_epoch_pins_t PINS_FLIP = COMPLEMENT ? '1 : '0;
  localparam logic [RB_CONFIRM_W-1:0] CONFIRM_DONE = RB_CONFIRM_W'(CONFIRM_CYCLES);
  localparam logic [RB_SETTLE_W-1:0] SETTLE_DONE = RB_SETTLE_W'(RB_ARM_SETTLE_CYCLES);
  localparam logic [RB_QUIET_W-1:0] QUIET_DONE = RB_QUIET_W'(RB_QUIET_CYCLES);
  localparam logic [RB_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [1:0] CHECKS_ON = 2'd2;

  // Reset: FREE, not armed and settled, empty, phase 0, and every request held for the first
  // cycle
  function automatic rb_epoch_copy_t reset_state();
    rb_epoch_copy_t state;
    state = '0;
    state.ctrl.state = RB_EPOCH_FREE;
    state.ctrl.hold = 1'b1;
    state.drain.kind = RB_DRAIN_COMMIT;
    state.settle = SETTLE_DONE;
    state.empty = 1'b1;
    return state;
  endfunction

  localparam rb_epoch_copy_t STATE_RESET = reset_state();

  // Pins
  // The pin registers take no reset, so the first cycle after release decodes the pins of
  // the last reset cycle, as the lock decode of that cycle requires.
  rb_epoch_pins_t stored_pins_q;
  rb_epoch_pins_t pins;

  always_ff @(posedge clk_i) begin
    stored_pins_q <= rb_epoch_pins_t'({frame_epoch_lock_i, frame_epoch_phase_i,
                                       frame_epoch_event_i}) ^ PINS_FLIP;
  end

  assign pins = stored_pins_q ^ PINS_FLIP;

  // State
  rb_epoch_copy_t stored_q;
  rb_epoch_copy_t state;
  rb_epoch_copy_t state_d;

  assign state = stored_q ^ STATE_FLIP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= STATE_RESET ^ STATE_FLIP;
    end else begin
      stored_q <= state_d ^ STATE_FLIP;
    end
  end

  // Pin decode
  // The frame's phase pair is 01 in reset and in the first cycle after it, so alternation
  // is checked from the third cycle after release. The whole pair is compared with the last
  // one, so the healthy value after a 00 or 11 is not taken for a second error.
  logic phase_complementary;
  logic phase_alternates;
  logic phase_ok;
  logic lock_bad;
  logic event_bad;
  logic locked_now;
  logic event_now;

  assign phase_complementary = pins.phase[1] != pins.phase[0];
  assign phase_alternates = state.since_reset != CHECKS_ON || pins.phase != state.phase_last;
  assign phase_ok = phase_complementary && phase_alternates;
  assign lock_bad = pins.lock[1] == pins.lock[0];
  assign event_bad = pins.event_code[1] == pins.event_code[0];
  assign locked_now = (phase_ok && !lock_bad) ? pins.lock != pins.phase : state.locked;
  assign event_now = !phase_ok || event_bad || pins.event_code != pins.phase;

  // Counts
  logic [RB_CONFIRM_W-1:0] confirm_d;
  logic [RB_SETTLE_W-1:0] settle_d;
  logic [RB_QUIET_W-1:0] quiet_d;
  logic confirmed;
  logic settled;
  logic unsettled;
  logic quiet_done;

  always_comb begin
    if (front_epoch_stat_i.write_seen || event_now) confirm_d = '0;
    else if (state.confirm != CONFIRM_DONE) confirm_d = state.confirm + RB_CONFIRM_W'(1);
    else confirm_d = state.confirm;

    if (state.arm) settle_d = '0;
    else if (state.settle != SETTLE_DONE) settle_d = state.settle + RB_SETTLE_W'(1);
    else settle_d = state.settle;

    // Quiet cycles are counted in DISCARD only, so the count starts there
    if (state.ctrl.state != RB_EPOCH_DISCARD || event_now || front_epoch_stat_i.request_seen
        || !front_epoch_stat_i.quiet) begin
      quiet_d = '0;
    end else if (state.quiet != QUIET_DONE) begin
      quiet_d = state.quiet + RB_QUIET_W'(1);
    end else begin
      quiet_d = state.quiet;
    end
  end

  // Every write taken up to this cycle is confirmed at its end, and the arm pair will have
  // shown not armed for RB_ARM_SETTLE_CYCLES when the next registered control takes effect
  assign confirmed = confirm_d == CONFIRM_DONE;
  assign settled = settle_d == SETTLE_DONE;
  assign quiet_done = quiet_d == QUIET_DONE;

  // An event seen up to the cycle in which the settle completes may answer a judgment made
  // while the arm pair showed armed. The frame then restarts the members, so the event counts
  // as a rollback also when the epoch is not revocable.
  assign unsettled = state.settle != SETTLE_DONE;

  // Unit state
  logic buffered;
  logic stores_done;
  logic irrevocable;
  logic write_unreleased;
  logic unreleased;
  logic commit_request;
  logic older_drained;
  logic finish;
  logic commit_overflow;
  logic drain_fresh;
  logic pass_ecc;
  logic pass_failed;
  logic commit_confirmed;
  logic count_restart;

  assign buffered = buffer_epoch_stat_i.dirty || buffer_epoch_stat_i.wait_clean
                    || front_epoch_stat_i.store_pending;

  // The beat held by an overflow waits for the drain, and so do the beats behind it, so they
  // do not hold the drain back. A released irrevocable write owns the port's W channel until
  // its last beat is shown, and the front takes no W beat during a pass, so no pass starts
  // before then.
  assign stores_done = (!(front_epoch_stat_i.store_pending || front_epoch_stat_i.older_owed)
                        || buffer_epoch_stat_i.overflow) && !state.ctrl.release_write;

  assign irrevocable = front_epoch_stat_i.irrevocable_read || front_epoch_stat_i.irrevocable_write;
  assign write_unreleased = front_epoch_stat_i.irrevocable_write && !state.ctrl.release_write;
  assign unreleased = (front_epoch_stat_i.irrevocable_read && !state.ctrl.release_read)
                      || write_unreleased;
  assign commit_request = front_epoch_stat_i.commit || state.commit_pending;
  // An irrevocable write is released only behind every beat of the older writes, stored and
  // drained
  assign older_drained = !buffered && !front_epoch_stat_i.older_owed;
  assign finish = state.pass && drain_epoch_stat_i.finish;

  // The commit's drain cleans the set of a beat that overflowed, so the buffer's flag falls
  // while the beat still waits. We keep an overflow met by a commit until the commit ends.
  assign commit_overflow = state.commit_overflow || buffer_epoch_stat_i.overflow;

  // The drain keeps the error flags of a pass until it takes the next start command, so in
  // the cycle of the command they still belong to the pass before
  assign drain_fresh = state.pass && !state.drain.start;
  assign pass_ecc = state.pass_ecc || (drain_fresh && drain_epoch_stat_i.ecc_stop);
  assign pass_failed = pass_ecc || state.pass_bus_error
                       || (drain_fresh && drain_epoch_stat_i.bus_error);

  // In COMMIT the COMMIT write is the last write taken, so the confirmation count tells when
  // it is confirmed. An event after that restarts the count, so the discard-after flag it sets
  // keeps the confirmation from then on. The rollback count restarts with the confirmation.
  assign commit_confirmed = confirmed || state.confirm == CONFIRM_DONE || state.discard_after;
  assign count_restart = state.ctrl.state == RB_EPOCH_COMMIT && !state.pass && commit_confirmed
                         && !state.discard_after;

  // Epoch events
  rb_epoch_state_e next;
  logic discard;
  logic target_revocable;
  logic count_hit;
  logic answer;
  logic answer_error;
  logic commit_done;
  logic start;
  logic pass_end;
  logic grant;
  logic commit_pending;
  logic discard_after;
  logic blocked;
  logic before_revocable;

  always_comb begin
    next = state.ctrl.state;
    discard = 1'b0;
    target_revocable = state.target_revocable;
    count_hit = 1'b0;
    answer = 1'b0;
    answer_error = 1'b0;
    commit_done = 1'b0;
    start = 1'b0;
    pass_end = 1'b0;
    grant = 1'b0;
    commit_pending = state.commit_pending;
    discard_after = state.discard_after;
    blocked = state.blocked;
    before_revocable = state.before_revocable;

    unique case (state.ctrl.state)
      RB_EPOCH_FREE: begin
        if (locked_now && front_epoch_stat_i.pass_idle) next = RB_EPOCH_FIXED;
      end

      RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE: begin
        if (event_now) begin
          next = RB_EPOCH_DISCARD;
          discard = 1'b1;
          target_revocable = state.ctrl.state == RB_EPOCH_REVOCABLE;
          count_hit = state.ctrl.state == RB_EPOCH_REVOCABLE || unsettled;
          answer = commit_request;
          answer_error = 1'b1;
          commit_pending = 1'b0;
        end else if (commit_request) begin
          next = RB_EPOCH_COMMIT;
          before_revocable = state.ctrl.state == RB_EPOCH_REVOCABLE;
          commit_pending = 1'b0;
        end else if (!locked_now) begin
          next = RB_EPOCH_UNLOCK;
        end else if (!state.blocked && (buffer_epoch_stat_i.overflow
            || (unreleased && (state.ctrl.state == RB_EPOCH_REVOCABLE || buffered
                               || front_epoch_stat_i.older_owed)))) begin
          next = RB_EPOCH_FORCE;
          before_revocable = state.ctrl.state == RB_EPOCH_REVOCABLE;
        end else begin
          grant = state.ctrl.state == RB_EPOCH_FIXED && !state.blocked && !buffered && settled;
        end
      end

      RB_EPOCH_COMMIT: begin
        if (!state.pass && !commit_confirmed) begin
          if (event_now) begin
            next = RB_EPOCH_DISCARD;
            discard = 1'b1;
            target_revocable = state.before_revocable;
            count_hit = state.before_revocable || unsettled;
            answer = 1'b1;
            answer_error = 1'b1;
          end
        end else begin
          // Once the COMMIT is confirmed, the rollback goes to the new checkpoint
          count_hit = event_now;
          discard_after = state.discard_after || event_now;
          start = !state.pass && stores_done;
          if (finish) begin
            pass_end = 1'b1;
            answer = 1'b1;
            answer_error = pass_failed;
            commit_done = !pass_failed;
            discard_after = 1'b0;
            if (state.discard_after || event_now) begin
              next = RB_EPOCH_DISCARD;
              discard = 1'b1;
              target_revocable = !pass_failed && !commit_overflow;
            end else if (!locked_now) begin
              next = RB_EPOCH_UNLOCK;
            end else begin
              next = (pass_failed || commit_overflow) ? RB_EPOCH_FIXED : RB_EPOCH_REVOCABLE;
            end
          end
        end
      end

      RB_EPOCH_FORCE: begin
        // A COMMIT taken just before the forced drain began waits for its end
        commit_pending = commit_request;
        if (!state.pass) begin
          if (event_now) begin
            next = RB_EPOCH_DISCARD;
            discard = 1'b1;
            target_revocable = state.before_revocable;
            count_hit = state.before_revocable || unsettled;
            answer = commit_request;
            answer_error = 1'b1;
            commit_pending = 1'b0;
          end else if (settled && confirmed && stores_done) begin
            start = 1'b1;
          end
        end else begin
          discard_after = state.discard_after || event_now;
          if (finish) begin
            pass_end = 1'b1;
            discard_after = 1'b0;
            blocked = state.blocked || pass_ecc;
            if (state.discard_after || event_now) begin
              next = RB_EPOCH_DISCARD;
              discard = 1'b1;
              target_revocable = 1'b0;
              answer = commit_request;
              answer_error = 1'b1;
              commit_pending = 1'b0;
            end else if (!locked_now) begin
              next = RB_EPOCH_UNLOCK;
            end else if (write_unreleased && !older_drained && !pass_ecc) begin
              // Beats of older writes that an overflow kept out need a drain of their own
              next = RB_EPOCH_FORCE;
            end else begin
              next  = RB_EPOCH_FIXED;
              grant = !pass_ecc;
            end
          end
        end
      end

      RB_EPOCH_DISCARD: begin
        if (!locked_now) begin
          next = RB_EPOCH_UNLOCK;
        end else if (quiet_done) begin
          next = state.target_revocable ? RB_EPOCH_REVOCABLE : RB_EPOCH_FIXED;
        end
      end

      RB_EPOCH_UNLOCK: begin
        // A COMMIT taken as the lock dropped is refused, the unlock drains the buffer. An
        // irrevocable access taken before the drop is released once the buffer is empty, and
        // an event before it is presented answers it SLVERR through the discard.
        answer = commit_request;
        answer_error = 1'b1;
        commit_pending = 1'b0;
        if (!state.pass) begin
          if (event_now) begin
            discard = buffered || irrevocable;
          end else if (buffered) begin
            start = confirmed && settled && stores_done;
          end else begin
            grant = settled && !state.blocked;
            if (front_epoch_stat_i.locked_idle && !commit_request) next = RB_EPOCH_FREE;
          end
        end else begin
          discard_after = state.discard_after || event_now;
          if (finish) begin
            // Lines that an uncorrectable byte kept from the drain are dropped so that the
            // port can be freed. The own error reports the loss.
            pass_end = 1'b1;
            discard_after = 1'b0;
            discard = state.discard_after || event_now || pass_ecc;
          end
        end
      end

      default: ;
    endcase
  end

  // Next state of this copy
  logic pass_d;
  logic overflow_edge;
  logic free_next;

  assign pass_d = start || (state.pass && !pass_end);
  assign overflow_edge = buffer_epoch_stat_i.overflow && !state.overflow_last;
  assign free_next = next == RB_EPOCH_FREE;

  always_comb begin
    state_d = state;

    // Pins
    state_d.since_reset = (state.since_reset == CHECKS_ON) ? CHECKS_ON : state.since_reset + 2'd1;
    state_d.phase_last = pins.phase;
    state_d.locked = locked_now;

    // Epoch
    state_d.before_revocable = before_revocable;
    state_d.target_revocable = target_revocable;
    state_d.pass = pass_d;
    state_d.pass_bus_error = !start && (state.pass_bus_error
                                        || (drain_fresh && drain_epoch_stat_i.bus_error));
    state_d.pass_ecc = !start && pass_ecc;
    state_d.discard_after = discard_after;
    state_d.commit_pending = commit_pending;
    state_d.blocked = blocked;
    state_d.overflow_last = buffer_epoch_stat_i.overflow;
    state_d.commit_overflow = next == RB_EPOCH_COMMIT && commit_overflow;

    // Counts
    state_d.confirm = confirm_d;
    state_d.settle = settle_d;
    state_d.quiet = quiet_d;
    if (free_next) begin
      state_d.count = '0;
    end else if (count_restart) begin
      state_d.count = RB_COUNT_W'(count_hit);
    end else if (count_hit && state.count != COUNT_MAX) begin
      state_d.count = state.count + RB_COUNT_W'(1);
    end

    // STATUS flags and counter pulses
    state_d.overflow_seen = !free_next
                            && ((state.overflow_seen && !(commit_done && !commit_overflow))
                                || overflow_edge);
    state_d.irrevocable_seen = !free_next
                               && ((state.irrevocable_seen && !commit_done) || irrevocable);
    state_d.commit_done = commit_done;
    state_d.rollback = count_hit;

    // Controls
    state_d.ctrl.state = next;
    state_d.ctrl.locked_path = next != RB_EPOCH_FREE;
    state_d.ctrl.hold = next == RB_EPOCH_UNLOCK || (next == RB_EPOCH_FREE && locked_now);
    state_d.ctrl.hold_write = next == RB_EPOCH_COMMIT || next == RB_EPOCH_FORCE
                              || (next == RB_EPOCH_UNLOCK && pass_d);
    state_d.ctrl.release_read = front_epoch_stat_i.irrevocable_read && !event_now
                                && (state.ctrl.release_read || grant)
                                && next != RB_EPOCH_REVOCABLE && next != RB_EPOCH_DISCARD;
    state_d.ctrl.release_write = front_epoch_stat_i.irrevocable_write && !event_now
                                 && (state.ctrl.release_write || (grant && older_drained))
                                 && next != RB_EPOCH_REVOCABLE && next != RB_EPOCH_DISCARD;
    state_d.ctrl.discard = discard;
    state_d.ctrl.sink = next == RB_EPOCH_DISCARD
                        || (next == RB_EPOCH_UNLOCK && (state.ctrl.sink || event_now));
    state_d.ctrl.commit_answer = answer;
    state_d.ctrl.commit_error = answer && answer_error;
    state_d.ctrl.stable = (next == RB_EPOCH_FIXED || next == RB_EPOCH_REVOCABLE
                           || next == RB_EPOCH_UNLOCK) && !commit_done;

    // Drain command
    state_d.drain.start = start;
    if (start) begin
      unique case (state.ctrl.state)
        RB_EPOCH_COMMIT: state_d.drain.kind = RB_DRAIN_COMMIT;
        RB_EPOCH_FORCE: state_d.drain.kind = RB_DRAIN_FORCE;
        default: state_d.drain.kind = RB_DRAIN_UNLOCK;
      endcase
    end

    // Pins
    state_d.arm = regs_epoch_cfg_i.arm_enable && !regs_epoch_err_active_i
                  && state.count < regs_epoch_cfg_i.limit && !irrevocable
                  && !buffer_epoch_stat_i.overflow && !state.commit_overflow
                  && (state.ctrl.state == RB_EPOCH_REVOCABLE
                      || (state.ctrl.state == RB_EPOCH_COMMIT
                          && (state.pass || state.before_revocable)));
    state_d.empty = !buffered && !front_epoch_stat_i.buffer_pending && !pass_d
                    && !drain_epoch_stat_i.busy;
    state_d.phase = !state.phase;
  end

  // The pin registers and the buffer's flag already stand before these reports, so they go
  // to the register block as they are formed and reach ERR_STATUS, OVERFLOWS and IRQ_STATUS
  // in the next cycle
  assign report_o = '{
          lock_code: lock_bad,
          event_code: event_bad,
          phase: !phase_ok,
          overflow: overflow_edge
      };

  assign stored_o = stored_q;
  assign stored_pins_o = stored_pins_q;

endmodule
