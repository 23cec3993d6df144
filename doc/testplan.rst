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
known holes are repeated in `Holes`_.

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

Holes
=====

A bin that no passing run reaches is listed with its reason in ``dv/coverage_holes.txt``,
so ``make coverage`` passes while it stays unhit and notes it once a passing run reaches
it. No bin is listed at present. The compare-code bin (``cg_error.source.cmp_code``) is hit
by top_fault_cmp_code, which forces the code pair of a pair's compare entry for a cycle,
because no pin sequence can give an entry in use an invalid code.
