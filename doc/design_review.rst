=============
Design review
=============

The plan was reviewed twice before design work (rows DR and R2), and the finished frame
was reviewed once more against its code and tests (rows R3). Each row is a case that broke
the design, with the fix and the test or run that covers it. Rows R3-6 to R3-10 were
found by the tests that the R3 review asked for. Rows FS-1 to FS-11 were found by the fault
simulation of the safety units (``make faultsim``). Row FS-12 was not found by a run. It
applies the fix of rows FS-9 to FS-11 to the answer hold of the exit, whose logic lay outside
the fault-simulated units. Rows X come from a review of the exit
redesign, in which an error judged in or before the cycle of a SUCCESS answer wins over it.
That review read the changed specification and the protocol models, worked the cases below
cycle by cycle in the specification's own cycle numbers, ran ``make model`` and the directed
tests named in the rows against the RTL from before the redesign. It did not read the RTL.
Rows X-1 to X-6 were found on the first version of the change and are settled in the
specification, row X-7 on the version that settles them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - A triple's member 0 hands over EXIT and, one cycle later, a fetch or a store under
       a credit ready. The exit succeeds and the later request stays in the voted buffer,
       so three free cores wait for a response that never comes. If the buffer counts as
       outstanding instead, EXIT and the request wait on each other until the exit timer.
     - serious
     - Holds are applied at the credit source and reach the members with their slot
       delay. Outstanding counts include the voting pipeline and buffers from handover.
       An exit with anything else outstanding is answered BUSY and software retries after
       a fence.
     - top_triple_exit_tail
   * - DR-2
     - A pair leader sends a W beat before its AW, and the AW turns out to be a window
       write answered locally. The beat has already gone to the interconnect, and every
       later write on the port carries the data of the write before it. The voted path,
       whose AW and W heads move independently, has the same fault.
     - serious
     - Each port and the voted path keep an in-order record of each AW's destination. A
       W beat is taken only once its AW is known.
     - top_group_w_before_aw, top_w_before_aw, unit_port, unit_vote_path
   * - DR-3
     - A triple on port 0 loses core 0 to an outvote. Releasing core 0 for self-test
       makes it a free core on a port that still carries the group. Its writes bypass the
       firewall or it receives the group's responses, and after a rejoin two groups share
       one port.
     - serious
     - The group's port is fixed at formation. An isolated port owner stays in warm reset
       until the group dissolves, and ISO_RELEASE is refused with PSLVERR until then.
     - top_triple_outvote_owner
   * - DR-4
     - A comparator self-test on an entry whose two cores run unrelated code sees a
       mismatch on every injected position anyway, so a cell stuck at "equal" is never
       found.
     - serious
     - Both comparator inputs come from one core during the test. A match is required on
       clean cycles and a mismatch on each injected position.
     - unit_comparator_planted, top_cst_pass (seeds 1 and 2)
   * - DR-5
     - A self-test starts on entry (2,3), then a join forms the pair {2,3}. A real
       divergence during the rest of the test goes to the self-test logic and is not
       reported.
     - serious
     - The entry's cores are left out of join snapshots while the test runs, and a start
       is refused if either core is in a group or in the running join.
     - top_cst_join, top_cst_refused
   * - DR-6
     - The platform warm-resets the owner of pair {0,2} with a read burst outstanding.
       Both members restart and receive the old beats as fetch data, identically, so no
       mismatch is raised and wrong code runs. An open write burst and the voted buffers
       behave the same.
     - serious
     - A group warm reset holds the members in reset while the port completes open bursts
       with zero strobes, sinks old responses and empties the voted buffers. The members
       are then released staggered.
     - top_group_warm_reset
   * - DR-7
     - Core 2 waits in the join barrier and the platform warm-resets it. Core 3 then joins
       and core 2, now in boot code, is locked into a group, or its boot reads wait behind
       the old JOIN answer and get a reject with a stale ID.
     - serious
     - A warm reset of a free core withdraws its held window read and drops the port's
       pending local answer unanswered.
     - top_barrier_reset
   * - DR-8
     - Warm reset clears valids but not payload registers. Two cores whose last AW
       addresses differed raise a false mismatch in the first compared cycle after every
       join.
     - serious
     - Payload and its parity are gated by the channel's valid, the same way for each
       core, before comparison and voting.
     - top_pair_stale_payload
   * - DR-9
     - The firewall's decide-and-forward cycle on a free port (magnitude compares for
       all regions, region OR, two-rail check, valid gating, output delay) needs about
       1.25 ns against about 1.12 ns available.
     - serious
     - Three-cycle firewall stage (capture, registered bound compares, decide and
       forward) with the core-side AWREADY from registered state.
     - make synth (firewall stage paths)
   * - DR-10
     - Stuck-at coverage falls to about 98 percent. A stuck write-pointer bit in a voted
       buffer loses one request and resends a stale one with good parity, a stuck push
       enable lets a request out without a majority, a single-copy firewall gate lets a
       write through, and some sequencer bits are caught only by a timer.
     - serious
     - Complement copies of voted-path pointers, occupancies and credits and of the
       sequencer's masks and reset counter. Buffer entries carry parity and their index,
       each port checks outgoing parity, and the forward is gated by both decision rails.
       Controls that can let a request out are formed from both table copies.
     - make faultsim: target met in every unit (voter 99.9 percent of all its activated
       faults, sequencer 99.4 and the others 100 percent in samples of 500), see rows FS-1 to
       FS-11
   * - DR-11
     - In a triple, member 2 diverges and member 0 diverges one cycle later. The voter
       still counts member 2, pushes member 1's request as agreed by the faulty member 2
       and isolates the port owner, so a voted request leaves without two good members
       agreeing.
     - serious
     - The voter masks a named member from the next cycle with its own register. Any
       further disagreement in a degraded triple leads to the safe state.
     - top_triple_second_divergence, unit_vote_path, formal proof of the voted output
   * - DR-12
     - The reset step takes 16 cycles and the timer minimum was also 16, so at a legal
       setting the reset timer expires on every join. An expiry after the group table
       changed, or in the exit tail, had no defined outcome.
     - minor
     - Timer minimum raised to 32. An expiry in reset, release or exit leads to the safe
       state.
     - top_timers_minimum (seeds 1 and 2)
   * - DR-13
     - Accepted JOIN reads are never answered, while the port holds further reads until
       a local answer is handed over, so the new group's first fetch waits forever.
     - minor
     - The join's reset step clears each member port's pending local answers, the JOIN read
       among them, and its hold.
     - top_pair_first_fetch
   * - DR-14
     - Software stores its context and then reads JOIN. The read overtakes the store
       inside the core, the drain treats the store as new, and the reset discards it.
     - minor
     - Software fences before JOIN and EXIT. Writes keep flowing through barrier and
       drain, and the request readys are low from the drain's completion, so nothing
       accepted is lost.
     - top_store_after_join
   * - DR-15
     - On a free port a refused AW and an allowed AW with the same ID are both inside
       the firewall stage. The allowed write goes out and its B overtakes the refusal's
       SLVERR.
     - minor
     - A pending local write answer also stops the AWs already inside the firewall stage.
     - top_fw_same_id (seeds 1 and 2)
   * - DR-16
     - The triple's exit was counted at 8 cycles with no margin.
     - minor
     - Member 0 sees responses by a bypass from the port, which brings the triple to
       about 7 cycles.
     - top_triple_join (seed 3)
   * - DR-17
     - The exit was counted from the last outstanding response, which eased the 8-cycle
       target.
     - minor
     - An exit with anything else outstanding is answered BUSY, so every accepted exit
       starts from an idle group and is counted from the last EXIT read.
     - top_pair_exit_busy (seeds 1 and 2)
   * - DR-18
     - At exit the group dissolved before the checker's copies of the leader's last
       locked outputs were compared.
     - minor
     - Members are released one by one after consuming the answer, and the group's
       compare entries stay enabled until the last release.
     - top_pair_exit_tail_divergence
   * - DR-19
     - Voted responses reached member 0 one cycle after the port.
     - minor
     - Bypass from the port to member 0.
     - top_triple_join (seed 4)
   * - R2-1
     - A request presented to the interconnect and not yet accepted is withdrawn when
       its source is reset, held, flushed or leaves the group, which breaks AXI and can
       leave a write burst half sent.
     - serious
     - Each port copies a stalled AW, AR or W beat and drives the copy from the next cycle
       until it is accepted, whatever the source does. A burst cut short by a reset is
       completed with zero-strobe beats and its B is sunk.
     - top_stall_free_reset, top_stall_mismatch, top_stall_exit_hold, top_stall_voted_flush, unit_port
   * - R2-2
     - Software writes a region's base, a group boundary copies the shadow set, and the
       limit is written after it. Until the next boundary the active region covers the
       wrong range.
     - serious
     - FW_CTRL.PENDING. The shadow set is copied only while PENDING is set, in the next
       cycle without a group or at the next boundary, and PENDING then clears. Shadow
       writes while PENDING is set get PSLVERR.
     - top_fw_pending (seeds 1 and 2), unit_firewall
   * - R2-3
     - Free and locked are both valid alternating codes on the lock pair, so a safety
       manager without the phase cannot tell them apart.
     - serious
     - The phase pair is a pin (frame_sm_phase_o). Free equals the phase pair and locked
       the inverted phase pair.
     - top_lock_decode
   * - R2-4
     - The platform warm-resets a core whose JOIN read was accepted, before the group
       forms. The outcome was undefined, and a rebooting core could be locked into the
       group.
     - serious
     - The join is abandoned, the other accepted reads are rejected, ERR_JOIN_ABANDON is
       raised and no lock indicator changes.
     - top_join_abandon
   * - R2-5
     - A faulty member 0 raises a stray ARVALID and is outvoted. If the outstanding count
       came from member 0's handshakes it stays off by one, and the exit of members 1 and
       2 is refused forever or succeeds with a transaction still open.
     - serious
     - The voted path counts outstanding transactions from voted pushes to port
       completions. Each member's handshake bits travel with its bundle through the
       compare pipeline, and a masked member's bits are ignored.
     - top_triple_outvote_member0_exit, unit_vote_path
   * - R3-1
     - A triple exits and its port owner is released first, while members 1 and 2 stay
       live for one and two more cycles. The free owner issues a read or write at once and
       the interconnect answers with zero latency. The voted R and B buffers took every
       beat of that port until the group dissolved, so the free core's beats became voted
       entries, kept the voted path busy and could reach a live member's view.
     - serious
     - The sequencer's voted-path controls carry ``port_free``, decoded with the port mode
       and patched with the releases of the registered R handshakes. From the owner's
       release cycle the voted path takes no R or B beat and no ready from that port. No
       latency is added.
     - unit_vote_path (released_port_lag0, released_port_lag4), assertion
       a_response_from_group_port, top_owner_release_read_port0/1,
       top_owner_release_write_port0/1 (these pass with and without the fix, because the stray
       entries do not reach the pins with the sequencer's own release timing)
   * - R3-2
     - Every top-level test was directed, so orderings that no test author thought of were
       never run.
     - serious
     - top_random_regroup draws joins from APB, REQUEST and the trigger, exits, lone and
       stray window reads, divergences, isolation and rejoin, safe states, warm resets,
       firewall and timer settings and backpressure from the model's state, on fixed
       seeds of about 16,500 cycles each. It found R3-10.
     - top_random_regroup (seeds 1 to 8)
   * - R3-3
     - Timer expiries of the exit, reset and release steps, same-cycle join requests,
       FIXED and WRAP bursts and the integrity errors that need an internal fault had no
       top-level test.
     - serious
     - Top-level tests added. The integrity errors are raised by forcing one internal net
       from the testbench, as in the fault injection of "A Reconfigurable Generic Dual-Core
       Architecture" (section on fault injection), with the bound checkers turned off while
       the fault is forced. The exit timer test found R3-6.
     - top_timer_exit, top_timer_reset, top_timer_release,
       top_join_contention, top_bursts, top_fault_*
   * - R3-4
     - Corner-case tests drove stimulus meant to land on one cycle without checking that it
       did, and the second divergence was tested only in a full triple.
     - minor
     - Each corner-case test fails unless its event is seen at the pins, sweeping the offset
       where one cycle is hard to hit. A second divergence in a triple already degraded to
       two voting members is added.
     - top_fw_dissolve_write, top_pair_release_interrupt, top_pair_drain_backpressure,
       top_triple_second_divergence, top_pair_lone_join, top_pair_stray_exit,
       top_triple_degraded_second_divergence
   * - R3-5
     - The sequencer unit testbenches, the APB tasks of the register, firewall, error and
       observer testbenches and the formal simulation harnesses repeated each other.
     - minor
     - Shared harness includes in ``dv/unit/common/`` and a shared clock module and package
       in ``formal/sim/``.
     - make test, make -C formal sim
   * - R3-6
     - A pair's EXIT reads wait behind a slow read. The sequencer decided BUSY at the last
       EXIT handshake and returned the group to LOCKED at once, while the answer left the
       port only after the slow read, so the exit timer never ran.
     - serious
     - A waiting bit per group, held in both sequencer copies, keeps the group in EXIT with
       its timer running until the answer has left the port.
     - top_timer_exit, unit_sequencer_cases (test_busy_answer_waits)
   * - R3-7
     - A triple member's outputs in the last cycles before its release were judged by the
       voter with the live members of the judging cycle, after the member had been
       released, so they were not voted, and the error unit reported what the compare found
       as ERR_MISMATCH. In a triple degraded to slots 0 and 1 the answer-cycle outputs met at
       the compare after the group had dissolved and were not compared at all.
     - serious
     - The voter judges slot k with its live bit, core and activity delayed 4-k cycles, in
       both selection copies. The error unit classifies an entry by the group members of the
       compared cycle. The sequencer keeps the entry of a degraded triple of slots 0 and 1
       enabled for one cycle after the dissolve.
     - top_tail_pair, top_tail_triple_port0/1, top_tail_degraded_slots12,
       top_tail_degraded_slots01, unit_vote_path (tail cases), unit_error,
       unit_sequencer_cases (test_degraded_exit_compare)
   * - R3-8
     - In a triple's exit tail the slot-1 member's output of the cycle it took the EXIT
       answer reached the compare in its release cycle, when its deskew tap had already
       moved, so that output was compared with nobody.
     - serious
     - The deskew keeps a core's slot-1 tap for the one cycle it moves to slot 0, and the
       sequencer enables the member's entries in that cycle.
     - top_tail_triple_port0/1, unit_sequencer (test_triple_exit)
   * - R3-9
     - Synthesis showed -183 ps from the platform warm reset request through the
       sequencer's window answers into the port units.
     - minor
     - The request is registered at the frame boundary, so a warm reset starts one cycle
       later (specified under Resets). Later timing work split the sequencer's late
       handshakes from its decode.
     - make synth, top_reset_warm, top_group_warm_reset, top_barrier_reset
   * - R3-10
     - The random test found five faults. A HEARTBEAT write did not restart the heartbeat
       count. ERR_FIRST of a no-majority named the outvoted port owner. A free core's write
       handed over in the cycle of a firewall copy was decided by the old set, because the
       copy came a cycle late, and a write held in a stalled firewall stage was decided by
       the new set. A pair's SUCCESS exit answer was given in the cycle after a mismatch and
       released the leader.
     - serious
     - The register block gives the observer a restart pulse on every HEARTBEAT write. The
       first-error record names the lowest member still voting. The copy is made at the end
       of the cycle after the PENDING write, and each firewall stage keeps the bound
       comparisons of the cycle after handover with the address. The exit-answer case is
       not fixed; after the other fixes its seed no longer reaches it (README known issues).
     - top_random_heartbeat, top_random_no_majority_core, top_random_fw_copy,
       top_random_fw_stage, top_random_exit_error, unit_observer, unit_regs, unit_error,
       unit_firewall
   * - FS-1
     - A shadow-set bit stuck at the firewall's input is copied into the active set with a
       parity formed from the faulty bit, so a free port's write is allowed or refused
       wrongly with no error.
     - serious
     - The register block forms each region's parity when software writes it and passes
       it with the shadow set. The firewall copies that parity into the active set instead
       of forming it, and the existing check raises ERR_FW_PARITY.
     - top_fwp_shadow_input, unit_firewall, unit_regs
   * - FS-2
     - A fault in a firewall stage's payload registers or output changes the stage output
       long before the AW is taken. The port checked the parity only on the handshake, 5 to
       4,228 cycles after the first deviation.
     - serious
     - The port checks the stage's output payload against its parity in every cycle and
       raises ERR_PAR_PORT. The decide slot holds only handed-over AWs or its reset value,
       so an idle cycle cannot fire the check.
     - top_fwp_stage_payload, unit_port
   * - FS-3
     - A stuck bit of the active set at a stage input, a stuck valid flag or load enable, or
       a reset pin stuck active in a stage changes or stops a free port's write with no
       error, because both decision copies read the same set input and the same control.
     - serious
     - Each stage checks the set's parity where its copies read it (ERR_FW_PARITY on the
       port's core). Each decision copy holds its own stage control, the second in
       complement form, and the window bit travels twice. The stage compares both pairs in
       every cycle, and the port compares its count of AWs in the stage with the stage's
       busy flag (ERR_FW_COPY on the port's core).
     - top_fwp_stage_set, top_fwp_stage_control, unit_firewall, unit_port
   * - FS-4
     - Stuck-at faults inside a compare entry that is not enabled change its outputs from
       the first cycle out of reset, but nothing looked at an entry before a group enabled
       it. Nine of the 80 sampled compare-matrix faults were caught only when a pair first
       used entry 0, far beyond the detection bound counted from that first change
       (``make faultsim``).
     - serious
     - An entry that is not enabled compares its first core with itself, so its code is
       always the healthy pair. The error unit checks the unregistered and registered
       outputs of every such entry, skips the entry under a comparator self-test while its
       pattern is in the pipeline, and raises ERR_CMP_SELFTEST on the entry's cores, which
       is reported only.
     - top_cmp_idle, unit_comparator (idle_entries), unit_error, ``detect.idle`` (k-induction,
       depth 2), make mutants (M39, M40)
   * - FS-5
     - ``make faultsim`` found a stuck STATUS output bit of the sequencer that changed a
       core's window answer with no error. The window answers, the STATUS words and most
       datapath controls are driven from table copy A alone, and the copy check compared
       the copies' state, controls and decisions but not the nets that leave the unit, so
       a stuck output net or a stuck gate after the compare went unseen.
     - serious
     - Every output is compared after its last gate against the same output formed from
       copy B, in a tree kept apart in synthesis so that it is not dropped as implied by
       the state compare. A mismatch raises ERR_CTRL_COPY. Output bits that are constant
       (the reserved STATUS bits, the core index, the unused answer data bits) are not
       covered, see FS-8.
     - unit_sequencer (test_output_copy), top_seq_output_answer, top_seq_output_status
   * - FS-6
     - ``make faultsim`` found a stuck window request bit at the sequencer's input that
       changed a core's window answer with no error. Both table copies read the same
       request, so they stayed equal.
     - serious
     - Each port sends the even parity of its window request, and the sequencer raises
       ERR_CTRL_COPY when a request and its parity disagree.
     - unit_sequencer (test_request_parity), top_seq_request_parity
   * - FS-7
     - The copy check took the pulses, error flags and answers out of the event word by
       fixed offsets that held only for the field order of the event type.
     - minor
     - The pairs are formed from the named fields, with widths taken by ``$bits``.
     - unit_sequencer (test_copy_error, test_output_copy)
   * - FS-8
     - In the netlist that ``make faultsim`` synthesizes for the sequencer alone, about 480
       output bits (the reserved STATUS bits, the core index of each STATUS word and the
       unused data bits of the window answers) are tie cells driven out through buffers.
       A stuck buffer changes a STATUS read or an answer, and no compare inside the
       sequencer can see it, because synthesis folds a compare of two constants away.
     - minor
     - The STATUS words, their constant bits included, are checked at the ports against a
       parity formed from copy B (FS-11). The unused data bits of the window answers are
       still unchecked. They could be left out of the sequencer's outputs and formed by the
       port, where the frame's own synthesis folds them into the read data.
     - unit_port (control parity) and make faultsim, for the STATUS part only
   * - FS-9
     - ``make faultsim`` found seven voter faults that changed the ports with no error in
       time. The outvote flags, the naming of the outvoted member and the no-majority flag
       were formed once, from the true selection copy after its rail check, and the push
       left through one AND gate of both copies' pushes. A stuck flag or gate input dropped
       an error or a voted request.
     - serious
     - The complement selection copy forms its own push, selection and outvote, no-majority
       and live masks, and the voter sends them beside the true ones. The voted path pushes
       only when both push rails say so, and raises ERR_CTRL_COPY when the push or the
       selection rails are not complementary. The error unit checks each mask against its
       complement in every cycle and raises ERR_CTRL_COPY on the cores where they are not,
       one cycle after the flag would have reached the pins.
     - unit_vote_path (rails), unit_error (voter rails), top_voter_rail_push,
       top_voter_rail_select, top_voter_rail_outvote, make mutants (M46)
   * - FS-10
     - Both selection copies of the voter read the same vote controls, so a stuck control
       bit (``make faultsim`` found a slot's core and the active flag) was common to both
       and passed the rail check. Two of the three were caught 18 and 19 cycles after they
       first changed the voter's outputs.
     - serious
     - The sequencer sends the vote controls a second time, from copy B in complement form.
       The complement selection copy reads them, and the voter's rail check compares the two
       control words in every cycle, so a stuck bit on either side is flagged in the cycle
       it differs.
     - unit_vote_path (rails), unit_sequencer (test_reader_rails), top_voter_rail_control
   * - FS-11
     - Two port hold bits and port 0's locked STATUS bit, stuck on the branch from the
       sequencer output's last gate to the port, changed a core's response or STATUS read
       with no error. The output compare (FS-5) reads each output net ahead of that branch.
     - serious
     - The sequencer sends each port the parity of its controls and STATUS word, formed from
       copy B. The port compares it with what it reads in every cycle and raises
       ERR_CTRL_COPY on its core one cycle later.
     - unit_port (control parity), unit_sequencer (test_reader_rails), top_seq_port_hold,
       top_seq_port_locked
   * - FS-12
     - The hold that keeps a group's local read answer back after an error judged in the
       decision cycle of a SUCCESS exit answer was formed once in the error unit, from one
       reaction of the flags of that cycle, and reached each port as one net. A stuck-at-0 on
       that net, on its branch into a port or on a gate of the reaction let the pair leader or
       the voted response buffer take SUCCESS after the error was judged, with no error for
       the stuck net itself.
     - serious
     - The answer gate is a unit of its own and forms the hold twice. The complement form
       reads the unit flags before the error unit registers them, the voter's complement
       flags, the compare pairs and a complement table that the sequencer sends from copy B,
       so the two forms share no gate and no input net. Each port holds the answer when
       either rail asks and raises ERR_CTRL_COPY on its core one cycle after the rails agree.
       The isolation hold that keeps an outvoted member in the exit tail is formed by both
       forms as well. The sequencer's two table copies read one rail each, and its copy
       check compares the rails in every cycle, because a 60-fault sample of the gate
       (``make faultsim``) found stuck isolation hold nets that were caught only when an exit
       read them, thousands of cycles later. A bound checker asserts that both pairs of rails
       are complementary in every cycle.
     - unit_error (answer gate rails), unit_port (answer hold rails), unit_sequencer
       (test_exit_hold_rails), top_exit_hold_true_stuck0/1, top_exit_hold_comp_stuck0/1,
       make faultsim (unit error_gate, null replays and a 60-fault sample so far)
   * - X-1
     - A pair leader holds RREADY low when the SUCCESS answer of its exit is presented in
       cycle p and raises it in a > p, so the answer is decided in a. The leader drives a
       divergence in p-1, judged in p+2. The rule lets the error win, so the port must not
       hand the beat over in a, but AXI does not let it withdraw a beat presented since p.
       The RTL before the redesign keeps the beat, and the leader takes SUCCESS after the
       judgment (presented in 594, judged in 596, taken in 598), which the changed
       specification forbids.
     - serious
     - The decision cycle a is now the first cycle in which the SUCCESS beat is presented
       (to the leader in a pair, to the voted response buffer in a triple). A beat presented
       before a judgment stays presented until taken, and an error judged after a follows
       the exit tail. With RREADY high nothing changes.
     - top_exit_leader_rready
   * - X-2
     - Full triple, member 2 outvoted by a judgment in cycle a or a-1. Members 0 and 1
       take the answer in a and a+1 and are released by a+2, where the group dissolves at
       the last of their releases. The isolation of member 2 may take effect as late as
       a+4 (its warm reset rises within 3 cycles of the pins). In between, core 2 is
       neither a member, released nor isolated. The reaction then finds no member, and core
       2 runs free with an EXIT read that is never answered. Member 0 or 1 outvoted in a
       leaves the same gap before member 2's release in a+3.
     - serious
     - The group now dissolves at the later of the other members' last release and the
       isolation taking effect, so the outvoted core is a member until it is isolated. It
       may still take the answer in its usual cycle, but is not released. Both protocol
       models find the gap with the first rule and keep the settled one.
     - top_exit_outvote_decision_slot0, top_exit_outvote_decision_slot2, make model
       (join_protocol and seq_pipeline dissolve checks)
   * - X-3
     - The frame sees the owner's platform warm reset request in cycle a, the cycle the
       SUCCESS beat is handed over. The group is still in EXIT in a, so a group warm reset
       starts, while "after a SUCCESS answer no group warm reset starts". Either the
       members are held and restarted at the owner's vector, or the leader is released in
       a+1 and then reset as a free core. The specification gives no order.
     - minor
     - Settled with a row in the contention table: a request seen in a-1 or earlier starts
       the group warm reset and the beat is never presented, one seen from a on is acted on
       after the owner's release.
     - top_exit_owner_reset (checks that each offset ends one way or the other and that
       the outcome changes once, not at which offset; the RTL before the redesign resets
       the group for a request raised two cycles before the handshake and lets the exit win
       from one cycle before, where the reference model still expects the reset)
   * - X-4
     - TIMER_EXIT at its minimum of 32. A pair's EXIT reads wait behind a read of 27
       cycles, BUSY is handed over in b and the leader retries in b+1. The group stays in
       EXIT, so the exit timer runs on from the first attempt and expires while the retried
       exit completes. Reproduced on the RTL before the redesign, which already keeps such a
       group in EXIT: first EXIT read in 295, BUSY taken in 323, retry in 324, checker
       released in 330, ERR_TIMER_EXIT on the availability pins in 331, although the wait
       was shorter than the limit and software followed its contract.
     - minor
     - The group is now shown LOCKED in b+2 in every case, and a retry that has arrived
       returns it to EXIT from b+3 with a fresh exit timer.
     - top_exit_busy_retry_timer
   * - X-5
     - The specification says a BUSY answer clears the arrival bits in the cycle after it
       is given, before its R beat can reach any member, but gives the cycle in which an
       answer is given only for SUCCESS (its handshake). If BUSY is also given in its
       handshake cycle b, the clear in b+1 meets the leader's retry in b+1, and the text
       does not say that the retry wins.
     - minor
     - The code is now chosen in the cycle all live members have arrived with the read
       pending, at least one cycle before the beat is presented, and the arrival bits clear
       in the cycle after, as both protocol models do.
     - make model (seq_pipeline retry check), top_exit_busy_retry_timer (the retry in b+1
       is counted)
   * - X-6
     - The last unreleased member of a full triple is outvoted after the other two were
       released, and the group dissolves when the isolation takes effect. The exit tail
       calls this a group boundary, but the firewall's list of boundaries does not, and the
       heartbeat does not say whether it counts as a completed exit. A reader of the
       firewall section makes a pending copy in the cycle after the dissolve instead.
     - minor
     - The firewall's list of boundaries now holds the isolation dissolve, and it counts as
       a completed exit for the heartbeat.
     - top_exit_outvote_last_member (isolation and dissolve only, not the boundary)
   * - X-7
     - Pair of cores 1 and 3. The SUCCESS code is chosen in t+2, when the checker's EXIT read
       arrives and nothing is outstanding, and the beat is presented to the leader in
       a = t+3. "After a SUCCESS answer the group's request readys are low" does not say
       whether from the code's cycle or from a+1, and only AR waits behind the pending EXIT
       read. If AWREADY is high in t+3, a store the leader hands over there is outstanding
       after a SUCCESS answer. Its B reaches port 1 in t+5 at the earliest and the leader,
       free from t+4, takes it. The checker hands over the same AW in t+5 but is released in
       t+6, before the B reaches it through its two-cycle delay, so its write never
       completes.
     - minor
     - Fixed. No request is taken between the code and the beat, and the specification
       gives the cycles. A pair's port takes no AR or AW while its EXIT read waits there,
       which covers the code's cycle. In a triple a handover by member 0 in the code's cycle
       is busy at once, so the code is BUSY. After a SUCCESS code in c the request readys
       are low from c+1 in slot-0 time until each member's release, and a late request is
       taken at the member's own port. The RTL already held them so. Only request readys
       are held, so the pair exit (4 cycles) and the triple exit (8) stay as measured. The
       software contract is unchanged, because a late request only waits for the release.
     - top_exit_late_store (a store 1 to 5 cycles behind a pair's EXIT read and 1 to 9
       behind a triple's must complete at every member, and must not be taken from the
       cycle after the pair's last EXIT read, or from the cycle before a triple member's
       answer, up to that answer)

Rollback unit
=============

The plan of the checkpoint and rollback unit was reviewed before design work, as the frame's
was. Each row is a case that broke the plan, with the fix now in the rollback unit's
specification and the test or run that will cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - RB-1
     - An armed epoch buffers X=1 over memory's 0. A read of X goes to memory, then a store
       overflows its set and the forced drain writes X and frees the line. Memory serves
       the older read first, because AXI orders no read against a write, and returns 0.
       The merge finds no line, and both cores load 0 with no error. A commit with a
       prefetch outstanding fails the same way.
     - serious
     - A drained line stays as a clean copy for merges until every read issued before its
       drain write's B has returned. Each tracked read carries a drain generation, a clean
       copy is merged only into reads of its generation or older, and a write that needs
       its way waits for it to retire.
     - unit_rb_merge_generation (a long-latency read across a commit and across a forced
       drain, memory serving the read before the drain write), formal_rb_merge_rule
   * - RB-2
     - One ID for all traffic. An irrevocable UART store goes out, a later buffered stack
       store gets the unit's B first, and the core takes it for the UART's. A held device
       read is overtaken by a later memory read of the same ID, and a STATUS read is
       answered before an older read of the same ID. Both cores see the same swap, so no
       comparator catches it.
     - serious
     - The frame's local-answer rule. A local answer of a kind is given only with nothing
       of that kind outstanding at the manager port, and requests of a kind are held while
       an irrevocable access or a window access of that kind is pending. Buffered writes'
       B responses leave in AW order behind older irrevocable and window writes.
     - unit_rb_single_id (irrevocable write then buffered writes, held device read then
       memory reads, STATUS behind an outstanding read), top_rb_single_id,
       formal_rb_axi_order (each request answered once, same-ID order kept)
   * - RB-3
     - Pair {1,3} on port 1 exits with X buffered. The frame answers SUCCESS, because
       nothing is outstanding at its port, core 3 is released onto port 3, and it reads X
       from memory before unit 1 has drained it.
     - serious
     - A dual-rail empty pair per port from the unit. The frame answers SUCCESS only while
       it shows empty, otherwise BUSY, and software commits and retries.
     - top_rb_exit_busy (exit with a non-empty buffer gets BUSY, then commit, retry,
       SUCCESS, and the member's first read after the exit sees its own store)
   * - RB-4
     - A full triple on port 0. Member 2 is outvoted and isolated and the group runs on,
       but the error event (the group's integrity error) discards Y and Z whose B was
       already given, so the voted pair reads stale memory and the next commit loses
       them. An error that is only reported does the same.
     - serious
     - The error event fires only for an error whose reaction for the port's group is the
       safe state or recovery, decoded from the registered group table as the reaction
       is.
     - top_rb_outvote_kept (outvote in a full triple with buffered lines, kept and
       committed), top_rb_reported_kept (a reported-only error on a locked port, buffer
       kept), top_rb_pair_recover (a pair mismatch, discarded and recovered)
   * - RB-5
     - With the unit behind the frame, a 0-cycle read bypass needs a tracker select, a
       beat-address add, tag selects and compares (about 1.8 ns) on top of the frame's
       660 ps feed-through, and the unit's window and sort decode sit in series on AR and
       AW. Each block closes alone, the port does not.
     - serious
     - Timing is budgeted per port for the frame and the unit together. On a free port the
       unit's same-cycle logic is a registered-select mux and a ready gate. On a locked
       port requests and R beats are registered in the unit (at most 1 added cycle on
       requests, at most 3 on read data).
     - make synth of the frame with four units under the frame's SDC at 600 MHz, slow
       corner, no negative slack; unit_rb_latency and top_rb_latency (added cycles
       measured)
