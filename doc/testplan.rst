=========
Test plan
=========

The top-level testbench (``pdl_frame_tb``) drives ``pdl_frame`` with four behavioral
cores, four interconnect models, an interrupt and trigger source, an APB requester and a
safety-manager monitor. The reference model follows the group state, the join and exit,
the firewall and the error reaction from what it sees at the pins, and the scoreboard
checks every transfer, answer, register read and pin against it. The unit testbenches in
``dv/unit/`` check the harder units alone, and the bound checkers in ``dv/checkers/`` hold
the handshake and invariant assertions.

This plan lists what the tests must reach. Each cover point is a covergroup coverpoint or
cross in ``dv/tb/pdl_cover.sv``, which is instantiated in the top-level testbench. The
module samples the frame's ports and the reference model's state, never the RTL, once per
cycle at the falling clock edge, after the scoreboard has fed the model the pins of the
rising edge. Every bin of every cover point below is a goal. The Tests column names a few
tests that together hit every bin of the point that was hit in the last ``make coverage``
run, which also writes every run that hit each bin to ``build/coverage/cover_points.txt``.

``make coverage`` runs the top-level tests under Verilator and fails when RTL line or
branch coverage falls under 90 percent, when a bin of a cover point here is not hit and not
listed in ``dv/coverage_holes.txt``, or when a cover point here and the cover module do not
match. The holes list gives a reason for each bin that no current test reaches, and the
known holes are repeated in `Holes`_. The same target then measures the rollback unit over
its own tests with the same rules (see `Rollback unit`_).

Joining
=======

A join opens from one of three sources and forms a pair or a triple from any eligible
cores. The join source is taken from the model, which records the request that opened the
join. Membership is sampled when a group forms (the model's group leaves GROUP_NONE).

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_join.source``
     - APB write to JOIN_CMD, REQUEST window write, trigger edge
     - top_err_registers, top_pair_join_trigger, top_triple_join
   * - ``cg_join.size``
     - pair, triple
     - top_timers_minimum
   * - ``cg_join.source_size``
     - every source with every size
     - top_pair_join_request, top_pair_join_trigger, top_timers_minimum,
       top_triple_join
   * - ``cg_group.members``
     - the six pairs and the four triples of four cores
     - top_triple_exit_tail, top_pair_pairings, top_triple_port1, top_triple_cores013,
       top_triple_cores023
   * - ``cg_group.group``
     - group 0, group 1 (a second pair beside the first)
     - top_pair_pairings

Barrier and drain
=================

The barrier either accepts the first N JOIN reads or closes on its timer. A read beyond N
(more arrivals than the size in the deciding cycle) counts as oversubscribed. The drain
ends with the group formed, with its timer, or when an accepted core is reset by its
platform. Drain traffic is sampled at the core side of the accepted cores while the model
is in the drain.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_barrier.outcome``
     - accepted, oversubscribed, barrier timed out, drain timed out, abandoned by a
       platform reset
     - top_err_registers, top_join_abandon, top_timer_drain
   * - ``cg_drain.drain``
     - nothing outstanding at the decision, old traffic outstanding, an R beat and a B
       beat handed to an accepted core during the drain
     - top_pair_first_fetch, top_store_after_join, top_pair_drain_backpressure

Window
======

Window accesses are classified at the core-side AR or AW handshake of a core whose
requests reach a port (a free core or slot 0), and the answers as each core records them.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_window.access``
     - JOIN, EXIT and STATUS reads, REQUEST and SELFTEST writes, a burst, a size above
       8 bytes, an unknown offset, a read of a write offset, a write of a read offset
     - top_window
   * - ``cg_answer.answer``
     - JOIN rejected, EXIT SUCCESS, BUSY and REJECT, REQUEST OKAY and SLVERR, STATUS,
       SELFTEST, SLVERR for an illegal access
     - top_triple_exit_tail, top_triple_join, top_window

Exit is accepted by SUCCESS and refused by BUSY (``cg_answer.answer`` bins
``exit_success`` and ``exit_busy``). A REJECT answers an EXIT read from a core in no group.

Firewall
========

Every core-side AW handshake outside the window, from a free core or slot 0, is sampled
with the lock state of its port as the pins show it and whether its granule lies in an
enabled region of the model's active set. A free port's write into a region is refused,
and every other combination is allowed. A copy of the shadow set is sampled when the
model records one.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_firewall.port``
     - free port, locked port
     - top_pair_first_fetch
   * - ``cg_firewall.region``
     - outside every region, inside an enabled region
     - top_fw_same_id
   * - ``cg_firewall.port_region``
     - refused (free, inside), allowed (free, outside), bypassed (locked, inside),
       allowed (locked, outside)
     - top_fw_refuse
   * - ``cg_commit.commit``
     - copy with no group, copy at a group boundary, region write refused with PSLVERR
       while PENDING is set
     - top_fw_pending

Backpressure and bursts
=======================

A stall is a cycle with VALID high and READY low. It is sampled on the five channels at
the core side of every core out of warm reset and at the port side of every port.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_stall.channel``
     - AW, W, AR, R, B
     - top_free_errors
   * - ``cg_stall.side``
     - core side, port side
     - top_fw_same_id
   * - ``cg_stall.channel_side``
     - each channel at each side
     - top_free_backpressure

Burst types are sampled at the port-side AW and AR handshakes.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_burst.channel``
     - AW, AR
     - top_free_errors
   * - ``cg_burst.burst``
     - FIXED, INCR, WRAP
     - top_fw_same_id
   * - ``cg_burst.channel_burst``
     - each burst type on each channel
     - top_free_errors

Errors and reactions
====================

An error source is sampled when its bit in the model's record rises, and an error class
on a port when its integrity or availability pin pair drops to 00. A reaction is taken
from the model's state change: a group entering the safe state is classed by the sources
raised in the 16 cycles before it (control copy, then no majority, then a group timer,
otherwise an integrity error), an outvote by the isolation of a triple member, and a join
that ends without a group by the join returning to idle. An error reported only is a pin
that drops on a port that carries no group.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_error.source``
     - each of the 22 sources in the specification's error table
     - top_triple_second_divergence, top_err_registers, top_heartbeat,
       top_safe_release_selftest, top_join_abandon, top_timer_drain, top_timer_quiesce
   * - ``cg_pin.port``
     - ports 0 to 3
     - top_err_registers
   * - ``cg_pin.kind``
     - integrity, availability
     - top_triple_second_divergence
   * - ``cg_pin.port_kind``
     - each error class on each port
     - top_triple_second_divergence, top_err_registers, top_pair_diverge_halt_checker
   * - ``cg_reaction.reaction``
     - safe state after an integrity error, after no majority, after a group timer, all
       groups safe after a control copy error, isolation of an outvoted member, join ended
       without a group, reported only on a free port, firewall refusal after a firewall
       error, heartbeat reported
     - top_triple_second_divergence, top_err_registers, top_heartbeat,
       top_pair_diverge_halt_checker, top_timer_quiesce
   * - ``cg_triple.outvoted_slot``
     - outvoted member in slot 0, 1 and 2
     - top_triple_outvote_owner, top_triple_outvote_slot1, top_triple_outvote_slot2

Errors racing an exit
=====================

These bins are taken from the model's exit record when a group changes state. A group
that enters the safe state is classed by whether the SUCCESS answer had already been
given or every live member had arrived and the answer was still due. A triple member
counts when it is isolated after every live member arrived. A SAFE_RELEASE counts when the
group entered the safe state from EXIT, so that a member still waited for its answer. The
model marks these at its comparison, which may be a cycle or two before the frame judges
the error, so the bins say that the race was reached, while the race tests check the
cycles at the pins.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_exit_race.race``
     - safe state before the answer, safe state after the SUCCESS answer, outvote after
       every member arrived, SAFE_RELEASE of a group that entered the safe state from EXIT
     - top_dissolve_safe_pending, top_dissolve_timer, top_tail_pair, top_dissolve_isolate,
       top_race_outvote_slot0 (the failing top_race_pair runs are not counted)

The race tests also report the offset of each divergence they drive from the cycle the
exit answer is decided, from 8 cycles before it to 2 after it, once the flipped output has
been seen at the core's pins in its intended cycle. The kinds are a pair leader, a pair
checker, one member of a full triple (outvote) and one member of a degraded triple (no
majority). The same sweeps run with the members' RREADY always high (``top_race_*``), low on
random cycles that the test draws (``top_race_rready_*``), and low for 3 or 5 cycles from
the cycle the SUCCESS beat is first shown (``top_race_held_*``).

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_exit_offset.kind``
     - pair leader, pair checker, outvote, degraded
     - top_race_pair_leader, top_race_pair_checker, top_race_outvote_slot0/1/2,
       top_race_degraded01_slot0/1, top_race_degraded12_slot1/2
   * - ``cg_exit_offset.offset``
     - each offset from -8 to +2
     - the same
   * - ``cg_exit_offset.kind_offset``
     - every kind at every offset
     - the same

The two rails of the answer hold have no bin. They are complementary in every fault-free
cycle, which a bound checker asserts, and they disagree only under a forced fault, which
the cover module cannot sample because it reads no RTL net. The directed tests
top_exit_hold_true_stuck0/1 and top_exit_hold_comp_stuck0/1 stick each rail where port 0
reads it from the decision cycle of a pair's exit with a judged code error, and check that
no member takes SUCCESS and that the integrity pins of every port show ERR_CTRL_COPY. Their
control copy error counts in ``cg_error.source`` like any other.

The members' RREADY against the EXIT answer is sampled at the core side of every group
member, for the answer to its own EXIT read. The first bin counts a cycle in which the answer
(SUCCESS or BUSY) is shown with RREADY low, and the second a SUCCESS beat that the member
holds for at least three cycles and then takes.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_exit_ready.ready``
     - answer shown with RREADY low, SUCCESS beat held three cycles or more and taken
     - top_race_rready_pair_leader, top_race_held_pair_leader, top_exit_busy_locked_pair

Resets and self-tests
=====================

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``cg_reset.reset``
     - frame reset with transfers outstanding, platform warm reset of a free core with
       transfers outstanding, group warm reset (quiesce), SAFE_RELEASE, ISO_RELEASE
     - top_reset_frame, top_reset_warm, top_timer_quiesce
   * - ``cg_selftest.selftest``
     - comparator self-test passed, comparator self-test refused, core self-test passed,
       core self-test failed, bad code of a compare entry not in use
     - top_cst_refused, top_safe_release_selftest, top_cmp_idle

Corner cases
============

The requirements name five corner cases, and each has a bin of ``cg_corner.corner``.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Bin
     - Condition
     - Tests
   * - ``lone_join``
     - The barrier closes on its timer with exactly one core arrived.
     - top_pair_lone_join
   * - ``stray_exit_pair``
     - A pair enters the safe state while exactly one member has read EXIT.
     - top_pair_stray_exit
   * - ``stray_exit_triple``
     - A triple member that alone has read EXIT is outvoted.
     - top_triple_stray_exit_slot0, top_triple_stray_exit_slot1
   * - ``release_irq_edge``
     - An interrupt output of a core changes in the first cycle its warm reset is low.
     - top_interrupts
   * - ``drain_read_stalled``
     - An accepted core holds RREADY low on a valid R beat during the drain.
     - top_pair_drain_backpressure
   * - ``second_divergence``
     - A no-majority error follows an outvote within 8 cycles.
     - top_triple_second_divergence
   * - ``release_write``
     - A member hands over a write into an enabled region in its exit release cycle.
     - none, see `Holes`_
   * - ``dissolve_write``
     - A member hands over a write into an enabled region in the cycle its group dissolves.
     - top_fw_dissolve_write_sweep

The whole corner point is ``cg_corner.corner``.

Directed tests of specified edges (``dv/tests/top_repairs.svh`` and
``dv/tests/top_exit_base.svh``) drive one rule of the specification each, with the inputs
that break it most easily, and check the pins and registers against the reference model and
against fixed expected values.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Tests
     - Rule and input
   * - top_exit_illegal_read_pair, top_exit_illegal_read_triple
     - A window read at the EXIT offset with AxSIZE 4 or AxLEN 1 gets SLVERR and is no
       EXIT arrival; the group stays LOCKED and no exit timer runs.
   * - top_exit_release_checker_early, top_exit_release_checker_late,
       top_exit_release_triple_early
     - A member is released in the cycle after its own handshake of the EXIT answer, with
       a checker's RREADY high early or low in its due cycle and a triple member taking the
       answer before member 0.
   * - top_reset_quiet_request, top_reset_owed_answer, top_reset_quiet_group
     - No valid or ready reaches a core held in warm reset, and a member's pending local
       answers are dropped at the join's reset step.
   * - top_triple_win_base_status, top_fw_win_base_write
     - An access is decoded by the WIN_BASE of its handover cycle, for a triple's STATUS read
       against a WIN_BASE write 2 to 4 cycles later and a free core's write in the firewall
       stage against a write 3 cycles before to 4 after its handover.
   * - top_exit_base_pair, top_exit_base_triple
     - A group's EXIT read is decoded with the WIN_BASE of slot 0's handover for every
       member, against a write 2 cycles before to 3 after that handover. Each member gets
       SUCCESS and the group dissolves, or, with the write before the handover, the read goes
       to the interconnect and an EXIT read at the new base succeeds.
   * - top_triple_outvote_warm_reset
     - A triple divergence judged as the owner's warm reset flushes the voted path still
       shows ERR_OUTVOTE in t+5 and isolates the member.
   * - top_cst_start_drain, top_cst_status_first_read
     - A comparator self-test START for a core called but not accepted is taken in the
       join's drain, and the first CST_STATUS read after START shows its outcome.
   * - top_tail_outvote_released
     - An exit-tail outvote lights the ports of the cores the group had in the cycle before
       the judgment only.
   * - top_err_first_rearm, top_iso_release_selftest
     - A re-arm of ERR_FIRST keeps its source, core and stamp, and ISO_RELEASE clears the
       released cores' SELFTEST_STATUS bits.

Races of the random test
========================

The random test (``top_random_*``) sets up races on purpose. A race event brings two events
into the few cycles in which their order decides the outcome, and the reference model accepts
every outcome that the specification allows. It tells them apart from what follows at the
pins: the join call on the MSIP pins, a REQUEST write's answer, or a read of CST_STATUS,
GROUP0, GROUP1, FW_STATUS or a region register. The model counts a race when it meets one, the
count is sampled in ``cg_random_race.race`` whenever it rises, and each race run fails if one
of its own races was never met. ``top_random_race_all`` draws every race event at a lower
weight and requires none.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Bin
     - Counted when
     - Tests
   * - ``cst_start``
     - A comparator self-test START is written while a join request waits to be decided, within
       three cycles of a request, as the barrier's call drops, or while a join that has decided
       has not yet shown its reset step.
     - top_random_race_cst_start
   * - ``cst_end``
     - A join request is decided while a running comparator self-test may have ended, from 670
       to 705 cycles after its start.
     - top_random_race_cst_end
   * - ``safe_forming``
     - SAFE_RELEASE ends a group while another group's drain has completed and its reset step
       has not yet shown, or within four cycles of that reset step.
     - top_random_race_safe
   * - ``trigger_exit``
     - A trigger request is decided while a group is in EXIT or has its SUCCESS answer, or
       within four cycles of a group's dissolve.
     - top_random_race_trigger
   * - ``trigger_warm``
     - A trigger request is decided within four cycles of the frame taking a platform warm
       reset request or its end.
     - top_random_race_trigger
   * - ``trigger_request``
     - A trigger request and a REQUEST write are decided together.
     - top_random_race_trigger
   * - ``warm_request``
     - The frame takes a free core's platform warm reset request while the core's REQUEST
       write waits for its answer.
     - top_random_race_warm
   * - ``isolated_owner``
     - A port owner outvoted out of its triple starts a group warm reset.
     - top_random_race_warm
   * - ``short_reset``
     - ``rst_ni`` is low at a single rising clock edge.
     - top_random_race_reset

Rollback unit
=============

The rollback unit (``pdl_rollback``) has a class-based testbench of its own in
``dv/rollback/``, run by ``make test-rollback`` as part of ``make test``. An AXI manager
model drives the locked group side with bursts of every length, size and kind, narrow and
unaligned writes, sparse strobes, device and exclusive accesses, window accesses and W
beats ahead of their AW. An interconnect model answers with random readiness and latency,
can serve a read before an older write and answers chosen writes with SLVERR or DECERR. A
pin driver gives the lock, phase and event pairs as the frame's alternating pins, with bad
codes on request, and an APB requester reads and writes the registers, or reads EPOCH in
every free cycle so that the scoreboard follows the epoch state.

The reference model is written from the unit's specification alone. It follows the epoch
state, the buffer's bytes and lines, the clean copies of each drain and the memory the
group expects, and it predicts every B and R answer, every byte of merged read data, the
drain writes, the arm and empty pairs, the integrity pair, the interrupt and every
register. Where the specification leaves the order or the cycle open (a read against a
buffered write still in flight, a read served before or after a drain write, the cycle in
which a state shows in EPOCH), the scoreboard accepts each allowed outcome. Memory is
compared with the expected image at every commit, at the end of every discard and at an
unlock. Added cycles are measured against the specification's targets and printed as
``TARGET`` lines, and a missed target fails the test.

The list runs its tests on two builds of the unit. The first has the package's defaults, 512
lines in 4 ways (128 sets) and a detection bound of 5 cycles. The second has 256 lines in one
way (256 sets) and a bound of 15 cycles, which the defines ``RB_TB_BUFFER_LINES``,
``RB_TB_BUFFER_WAYS`` and ``RB_TB_CONFIRM_CYCLES`` select. Its runs carry the suffix
``_256x1_15`` (unit_rb_overflow_256x1_15 runs unit_rb_overflow there), and a run whose suffix
does not match the geometry of its build fails at once. The model, the scoreboard and the
tests take the sets and ways from the build, and a cycle count that the specification gives
for the default bound, such as those of the commit table, moves with the bound. Every test of
the list runs on both builds except unit_rb_irrevocable_confirmed_beat_15, whose second run
would repeat unit_rb_irrevocable_confirmed_beat_256x1_15. The tests of an error event around
a COMMIT's confirmation and of a drain after a revoked write also run on a third build, with
the default buffer and a bound of one cycle (suffix ``_512x4_1``). ``make coverage`` runs
every build, each in a Verilator build of its own.

The cover points live in ``dv/rollback/tb/pdl_rb_cover.svh`` and are sampled from the
model once per cycle, for each event the model took in that cycle, with the state the
event found. ``make coverage`` runs the unit's tests under Verilator as well, after the
frame's, and fails when line or branch coverage of the unit's RTL falls under 90 percent or
when a bin below is neither hit nor listed with its reason in
``dv/rollback/coverage_holes.txt``. Points of the RTL that no test can reach would be listed
in ``dv/rollback/coverage_exclusions.txt``, which is empty. The run writes the tests that hit
each bin to ``build/coverage_rollback/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - Cover point
     - Bins
     - Tests
   * - ``rb_epoch_cover.state``
     - ``free``, ``fixed``, ``revocable``, ``commit``, ``force_drain``, ``discard``,
       ``unlock``
     - unit_rb_lock_unlock, unit_rb_irrevocable, unit_rb_discard
   * - ``rb_epoch_cover.epoch_event``
     - ``lock``, ``unlock``, ``error_event``, ``commit``, ``irrevocable``, ``overflow``,
       ``bus_error``, ``quiet`` (end of a discard), ``own_error``, ``request`` (sorted or
       sunk)
     - unit_rb_random
   * - ``rb_epoch_cover.state_event``
     - the 70 cells ``STATE_x_EVENT`` of the two points above. 25 of them are listed as
       holes: 24 cannot occur and one is reached only by a known failure (see below).
     - unit_rb_random, unit_rb_event_table, unit_rb_commit_event, unit_rb_irrevocable,
       unit_rb_overflow, unit_rb_lock_unlock, unit_rb_pin_codes, unit_rb_unlock_overflow
   * - ``rb_row_cover.review_row``
     - ``rb1_clean_merge`` (a clean copy merged over older memory data),
       ``rb2_irrevocable_first`` (an irrevocable write answered before later buffered
       writes of its ID), ``rb2_device_read_first`` (a device read answered before later
       memory reads of its ID), ``rb2_status_behind_read`` (STATUS behind an older read of
       its ID), ``rb3_empty_after_commit`` (an empty buffer after a commit),
       ``rb5_latency`` (added cycles measured)
     - unit_rb_merge_generation, unit_rb_single_id, unit_rb_latency

The cells of ``rb_epoch_cover.state_event`` that cannot occur are these, each with its
reason in the holes list. In FREE nothing is sorted, buffered or drained, so only the lock,
an error event and an own error can occur there. The lock is taken in FREE only, because a
relock during UNLOCK first reaches FREE, and the lock drop is taken once, when UNLOCK is
entered. The quiet end belongs to DISCARD. Drain B responses come only during a pass of
COMMIT, FORCE or UNLOCK, so not in FIXED, REVOCABLE or DISCARD. An overflow cannot occur in
DISCARD, where beats are sunk. A second COMMIT is not taken while the first one's answer is
pending. An overflow in COMMIT, by a beat of an earlier write taken in the cycle before the
COMMIT's handshake, is reached by unit_rb_commit_overflow only.

The directed tests follow the specification's table of epoch events and its review rows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - unit_rb_free_smoke, unit_rb_free_backpressure
     - Free port: every kind of transfer passes with no added cycle, with backpressure on
       every channel.
   * - unit_rb_free_window
     - The window is not decoded on a free port.
   * - unit_rb_free_count_hold
     - A free port with 262 writes and then 270 reads outstanding behind a slow
       interconnect: each count holds its channel at 255, and the lock selects the locked
       path only once every B and R beat has passed.
   * - unit_rb_reset_first_cycle, unit_rb_reset_traffic
     - An access presented in the first cycle after reset, and a reset in the middle of
       locked traffic, after which memory still equals the checkpoint.
   * - unit_rb_registers
     - Reset values, every field, strobes, read-only and unmapped offsets, the rollback
       vector and the cycle counter.
   * - unit_rb_buffer_merge
     - Buffered writes of every size and burst kind, read back merged, then committed.
   * - unit_rb_commit
     - Commits of 0 to 60 lines from FIXED and REVOCABLE, against the commit bound.
   * - unit_rb_window
     - STATUS and every illegal window access, at the reset base and at another base.
   * - unit_rb_discard
     - Error events in FIXED and REVOCABLE, requests sunk during the discard, and an event
       that restarts the quiet count.
   * - unit_rb_commit_event
     - An event in each cycle from the COMMIT handshake to the end of its drain.
   * - unit_rb_irrevocable
     - Device and exclusive accesses with and without dirty lines, events before and after
       the forced drain starts, and a device access held behind a commit.
   * - unit_rb_overflow
     - A full set alone, in the middle of a burst, and with an event while the beat waits.
   * - unit_rb_empty_held
     - Buffered writes presented behind a device read that forces the drain of an empty
       buffer: they are stored ahead of the drain or held, and the empty pair follows.
   * - unit_rb_commit_timing
     - The cycles of the commit table, with the interconnect always ready and each B in
       the cycle after its beat, for 0, 1, 4 and 9 lines.
   * - unit_rb_phase_code
     - A phase code of 11 or 00 followed by the alternating value counts as one event, so
       its discard lasts as long as after a plain event.
   * - unit_rb_event_table
     - The rarer cells of the event table: own errors in FIXED, COMMIT, FORCE and UNLOCK,
       overflows in FIXED and FORCE, a COMMIT met by FORCE in the same or the next cycle
       and by an unlock, an irrevocable read sorted in UNLOCK and a drain bus error in
       UNLOCK.
   * - unit_rb_irrevocable_late_event
     - An irrevocable burst whose beats were confirmed before an event but are held by
       the interconnect keeps its data.
   * - unit_rb_irrevocable_waiting_beats
     - An irrevocable burst held by the interconnect with beats in the confirmation delay
       line and in the W input register, all confirmed before an event, keeps its data.
   * - unit_rb_irrevocable_overflow
     - An irrevocable write taken while earlier buffered writes still owe beats, one of
       which overflows: the write waits for their beats and the unit does not deadlock.
   * - unit_rb_irrevocable_empty_beats
     - W beats without strobes on their way keep neither the empty pair nor an irrevocable
       read in FIXED from acting as if the buffer were empty.
   * - unit_rb_drain_slverr
     - Drain writes answered SLVERR and DECERR, the bus-error record and its re-arming.
   * - unit_rb_rollback_limit
     - ROLLBACK_LIMIT 2, 1 and 0.
   * - unit_rb_lock_unlock
     - Lock with the pass-through busy, unlock with dirty lines, unlock during a commit,
       and a lock drop in the cycle of an event.
   * - unit_rb_pin_codes
     - Bad lock and event codes and phase faults, and two own errors in one cycle.
   * - unit_rb_merge_generation
     - RB-1: a long-latency read across a commit and across forced drains (device access
       and overflow), with memory serving the read before the drain write.
   * - unit_rb_single_id
     - RB-2: one ID for an irrevocable write and later buffered writes, a held device read
       and later memory reads, and STATUS behind an outstanding read.
   * - unit_rb_latency
     - RB-5 and the targets: added cycles on every channel, throughput and the commit bound.
   * - unit_rb_ecc_single, unit_rb_ecc_double, unit_rb_ctrl_copy
     - A single and a double bit error forced on the read data of the data macro of way 0
       and column bank 0, and the irrevocable flag of the epoch controller's complement
       copy forced to disagree, at the instance paths of the specification's design part.
   * - unit_rb_random
     - Fourteen seeds of random traffic with backpressure, commits, error events at every
       phase, bad pin codes, lock and unlock, overflows and drain bus errors.
   * - unit_rb_store_at_event
     - Buffered stores still streaming when an error event comes, one event cycle per
       round, with full strobes and with a last beat that has none.
   * - unit_rb_event_in_drain
     - Events after a commit's drain started (with lines, with an empty buffer and from
       FIXED), two events in one drain, and an event in an overflow's forced drain.
   * - unit_rb_event_in_unlock
     - Events while an unlock waits for a commit's or a forced drain, and around the start
       of the unlock's own pass with reads of the drained lines outstanding.
   * - unit_rb_unlock_trickle
     - A buffered burst whose W beats trickle in as the lock drops, with an event in the
       unlock.
   * - unit_rb_overflow_release
     - A full set, a buffered burst whose first beat overflows it, and a device write, all
       before any W beat, with 0 to 3 buffered beats between the overflowing beat and the
       device write's beat: every request is answered.
   * - unit_rb_same_id_order
     - A 4-beat buffered write and a device or exclusive write of the same ID to its last
       line, a fence and a COMMIT, in FIXED and in REVOCABLE: memory keeps the later
       write's bytes.
   * - unit_rb_irrevocable_confirmed_beat, unit_rb_irrevocable_confirmed_beat_15
     - A device burst whose AW and beat 0 are taken together and whose later beats the
       group holds back, with an event in h + CONFIRM_CYCLES, for CONFIRM_CYCLES 5 and 15:
       beat 0 reaches memory, the later beats leave empty.
   * - unit_rb_free_write_count, unit_rb_free_read_count
     - 262 writes and 270 reads on a free port that answers after 600 and 700 cycles, then
       the lock: each channel is held at 255 outstanding, every response passes and the
       locked path is selected once nothing is outstanding.
   * - unit_rb_empty_strobeless
     - Single beats and a 4-beat burst without strobes, alone and with a device read 0 to 3
       cycles behind: the empty pair stays empty and the read waits for its confirmation
       only.
   * - unit_rb_status_unlock_event
     - A STATUS read waiting behind a slow read as the lock drops, then an event in UNLOCK:
       the STATUS read is answered SLVERR.
   * - unit_rb_phase_code_drain
     - A phase code of 00 or 11 in a commit's drain counts one rollback.
   * - unit_rb_read_tracker_full
     - 40 reads back to back answered after 40, 9 and 17 cycles, and 8-beat bursts: each
       read reaches the manager port in the cycle after its handshake.
   * - unit_rb_read_after_irrevocable
     - A slow read, then a device read and a normal read of other IDs, with an empty buffer
       and with a dirty line: the normal read is taken once the device read is answered.
   * - unit_rb_commit_overflow
     - A beat of an earlier write taken in the cycle before the COMMIT handshake finds its
       set full, once handed over with its AW and once held back until the COMMIT's AW is
       taken, from REVOCABLE and from FIXED. The commit drains the set without waiting for
       the beat and ends in FIXED with overflow_seen set, and the next commit takes the
       stored beat to memory.
   * - unit_rb_unlock_overflow
     - A beat owed to an AW taken before the lock drops finds its set full in UNLOCK. The
       set is drained, then the beat is stored and drained, memory holds every byte and
       the port is free again.
   * - unit_rb_drain_set_order
     - Dirty lines in both end sets, at the edges of every group of eight sets, across each
       128-set block boundary, in runs of neighbouring sets, in every way of some sets and
       at random density, written in a shuffled order and committed with the interconnect
       always ready, randomly ready or read during the drain. The drain's AWs come in
       non-decreasing set order, each dirty line once, and one line per cycle where
       nothing stalls the drain. The order of lines within one set is not checked, because
       the ports do not show the way.
   * - unit_rb_drain_refill_order
     - The same order check across a discarded full buffer refilled and committed, an error
       event after a commit's first drain write, and the forced, unlock and overflow
       drains, and a second commit while slow reads keep the last pass's clean copies.
   * - unit_rb_commit_confirm_late
     - A new store of a line whose clean copy a slow read keeps, a COMMIT right behind it
       with no fence, and an error event in h + CONFIRM_CYCLES, after the confirmation but
       before the drain can start. The drain waits for the store and writes the line with
       its bytes, the COMMIT is answered OKAY within the bound counted from the slow read's
       return, the empty pair shows not empty until the drain write, and the unit then
       discards to REVOCABLE with STATUS.count 1, COMMITS and ROLLBACKS one higher and
       memory holding the store.
   * - unit_rb_commit_confirm_two_events
     - The same with a second event three cycles later: STATUS.count 2 after the discard.
   * - unit_rb_commit_confirm_fixed
     - The same for the first commit after the lock, entered from FIXED, with a forced drain
       having made the line a clean copy. The unit arms only once the drain has started.
   * - unit_rb_commit_confirm_edge
     - The same stimulus with the event in h + CONFIRM_CYCLES - 1, the window's last
       cycle: the COMMIT is answered SLVERR, the store is dropped, and memory keeps the
       checkpoint, also after the clean copy retires and the next commit.
   * - unit_rb_commit_confirm_fenced
     - Three buffered writes, a fence and a COMMIT, with an event just after the window
       (OKAY, three drain writes, then the discard) and then in its last cycle (SLVERR, no
       drain write, memory unchanged).
   * - unit_rb_drain_after_revoked_write, unit_rb_drain_after_sunk_write
     - A store revoked by an event in its window, discarded or taken while a discard sinks,
       then a device read that forces the drain of the empty buffer. The drain-start check
       must accept that drain, because no write is left to confirm.

Holes
=====

A bin that no passing run reaches is listed with its reason in ``dv/coverage_holes.txt``,
so ``make coverage`` passes while it stays unhit and notes it once a passing run reaches
it. No bin is listed at present. The compare-code bin (``cg_error.source.cmp_code``) is hit
by top_fault_cmp_code, which forces the code pair of a pair's compare entry for a cycle,
because no pin sequence can give an entry in use an invalid code.
