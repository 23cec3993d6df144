===========================================
Porpoise-DCLS checkpoint and rollback unit
===========================================

The design
==========

The rollback unit (top module ``pdl_rollback``) sits on one AXI4 port between a lockstep
checker and the interconnect. It lets a lockstep pair that diverges through a transient
fault return to its last checkpoint and run on, without a frame reset or a safe state. The
cores are black boxes, so the unit cannot save their registers. It keeps memory
recoverable instead and leaves the registers to software.

While the port is locked, the pair's writes to modifiable memory are held in the unit's
epoch buffer and reach memory only when software commits a checkpoint. Reads pass to the
interconnect and leave with the buffered bytes merged in. On an error event of the group
the buffer is discarded, so memory still equals the last checkpoint. If the unit was armed,
the checker restarts the members at the unit's rollback vector, and the restore code
reloads the registers that software stored in its checkpoint area. A write of a group that
diverges never reaches memory, with or without recovery. This containment is what the unit
guarantees.

The price is that the pair's own writes become visible to other managers only at a commit.
Other managers' writes are visible to the pair at once.

A free port passes through the unit with no added cycle. The unit's window, its buffer and
its merge are used only while the port is locked.

This document specifies what is seen at the ports and registers, so that a reference model
and the tests can be built without reading the RTL. The second part, `Design`_, gives the
pipeline of each unit. Where the RTL and this document disagree, this document decides
which one is fixed.

.. code-block:: text

                                      pdl_rollback
               +-------------------------------------------------------------+
   checker     |                                                             |  interconnect
   requests ---+-> pdl_rb_front ------------------------------------------+--+-> requests
               |   (pass-through select, sort, window, W routing,         |  |
               |    confirmation delay line, local answers)               |  |
               |      |  stores          ^ merged R      ^ drain AW, W    |  |
               |      v                  |               |                |  |
               |   pdl_rb_buffer <--- pdl_rb_merge    pdl_rb_drain        |  |
               |   (tags, masks,      (read tracker,  (commit, forced,    |  |
               |    16 x pdl_rb_ram)   generations)    unlock drains)     |  |
               |                         ^ R                              |  |
   checker     |                         +--------------------------------+--+-- responses
   responses <-+-- pdl_rb_front                                              |
               |                                                             |
               |   pdl_rb_epoch (states, arm, empty, pins)   pdl_rb_regs     |
               +-----^--------------------------^--------------------^-------+
                     |                          |                    |
         lock, phase, error event,        safety manager           APB
         arm, empty, rollback vector      pins, interrupt

Clock and reset
===============

The unit has one clock, ``clk_i`` (600 MHz, 1,667 ps, the frame's clock), and one reset,
``rst_ni`` (active low, asserted asynchronously, released synchronously). The APB slave
runs on the same clock and reset. All inputs are synchronous and sampled at the rising
edge of ``clk_i``.

Ports
=====

A dual-rail pin is ``logic [1:0]`` with rail [1] the true rail and rail [0] the complement
rail, as in the frame. The AXI and APB types come from ``pdl_pkg`` and are the frame's.

.. list-table:: Ports of pdl_rollback
   :header-rows: 1
   :widths: 24 6 18 8 44

   * - Port
     - Dir
     - Type
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - ``logic``
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - ``logic``
     - 1
     - Unit reset, see `Reset`_.
   * - ``frame_rb_req_i``
     - in
     - ``axi_req_t``
     - 300
     - AXI4 manager signals of the group side (the frame's port output): AW, W, AR,
       RREADY, BREADY.
   * - ``rb_frame_rsp_o``
     - out
     - ``axi_rsp_t``
     - 150
     - AXI4 subordinate signals toward the group side: AWREADY, WREADY, ARREADY, R, B.
   * - ``rb_port_req_o``
     - out
     - ``axi_req_t``
     - 300
     - AXI4 manager signals toward the interconnect.
   * - ``port_rb_rsp_i``
     - in
     - ``axi_rsp_t``
     - 150
     - Interconnect responses.
   * - ``frame_rb_lock_i``
     - in
     - ``logic [1:0]``
     - 2
     - Lock pair of the port, as the frame's lock pins give it. See `Pin encodings`_.
   * - ``frame_rb_phase_i``
     - in
     - ``logic [1:0]``
     - 2
     - The frame's phase reference pair, used to decode the lock and event pairs.
   * - ``frame_rb_event_i``
     - in
     - ``logic [1:0]``
     - 2
     - Error-event pair of the port's group. Alternating, not sticky: one cycle of event
       code per error.
   * - ``rb_frame_arm_o``
     - out
     - ``logic [1:0]``
     - 2
     - Arm pair. Flop outputs.
   * - ``rb_frame_empty_o``
     - out
     - ``logic [1:0]``
     - 2
     - Empty pair. Flop outputs.
   * - ``rb_frame_vector_o``
     - out
     - ``axi_addr_t``
     - 40
     - Rollback vector, from VECTOR_LO and VECTOR_HI. Quasi-static flop outputs.
   * - ``rb_plat_irq_o``
     - out
     - ``logic``
     - 1
     - Interrupt, active high, level. Flop output.
   * - ``rb_sm_integrity_o``
     - out
     - ``logic [1:0]``
     - 2
     - The unit's integrity pair to the safety manager. Flop outputs.
   * - ``rb_sm_phase_o``
     - out
     - ``logic [1:0]``
     - 2
     - The unit's phase reference pair. Flop outputs.
   * - ``apb_rb_req_i``
     - in
     - ``apb_req_t``
     - 54
     - APB4 requester signals.
   * - ``rb_apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - 34
     - PRDATA, PREADY and PSLVERR. Combinational from the request and register state.

Pin encodings
-------------

The unit keeps a phase bit of its own. It is 0 during reset and toggles in every cycle
after ``rst_ni`` is released, and ``rb_sm_phase_o`` is {phase, ~phase}. The integrity pair
equals the unit's phase pair while the unit is healthy and is 00 while any bit of
ERR_STATUS is set. During reset both pairs are 01.

The lock and error-event inputs are alternating pairs decoded against the frame's phase
pair of the same cycle, so the unit samples all three pairs together.

.. list-table:: Input pairs
   :header-rows: 1
   :widths: 22 26 52

   * - Pair
     - Value
     - Meaning
   * - ``frame_rb_phase_i``
     - 01 or 10, the other one in the next cycle
     - Healthy. Anything else (00, 11, or the same value in two cycles in a row) is a
       phase error: RB_ERR_PHASE, the decoded lock keeps its last value and the cycle
       counts as an error event.
   * - ``frame_rb_lock_i``
     - equal to the phase pair
     - Free.
   * -
     - inverted phase pair
     - Locked.
   * -
     - 00 or 11
     - RB_ERR_LOCK_CODE. The decoded lock keeps its last value.
   * - ``frame_rb_event_i``
     - equal to the phase pair
     - No event.
   * -
     - inverted phase pair
     - Error event of the group.
   * -
     - 00 or 11
     - RB_ERR_EVENT_CODE, and the cycle counts as an error event.

A bad event code counts as an event because discarding keeps containment: a lost epoch is
reported by the integrity pair, while a diverged write that reaches memory is not.

The arm and empty outputs are static dual-rail pairs, driven from the two control copies of
the epoch controller (rail [1] from the true copy, rail [0] from the complement copy).

.. list-table:: Output pairs
   :header-rows: 1
   :widths: 22 12 66

   * - Pair
     - Value
     - Meaning
   * - ``rb_frame_arm_o``
     - 10
     - Armed (see `Arming`_).
   * -
     - 01
     - Not armed. Also the value during reset.
   * - ``rb_frame_empty_o``
     - 10
     - Empty: no dirty line, no drain running, no W beat with strobes of a buffered write
       taken and not yet stored. Also the value during reset.
   * -
     - 01
     - Not empty.

A reader treats 00 or 11 on either pair as not armed or not empty, and as a fault of the
unit.

Parameters
==========

.. list-table:: Parameters of pdl_rollback
   :header-rows: 1
   :widths: 22 10 68

   * - Parameter
     - Default
     - Meaning
   * - ``CONFIRM_CYCLES``
     - 5
     - The checker's detection bound in cycles, 1 to 15. With the frame's pairs a
       divergence in cycle t shows on the event pair in t+4, so a request whose handshake
       at the unit is in cycle h can be revoked by an event up to h+4.
   * - ``BUFFER_LINES``
     - 512
     - Lines of the epoch buffer. A line holds 16 bytes, the data width.
   * - ``BUFFER_WAYS``
     - 4
     - Ways. BUFFER_LINES / BUFFER_WAYS (the number of sets) must be a power of two and a
       multiple of 128, the depth of one data macro, because the set is taken from address
       bits. With more than 128 sets each way has one macro row and one flop array per 128
       sets.

The package ``pdl_rb_pkg`` also fixes ``RB_ARM_SETTLE_CYCLES`` (4), ``RB_QUIET_CYCLES``
(8), the read tracker depth ``RB_TRACK_DEPTH`` (16) and the drain ID ``RB_DRAIN_ID``
(0x3F). With the defaults the buffer holds 8 KiB in 128 sets. A line address is address
bits 39:4, the set is bits 10:4 and the tag bits 39:11 (29 bits).

Free port
=========

While the port is free, every signal passes through the unit through one 2:1 select whose
select is a register, and the readys toward the group and the valids toward the
interconnect are gated by one registered hold bit. No added cycle, no sorting, no window
decode, no parity. The unit counts the transactions outstanding on the pass-through (reads
until the last R beat, writes until the B, and W bursts partly passed), only to know when it
may switch paths. Each count holds 255 transactions, and a channel whose count is full is
held until one of them ends. A frame port allows 16, so this never shows behind the frame.

When the decoded lock turns to locked, the hold bit is set. Hold takes effect on a channel
once a transfer already presented there has been accepted, so no valid toward the
interconnect is ever withdrawn. The hold never splits a write: the remaining beats of a W
burst partly passed, the beats owed to an AW already passed and the AW of a W burst passed
ahead of it still pass, except that a full write count holds that AW. When nothing is
outstanding on the pass-through, the unit selects its locked path and the epoch becomes
FIXED. The held requests then enter the locked path. With the frame nothing is outstanding
at a join, because the join's drain emptied the port, so the switch takes two cycles after
the lock pins change.

Locked port
===========

Sorting
-------

From the cycle the locked path is selected until the port is free again, the unit takes
every request into its own registers and sorts it in the next cycle. AxCACHE[1] set means
modifiable, AxLOCK set means exclusive.

.. list-table:: Request sorting on a locked port
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Handling
   * - Any access whose address lies in the unit's window
     - Answered by the unit (see `Window`_). Checked first, whatever its attributes.
   * - Write, modifiable, not exclusive
     - Buffered: each W beat is stored in the epoch buffer, the bytes its strobes select.
       The unit answers B OKAY once the last beat is stored. A beat with no strobe set
       stores nothing and allocates no line, and if it is the last beat, the B waits
       until the write's earlier beats are stored.
   * - Read, modifiable, not exclusive
     - Passed to the interconnect and tracked. Each returned R beat leaves with the bytes
       that the epoch buffer holds for its line in place of the returned ones (read
       merge).
   * - Any non-modifiable (device) access, any exclusive access
     - Irrevocable: the unit disarms, drains the buffer (see `Forced drain`_), holds the
       access until it is confirmed and then passes it. The epoch is no longer
       revocable.

The request reaches the interconnect in the cycle after its handshake at the earliest (one
added cycle). A passed read that the interconnect does not accept stays presented.

Each W beat of a burst belongs to exactly one line, because a beat never spans more than
the 16-byte data width. The beat address follows AxBURST, AxSIZE and AxLEN, and a burst
never crosses 4 KiB.

W routing
---------

AXI lets a W beat arrive before its AW. The unit takes a W beat only once its AW is known,
that is, taken in an earlier cycle or in the same cycle, and WREADY is low until then. The
unit keeps the destination of each taken AW in order (buffer, irrevocable, window, sink) and
routes each beat by it. At most 8 AWs wait for their W beats (``RB_ROUTE_DEPTH``) and at
most 8 writes wait for their B (``RB_BQUEUE_DEPTH``). AWREADY is low when either is full.
Both counts include the AWs taken but not yet sorted, and because every write waits for its
B at least as long as for its beats, the unit keeps one count of the writes taken and not
yet answered.

Confirmation
------------

A request whose handshake at the unit is in cycle h is confirmed if no error event shows on
the event pair in cycles h to h + CONFIRM_CYCLES - 1 (h to h+4 with the default). Nothing
of the group leaves the unit's manager port before it is confirmed, except reads of
modifiable memory, which have no effect.

- An irrevocable access taken in cycle h is presented at the manager port in cycle
  h + CONFIRM_CYCLES + 1 at the earliest. Each of its W beats, taken in cycle w, is
  presented in w + CONFIRM_CYCLES + 1 at the earliest.
- A drain presents its first beat in cycle c + CONFIRM_CYCLES + 3 at the earliest, where c
  is the cycle of the last handshake of a write it contains (for a commit, the COMMIT
  write's).

The W beats of an irrevocable write follow its AW as soon as the AW is presented, because
a subordinate may wait for WVALID before it takes the AW. An AW once presented stays
presented until it is taken, and its burst must then be completed. An error event in
cycle e revokes the beats of that burst taken in e - CONFIRM_CYCLES + 1 or later. Those not
yet presented leave with every strobe low and zero data, so the burst ends without writing
anything of the revoked epoch. Beats taken earlier were confirmed and leave with their data
and strobes. The write's B is passed to the group as the interconnect gives it.

Order of answers
----------------

The unit keeps the frame's rule for local answers. A local answer carries the ID of its
request. A local read answer (STATUS, an illegal window read, or a SLVERR read while
discarding) is given only when no read is outstanding at the manager port, and a local
window write answer only when no write is outstanding there. While a window access or an
irrevocable access of one kind is pending, the unit takes no further request of that kind
(ARREADY or AWREADY low) until its response has been handed over to the group. It is
pending from its handshake, so the ready of its kind is low from the next cycle, in which
it is sorted.

Buffered writes are answered locally too, but they do not hold later requests. Their B
responses leave in AW order together with the other write answers, so a buffered write's B
waits only behind an older irrevocable or window write. A passed read is outstanding from
its handshake at the manager port until its last R beat is handed over. This keeps AXI's
order per ID for one shared ID as well as for many IDs, without tracking IDs. An
irrevocable write reaches the manager port only after every older write's beats have been
stored and drained (see `Forced drain`_), so memory takes the writes of one ID in AW order
as well. For example,
with one ID for all traffic, an irrevocable UART store followed by two buffered stack
stores returns its B first, because the stack stores' AWs are not taken until the UART's B
has been handed over.

The drain writes of the unit carry AWID ``RB_DRAIN_ID`` (0x3F). While a drain runs no write
of the group is outstanding at the manager port, because writes are held during drains and
a drain starts only once an irrevocable write has its B. Every B that arrives during a
drain is therefore the drain's, and none reaches the group. The drain checks that each B it
takes carries ``RB_DRAIN_ID`` and reports any other ID as an own error.

Window
======

On a locked port the unit decodes a 4 KiB window at the address ``WIN_BASE << 12`` (after
reset 0xFF_FFFF_E000, one granule below the frame's window). An access to it does not
reach the interconnect. The defined accesses are single beats (AxLEN 0) of at most 8 bytes
(AxSIZE up to 3) at the offsets below. Address bits 2:0 are ignored, and AxBURST, AxLOCK,
AxCACHE, AxPROT, AxQOS and AxREGION are not checked. A window read returns its 64-bit value
in both halves of RDATA. On a free port the window is not decoded, so such an access goes
to the interconnect.

.. list-table:: Window offsets
   :header-rows: 1
   :widths: 12 12 10 66

   * - Offset
     - Name
     - Access
     - Answer
   * - 0x000
     - COMMIT
     - write
     - Commits the epoch (see `Commit`_). WDATA and WSTRB are ignored. BRESP OKAY once
       every drained line has its B, SLVERR if a drain write was answered SLVERR or
       DECERR, if the drain met an uncorrectable byte, or if an error event came before
       the COMMIT write was confirmed.
   * - 0x008
     - STATUS
     - read
     - ``rb_status_t``, RRESP OKAY. Answered only in FIXED, REVOCABLE or UNLOCK, so a
       STATUS read during a commit or a forced drain waits for its end.

Any other access to the window gets SLVERR. This covers a burst, a size above 8 bytes, an
unknown offset, a read of COMMIT and a write of STATUS. A read gets AxLEN+1 beats with
RRESP SLVERR, RDATA 0 and RLAST on the last beat. A write has all its W beats consumed and
gets one B with BRESP SLVERR.

.. list-table:: rb_status_t (STATUS read data, 64 bits; bits 31:0 also read as EPOCH)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``reserved_high``
     - [63:32]
     - Zero.
   * - ``commits``
     - [31:16]
     - Completed commits, bits 15:0 of COMMITS. The restore code uses it to pick its
       checkpoint area.
   * - ``bus_error``
     - [15]
     - IRQ_STATUS.BUS_ERROR.
   * - ``own_error``
     - [14]
     - ERR_STATUS is not zero.
   * - ``irrevocable_seen``
     - [13]
     - An irrevocable access was taken since the last commit. Kept across a discard, and
       not set by an access that a discard sinks.
   * - ``overflow_seen``
     - [12]
     - An overflow occurred since the last commit. Kept across a discard, and not set by
       an access that a discard sinks.
   * - ``count``
     - [11:8]
     - Rollbacks since the last commit. Not zero in the restore code after a rollback.
   * - ``reserved_low``
     - [7:6]
     - Zero.
   * - ``empty``
     - [5]
     - The empty pair's value.
   * - ``revocable``
     - [4]
     - Memory equals the last checkpoint (REVOCABLE).
   * - ``armed``
     - [3]
     - The arm pair's value.
   * - ``state``
     - [2:0]
     - ``rb_epoch_state_e``.

Epochs
======

States
------

.. list-table:: Epoch states (``rb_epoch_state_e``)
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - State
     - Meaning
   * - 0
     - FREE
     - Port free, pass-through.
   * - 1
     - FIXED
     - Locked, not revocable: memory does not equal a checkpoint. From the lock until the
       first commit, and after an irrevocable access, an overflow or a failed commit.
   * - 2
     - REVOCABLE
     - Locked, memory equals the last checkpoint and the buffer holds everything since.
   * - 3
     - COMMIT
     - A COMMIT write was taken. Waiting for its confirmation, then draining.
   * - 4
     - FORCE
     - A forced drain for an irrevocable access or an overflow: disarmed, waiting for the
       arm settle and the confirmation, then draining.
   * - 5
     - DISCARD
     - The buffer was discarded on an error event. The group's requests are sunk until
       the group is quiet.
   * - 6
     - UNLOCK
     - The lock dropped. Draining what remains, then back to FREE.

Arming
------

The unit is armed in a cycle when all of these hold: ARM_EN is set, ERR_STATUS is zero, the
rollback count is below ROLLBACK_LIMIT, no irrevocable access and no overflow is waiting,
and either the state is REVOCABLE or the state is COMMIT and either the commit's drain has
started or the state before the commit was REVOCABLE. The arm pair shows the value one
cycle later.

Once the COMMIT write is confirmed, the rollback goes to the new checkpoint. Every write of
the epoch was confirmed with it, and the COMMIT write's B, which the frame's flush waits
for, is given only when the drain is complete. The rollback count restarts at 0 at the
confirmation. That is the cycle in which the drain starts, unless a W beat taken is still on
its way to the buffer or waits for a clean copy to retire, and the drain starts later.

Arming is exact in time. Let d be the last cycle in which the arm pair shows armed. The
unit presents no forced-drain beat and no irrevocable beat at the manager port before cycle
d + 1 + ``RB_ARM_SETTLE_CYCLES`` (d+5). A frame that reads the arm pair through one
register judges an error for the last time with armed in d+1, shows the event in d+2, and
the unit sees it in d+3, so it discards with nothing of the drain presented, and one cycle
is spare. An error event that answers a judgment made while armed therefore always finds
the buffer revocable.

Commit
------

A commit is taken when the COMMIT write's handshake completes in cycle h (the later of its
AW and W handshakes). New writes are held from the COMMIT AW on, by the local-answer rule.
Reads keep flowing.

.. list-table:: Commit of L lines, interconnect always ready, B one cycle after the beat
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - h
     - COMMIT write handshake.
   * - h+2
     - State COMMIT.
   * - h to h+4
     - An error event here abandons the commit (see below).
   * - h+6
     - Confirmed, and the rollback count restarts at 0. The drain starts. An error event
       from h+5 on does not abandon the commit.
   * - h+8 to h+7+L
     - One drain write per line: AW and W (one 16-byte beat, strobes = the line's byte
       mask) in the same cycle.
   * - h+8+L
     - Last B.
   * - h+9+L
     - The drain shows the end of its pass.
   * - h+10+L
     - State REVOCABLE (or FIXED on failure). The commit answer reaches the front.
   * - h+12+L
     - COMMIT B presented to the group.

The COMMIT write's B queue entry holds the answer from h+11+L, and it is loaded into
the B output register at the end of that cycle, so the B follows the state by two cycles.
Both stages are registers of the front, which keeps the controller's decode off the B
channel. The bound of the specification is h + CONFIRM_CYCLES + L + 16. A read beat merged
in the same cycle as a drain read of the same way delays the drain by one cycle. With L = 0
the COMMIT B is presented in h+10.

Each drained line stays in the buffer as a clean copy, used only for read merges, until
every read issued before its drain write's B has returned (see `Drain generations`_). A
successful commit increments COMMITS and clears the overflow and irrevocable flags of
STATUS.

Forced drain
------------

An irrevocable access sorted in REVOCABLE, or in FIXED with dirty lines, an irrevocable
write sorted in FIXED while an older write still owes W beats, and an overflow move the
epoch to FORCE. The unit disarms at once. The drain starts once all of these hold:
``RB_ARM_SETTLE_CYCLES`` have passed since the arm pair fell, every write taken is
confirmed, every W beat taken has been stored, every write taken before a waiting
irrevocable write has handed over all its W beats, and an irrevocable write released
earlier has shown all its beats at the manager port. While a beat overflows, the drain
waits neither for that beat nor for the beats of older writes behind it. Writes are held
from the cycle FORCE is entered (no AW and no W beat is taken), reads keep flowing. Two
exceptions keep the port live. While an irrevocable write waits and an older write still
owes W beats, the W beats of the group are taken, because they are that older write's and
the drain waits for them. While an irrevocable write whose AW was already presented at the
manager port still waits for W beats, the W beats of the group are taken, because that
burst must complete and its beats follow the earlier bursts'. A write presented at the
manager port always has its B before a drain uses the port. When the last B has returned,
the state becomes FIXED, unless an irrevocable write still waits for older beats (below).
Then the overflowing beat is stored in the empty buffer, or the irrevocable access is
passed once it is itself confirmed.

An irrevocable write is passed only while no line is dirty, no W beat of the buffer is on
its way or waits for a clean copy, and every write taken before it has handed over all its
W beats, so every older write's bytes are in memory before it, as `Order of answers`_
requires. A forced drain that ends while beats of older writes that an overflow held back
are still to be stored leaves the state in FORCE, and a further forced drain starts once
they are stored. An irrevocable access sorted in FIXED with no dirty line, no W beat of the
buffer on its way, no beat waiting for a clean copy and, for a write, no older write owing
W beats only waits for its confirmation. Such a read may be presented while a forced drain
that a later access started runs. A W beat without strobes is never on its way to the
buffer.

An irrevocable access taken in cycle t is sorted in t+1, and the state is FORCE from t+2,
as COMMIT follows its handshake. The arm pair shows not armed from t+2, because the access
waits from its sort on, and the drain of an armed epoch starts in t+6 at the earliest. A
read waits in the front's input register while an older passed read is presented, so its
sort, and FORCE with it, can come later.

A started pass cannot be recalled, so "before the first drain beat" in the table below
means before the drain's start command. The drain starts no earlier than d+5, so an event
that answers a judgment made while armed still comes before it. An uncorrectable byte in a
forced drain keeps the unit from starting another forced drain until reset, so the
waiting access or the overflowing beat stays held.

Overflow
--------

A W beat whose line is not in the buffer and whose set has all ways dirty overflows. It
stays in the unit (WREADY low for later beats) while a forced drain runs, and OVERFLOWS and
IRQ_STATUS.OVERFLOW are set. An interrupt tells software to checkpoint more often. A beat
whose set has no free way but holds a clean copy not yet retired is not an overflow. It
waits for the clean copy to retire.

Discard
-------

An error event sampled in cycle e discards the buffer: the state is DISCARD from e+2, every
line is invalid from e+3, and every store still in flight is dropped. Nothing goes to
memory. An event that finds a pass running waits for its end, and an event after the
COMMIT write's confirmation waits for the end of the commit's drain, also when the drain
has not yet started (see `Events in each state`_).
The discard then comes at the later of e+2 and two cycles after the pass's last B, and a
request sorted before it is handled as in the state before.

From e+2 the unit takes everything the group presents and answers it: writes with B OKAY
(data dropped, window writes included), reads with SLVERR, and held irrevocable
accesses that were not yet presented with SLVERR. A STATUS read still waiting for its
answer also gets SLVERR, because it would otherwise wait through the discard, and so does a
COMMIT write not yet answered. Buffered writes whose stores were dropped are answered OKAY.
Reads already at the interconnect complete, and their answers go to the group side, where
the frame sinks them.

DISCARD ends after ``RB_QUIET_CYCLES`` (8) consecutive cycles in which the group presents no
AW, W or AR, no W burst is open, nothing of the group is outstanding at the manager port
and no local answer is pending. The quiet count starts in the first DISCARD cycle and
restarts two cycles after each further event. The frame holds a restarting group in warm
reset for RESET_CYCLES (16) after its flush, so DISCARD ends before the members run again.
The state becomes REVOCABLE if the event found the epoch revocable, otherwise FIXED.

Drain generations
-----------------

AXI orders no read against a write, so a read issued before a drain write's B can be
served from memory before or after that write. The unit keeps every drained line as a clean
copy until all such reads have returned, and merges it into their beats. That is right in
both cases.

The merge unit keeps a 2-bit drain generation. Every read issued at the manager port
records the current generation. A drain pass marks each line it drains clean with the
current generation, and the generation advances when the pass's last B has returned, so
every read issued before that B carries the pass's generation or an older one. A clean
copy is merged only into reads of its own generation or older ones. A generation retires
when its pass has ended and no read of it or of an older generation is outstanding, and
its clean copies become invalid in the next cycle. A pass whose end would reuse a
generation that still has outstanding reads or clean copies waits to start.

A write that hits a clean copy, or needs its way, waits until it retires and then allocates
the line afresh, so the clean bytes are never written to memory again. Only such a write
waits. The COMMIT answer does not.

Unlock
------

When the decoded lock turns to free, the unit holds every new request (all request readys
low). A commit or forced drain that has started finishes first. Dirty lines left are
drained once confirmed and the arm settle has passed. When nothing is outstanding and no
local answer is pending, the pass-through is selected and the state is FREE. The rollback
count and the STATUS flags clear. With the frame the buffer is always empty at an unlock,
because the frame answers EXIT with SUCCESS only while the empty pair shows empty, and a
safe state discarded the buffer at its error.

Events in each state
--------------------

The table gives every event in every state. Events that cannot occur in a state are marked
so. "Revocable" in the count column means the count increments and ROLLBACKS counts.

.. list-table:: Epoch events
   :header-rows: 1
   :widths: 12 22 46 20

   * - State
     - Event
     - Action
     - Next state
   * - FREE
     - lock
     - Hold, wait until the pass-through is idle, select the locked path.
     - FIXED
   * - FREE
     - error event
     - Ignored (no own error unless the code is bad).
     - FREE
   * - FREE
     - any other
     - Cannot occur: nothing is sorted.
     -
   * - FIXED
     - COMMIT
     - Hold writes, confirm, drain.
     - COMMIT
   * - FIXED
     - irrevocable access
     - With dirty lines, or for a write an older write owing W beats: forced drain.
       Without: wait for the access's confirmation and pass it.
     - FORCE or FIXED
   * - FIXED
     - overflow
     - Forced drain.
     - FORCE
   * - FIXED
     - error event
     - Discard. Not revocable, so no count, except before the arm settle has passed (below).
     - DISCARD
   * - FIXED
     - unlock
     - Drain what remains.
     - UNLOCK
   * - REVOCABLE
     - COMMIT
     - Hold writes, confirm, drain. Armed throughout.
     - COMMIT
   * - REVOCABLE
     - irrevocable access, overflow
     - Disarm, arm settle, forced drain (also when empty).
     - FORCE
   * - REVOCABLE
     - error event
     - Discard, count.
     - DISCARD
   * - REVOCABLE
     - unlock
     - Disarm, drain what remains.
     - UNLOCK
   * - COMMIT
     - error event before confirmation (h to h+4)
     - Discard. COMMIT answered SLVERR. Count if the state before was REVOCABLE.
     - DISCARD
   * - COMMIT
     - error event after confirmation (h+5 on)
     - The commit goes on. A drain not yet started still starts once every W beat taken
       has been stored. The drain finishes and the COMMIT write is answered as without
       the event (OKAY unless the drain failed), then the buffer (clean copies only) is
       discarded. Count at the event (the count restarted at 0 at the confirmation, so it
       becomes 1), and every further event before the discard counts as well. The
       rollback goes to the new checkpoint.
     - DISCARD
   * - COMMIT
     - drain write answered SLVERR or DECERR
     - The drain goes on. Bus error recorded, IRQ_STATUS.BUS_ERROR. COMMIT answered
       SLVERR, COMMITS unchanged.
     - FIXED
   * - COMMIT
     - uncorrectable byte in a drained line
     - The drain stops at that line and does not write it. RB_ERR_DRAIN_ECC. COMMIT answered
       SLVERR once the issued writes have their B. Memory may hold part of the epoch.
     - FIXED
   * - COMMIT
     - irrevocable access
     - Held until the commit ends, then handled as in REVOCABLE.
     - COMMIT
   * - COMMIT
     - overflow, COMMIT
     - Cannot occur with the software protocol: writes are held, and the fence before
       COMMIT waits for every earlier store. A beat of an earlier write that overflows all
       the same does not hold the commit's drain back and is stored after it. A commit
       during which an earlier beat overflows ends in FIXED with overflow_seen set.
     -
   * - COMMIT
     - unlock
     - The commit finishes first.
     - UNLOCK
   * - FORCE
     - error event before the drain starts
     - Discard. Held irrevocable access answered SLVERR, overflowing beat sunk (B OKAY).
       Count if the state before was REVOCABLE.
     - DISCARD
   * - FORCE
     - error event after the drain started
     - The drain finishes (its lines were confirmed), then discard. No count: the frame
       saw the unit disarmed.
     - DISCARD
   * - FORCE
     - drain finished while an older write's beats are still to be stored before a waiting
       irrevocable write
     - A further forced drain once they are stored (see `Forced drain`_).
     - FORCE
   * - FORCE
     - bus error, uncorrectable byte
     - As in COMMIT, without a COMMIT answer. An uncorrectable byte leaves the waiting
       access held until reset.
     - FIXED
   * - FORCE
     - COMMIT
     - A COMMIT whose AW was taken as FORCE was entered waits until the forced drain
       ends, and is then taken as in FIXED (or answered SLVERR on a discard or unlock).
     - FORCE
   * - FORCE
     - overflow, further irrevocable access
     - Held: writes and the next request of the kind are held. A beat of a write taken
       before FORCE that overflows all the same is counted and waits for the drain.
     - FORCE
   * - FORCE
     - unlock
     - The drain finishes.
     - UNLOCK
   * - DISCARD
     - error event
     - Quiet count restarts. No count.
     - DISCARD
   * - DISCARD
     - requests
     - Sunk as above.
     - DISCARD
   * - DISCARD
     - quiet for 8 cycles
     - 
     - REVOCABLE or FIXED
   * - DISCARD
     - unlock
     - 
     - UNLOCK
   * - UNLOCK
     - error event
     - Dirty lines not yet drained are discarded, at once or when a running pass ends.
       W beats the group still hands over are sunk. A passed read not yet presented and a
       waiting STATUS read get SLVERR, as in a discard. An unlock that follows a discard
       sinks in the same way.
     - UNLOCK
   * - UNLOCK
     - uncorrectable byte
     - The drain stops, RB_ERR_DRAIN_ECC. The lines it left are discarded, so the port can
       be freed.
     - UNLOCK
   * - UNLOCK
     - COMMIT
     - Let u be the first cycle in which the lock pair is sampled free. A COMMIT whose
       handshake is in u or earlier is taken as in FIXED or REVOCABLE, and the commit
       finishes first. One whose handshake is in u+1 or later is answered SLVERR. The
       unlock drains the buffer either way.
     - UNLOCK
   * - UNLOCK
     - irrevocable access
     - An irrevocable access taken before the lock dropped is passed once it is confirmed
       and the unlock drain has ended, because the group issued it while locked. An error
       event before it is presented answers it SLVERR, as in DISCARD.
     - UNLOCK
   * - UNLOCK
     - overflow
     - The set is drained, then the beat is stored and drained.
     - UNLOCK
   * - UNLOCK
     - lock
     - The unit first reaches FREE, then locks as from FREE.
     - FREE
   * - any
     - own error
     - Disarm. An uncorrectable byte in a drain stops it (above). Otherwise no change.
     - unchanged

Rollback count and limit
------------------------

The rollback count counts the error events that found the epoch revocable since the last
COMMIT write was confirmed. An event after the confirmation counts for the new checkpoint,
also while the commit's drain has not yet started. An error event that arrives in FIXED,
COMMIT or FORCE before the arm settle has passed counts as well, because the frame may have
judged it while the arm pair showed armed and then restarts the members all the same. This
happens only after a commit whose drain failed (a bus error or an uncorrectable byte),
which ends in FIXED with no forced drain to wait for the arm settle. After such a discard
the state is FIXED, memory holds the new checkpoint except the lines whose drain writes
failed, and STATUS shows the count and the bus error to the restore code. While the count
equals ROLLBACK_LIMIT (default 2) the unit is not armed, and the next error takes the
frame's safe state, so a permanent fault cannot loop. A limit of 0 never arms the unit. The
count saturates at 15 and clears in FREE.

Requests in each state
----------------------

.. list-table:: Handling of new requests by state
   :header-rows: 1
   :widths: 14 43 43

   * - State
     - Reads
     - Writes
   * - FREE
     - Passed through.
     - Passed through.
   * - FIXED, REVOCABLE
     - Sorted.
     - Sorted.
   * - COMMIT
     - Modifiable reads pass. Irrevocable reads and STATUS wait for the commit's end and
       hold later reads.
     - Not taken (the COMMIT's answer is pending).
   * - FORCE
     - As in COMMIT.
     - Not taken. The overflowing beat waits.
   * - DISCARD
     - Answered SLVERR.
     - Answered B OKAY, data dropped.
   * - UNLOCK
     - Not taken.
     - Not taken.

Software protocol
=================

Checkpoint. Software writes back its dirty cache lines, stores its registers to a
checkpoint area of its choice (ordinary stores, buffered like any other), executes a full
fence (``fence iorw, iorw``), and writes COMMIT with one store. When the store completes,
memory holds the checkpoint and everything before it. A double-buffered checkpoint area
indexed by STATUS.commits bit 0 avoids overwriting the last good checkpoint.

Rollback. The members restart at the rollback vector. The restore code reads STATUS with an
8-byte load, finds a non-zero count, reloads the registers from the checkpoint area that
STATUS.commits names and continues. Memory equals the checkpoint, so a second rollback to
the same checkpoint works as the first.

Recoverability ends at an irrevocable access or an overflow and returns at the next
commit. Software that needs recovery keeps device and exclusive accesses just after a
commit, or commits right after them. An overflow interrupt asks software to commit more
often.

Exit. The frame answers EXIT with SUCCESS only while the empty pair shows empty. On BUSY,
software commits and retries.

Visibility. The pair's writes become visible to other managers at a commit. A byte that the
pair and another manager both write between two commits ends with the pair's value.

Buffered writes reach memory with the attributes of the drain (AWID 0x3F, AxCACHE 0011,
AxPROT from CTRL.DRAIN_PROT, AxQOS 0), not with those of the original stores.

Register map
============

The APB4 slave follows the frame's conventions. It has a 12-bit address and 32-bit data and
inserts no wait states. PADDR[1:0] and PPROT are ignored. A write takes effect at the end of
its access phase. PSTRB selects bytes for RW fields, and W1C fields ignore PSTRB. Unused
bits read 0 and ignore writes. A read or write of an unmapped offset gets PSLVERR with
PRDATA 0, and a write to an RO register gets PSLVERR and changes nothing.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 12 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x50445242
     - Block identifier.
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Version.
   * - 0x008
     - CTRL
     - RW
     - 0x20
     - [0] ARM_EN, [6:4] DRAIN_PROT (AxPROT of drain writes).
   * - 0x00C
     - WIN_BASE
     - RW
     - 0x0FFFFFFE
     - [27:0] window granule (address bits 39:12).
   * - 0x010
     - VECTOR_LO
     - RW
     - 0
     - [31:0] rollback vector bits 31:0.
   * - 0x014
     - VECTOR_HI
     - RW
     - 0
     - [7:0] rollback vector bits 39:32.
   * - 0x018
     - ROLLBACK_LIMIT
     - RW
     - 2
     - [3:0] rollbacks allowed per checkpoint.
   * - 0x01C
     - EPOCH
     - RO
     - 0
     - STATUS bits 31:0.
   * - 0x020
     - IRQ_ENABLE
     - RW
     - 0
     - [0] OVERFLOW, [1] BUS_ERROR, [2] OWN_ERROR.
   * - 0x024
     - IRQ_STATUS
     - W1C
     - 0
     - Same bits. Set by each occurrence.
   * - 0x030
     - COMMITS
     - RO
     - 0
     - Successful commits, wraps.
   * - 0x034
     - ROLLBACKS
     - RO
     - 0
     - Error events that found the epoch revocable, wraps.
   * - 0x038
     - OVERFLOWS
     - RO
     - 0
     - Overflows, wraps.
   * - 0x040
     - BUS_ERR_LO
     - RO
     - 0
     - Address bits 31:0 of the recorded drain write.
   * - 0x044
     - BUS_ERR_HI
     - RO
     - 0
     - [7:0] address bits 39:32.
   * - 0x048
     - BUS_ERR_INFO
     - RO, [31] W1C
     - 0
     - [1:0] BRESP, [31] valid.
   * - 0x050
     - ERR_STATUS
     - W1C
     - 0
     - [11:1] sticky bit per own error source. Bit 0 reads 0.
   * - 0x054
     - ERR_FIRST
     - RO, [31] W1C
     - 0
     - [3:0] source, [31] valid.
   * - 0x058
     - ERR_STAMP_LO
     - RO
     - 0
     - First error stamp bits 31:0.
   * - 0x05C
     - ERR_STAMP_HI
     - RO
     - 0
     - [15:0] first error stamp bits 47:32.
   * - 0x060
     - CYCLE_LO
     - RO
     - 0
     - Cycle counter bits 31:0. A read latches bits 47:32 for CYCLE_HI.
   * - 0x064
     - CYCLE_HI
     - RO
     - 0
     - [15:0] counter bits 47:32 latched by the last CYCLE_LO read.

All other offsets are unmapped.

.. list-table:: Register side effects
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Effect
   * - CTRL, ROLLBACK_LIMIT
     - Used for the arm value from the next cycle, so the arm pair follows two cycles after
       the access phase.
   * - WIN_BASE
     - Decodes requests taken from the next cycle. Requests already taken are not
       affected.
   * - VECTOR_LO, VECTOR_HI
     - Drive ``rb_frame_vector_o`` from the next cycle. Software must not change them
       while a rollback may be in progress.
   * - IRQ_STATUS
     - Writing 1 clears a bit. A bit cleared in the same cycle as a new occurrence stays
       set.
   * - BUS_ERR_INFO
     - The record holds the first drain bus error while valid is clear. Writing 1 to bit
       31 clears valid and re-arms it. A bus error in the cycle of that write is recorded.
   * - ERR_STATUS
     - Writing 1 clears a bit. While any bit is set the integrity pair is 00 and the unit is
       not armed, so clearing all bits returns the pair to healthy within two cycles.
   * - ERR_FIRST
     - Holds the first own error while valid is clear. Writing 1 to bit 31 re-arms it, and
       an error in the cycle of that write is recorded. When several errors occur in one
       cycle the lowest source is recorded. The stamp is the cycle in which the register
       block receives the error.
   * - CYCLE_LO
     - The counter is 0 in the first cycle after ``rst_ni`` is released and wraps after
       2^48 cycles.

The interrupt ``rb_plat_irq_o`` is the OR of IRQ_STATUS and IRQ_ENABLE bit by bit,
registered.

Protection
==========

The unit sits in the pair's input path: a wrong merged byte reaches both cores alike, and
no comparator sees it. Every check below raises an own error, which sets its ERR_STATUS
bit, lights the integrity pair, sets IRQ_STATUS.OWN_ERROR and disarms the unit. The pins
show an error within 3 cycles after the faulty value reaches its check.

- Data array. Each byte is stored as a SECDED(13,8) code. A single-bit error is corrected
  on read without report. A double-bit error is uncorrectable: RB_ERR_ECC on a merge, and
  on a drain RB_ERR_DRAIN_ECC and the drain stops.
- Tags, masks and line states carry one parity bit per entry, checked on every read of the
  entry (lookup, drain pick, flash).
- Byte parity. Each data byte gets even parity where it enters the unit (W from the group,
  R from the interconnect) and carries it through the buffer and the merge to where it
  leaves (W toward the interconnect, R toward the group), where it is checked against the
  byte on every valid beat. Parity is also checked where a byte enters the ECC encoder, and
  the decoder forms the parity of a corrected byte from the stored check bits and the
  syndrome, not from the corrected byte.
- Control. The epoch controller, the front's sorting and holds, the merge tracker and the
  drain counters are each held twice, the second copy in complement form, and compared in
  every cycle. Each copy of the front, the merge and the drain is a register of its own
  kept module (``pdl_rb_control_copy``), and the epoch controller's copies are kept modules
  too, so synthesis cannot join a flop with its complement.

.. list-table:: Own error sources (``rb_err_src_e``), the bit numbers of ERR_STATUS
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Check
   * - 1
     - RB_ERR_ECC
     - Uncorrectable byte in a merge lookup.
   * - 2
     - RB_ERR_DRAIN_ECC
     - Uncorrectable byte in a drained line. The drain stops.
   * - 3
     - RB_ERR_TAG_PARITY
     - Parity of a tag, byte mask or line state.
   * - 4
     - RB_ERR_DATA_PARITY
     - Byte parity at an exit or at the encoder.
   * - 5
     - RB_ERR_CTRL_FRONT
     - Front control copies disagree.
   * - 6
     - RB_ERR_CTRL_MERGE
     - Merge tracker copies disagree.
   * - 7
     - RB_ERR_CTRL_DRAIN
     - Drain counter copies disagree, or a B taken by the drain carries an ID other than
       ``RB_DRAIN_ID``.
   * - 8
     - RB_ERR_CTRL_EPOCH
     - Epoch controller copies disagree.
   * - 9
     - RB_ERR_LOCK_CODE
     - Lock pair 00 or 11.
   * - 10
     - RB_ERR_EVENT_CODE
     - Event pair 00 or 11.
   * - 11
     - RB_ERR_PHASE
     - The frame's phase pair is not complementary or does not alternate.

Reporting
=========

The unit reports through three channels. The integrity pair tells the safety manager that
the unit itself failed. The interrupt tells software of overflows, drain bus errors and own
errors. The registers give the counts, the bus-error record, the first own error with its
cycle stamp, and the epoch state. An error of the group is the checker's to report, and the
unit only acts on it.

Reset
=====

``rst_ni`` resets the whole unit. All control state is reset, every line is invalid, and
the data array is not cleared. The pin registers of the epoch controller sample during
reset, so ``rst_ni`` must be low for at least one rising edge of ``clk_i``. While ``rst_ni`` is low, every valid and ready that the unit
drives is low on both sides (AWREADY, WREADY, ARREADY, RVALID and BVALID toward the group,
AWVALID, WVALID, ARVALID, RREADY and BREADY toward the interconnect), the arm pair is 01,
the empty pair 10, the integrity and phase pairs 01 and the interrupt low.

In the first cycle after release the unit takes nothing and decodes the lock pair. From the
second cycle it is free (pass-through) or, if the lock decoded as locked, in FIXED on the
locked path. The reset is meant to be applied together with the frame's and the
interconnect's. Applied alone while the port is locked, it loses the buffered writes of the
epoch and any transaction in flight in the unit. The safety manager must then treat the
group as failed.

Contention
==========

.. list-table:: Requests that meet on one address or resource
   :header-rows: 1
   :widths: 42 58

   * - Case
     - Outcome
   * - A read of a line while a buffered write of that line is stored
     - Each beat sees the store whole or not at all. A read whose AR is taken after the
       write's B was handed over sees it.
   * - A read of a line being drained
     - Merged with the line, dirty or clean. Whether memory served the read before or after
       the drain write does not change the data.
   * - A write hitting a clean copy
     - Waits until the copy retires, then allocates the line afresh.
   * - A merge read and a drain read of the same way in one cycle
     - The merge first, the drain one cycle later.
   * - An error event in cycle h+4 after the COMMIT handshake in h, or in h+5
     - h+4 abandons the commit (SLVERR, discard), h+5 does not.
   * - An error event in the cycle an irrevocable access would be presented
     - The access is presented only if confirmed (no event from h to h+4). Once presented
       it completes.
   * - Lock drop and error event in one cycle
     - The discard is taken, then UNLOCK.
   * - A COMMIT and an irrevocable access taken in the same cycle
     - The COMMIT is taken first. The access waits for the commit's end.
   * - APB write to WIN_BASE and a window access in one cycle
     - The access is decoded with the old base.
   * - IRQ_STATUS or ERR_STATUS cleared in the cycle of a new occurrence
     - The bit stays set.
   * - Two own errors in one cycle
     - Both sticky bits are set. ERR_FIRST takes the lower source number.
   * - A drain B and a group write B
     - Cannot occur: no group write is outstanding during a drain. A B with another ID
       during a pass raises RB_ERR_CTRL_DRAIN.
   * - A byte written by the pair and by another manager between two commits
     - Memory ends with the pair's byte after the commit.

Targets
=======

These are the specification's limits.

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Limit
   * - Free port
     - 0 added cycles on every channel.
   * - Locked port, requests
     - At most 1 added cycle from the handshake at the group side to the manager port.
   * - Locked port, read data
     - At most 3 added cycles per beat, merged or not.
   * - Buffered write
     - B presented within 4 cycles of the last W beat's handshake.
   * - Throughput
     - One beat per cycle on W and on R.
   * - Commit
     - COMMIT answered within CONFIRM_CYCLES + L + 16 cycles of its handshake for L
       buffered lines, with the interconnect always ready and B in the next cycle.
   * - Rollback
     - With the frame, the pair's slot-0 core leaves warm reset at the rollback vector
       within 48 cycles of the error event when nothing is outstanding at the port, and a
       single transient divergence injected anywhere in an armed epoch leaves memory equal
       to a fault-free run at the next commit.
   * - Containment
     - No write of a group leaves the unit before it is confirmed, and none of a discarded
       epoch ever leaves (proved).
   * - Fault coverage
     - At least 99 percent of activated stuck-at faults in the unit detected within the
       detection bound or without effect at its ports.
   * - Clock
     - 600 MHz on ASAP7, laid out alone with its macros.

Design
======

This part describes the pipeline of each unit. Cycle numbers count from a handshake at a
port in cycle t. A register loaded at the end of cycle t is seen in t+1.

Data array
----------

The data live in ASAP7 ``fakeregfile_128x64`` macros: 128 words of 64 bits, one read port
(``rclk``, ``ren_in``, ``raddr_in[6:0]``, ``rdata_out[63:0]``) and one write port (``wclk``,
``wen_in``, ``waddr_in[6:0]``, ``wdata_in[63:0]``, ``wmask_in[63:0]`` with one mask bit per
data bit). Both clocks are ``clk_i``. The read is synchronous: the address is registered at
the rising edge of ``rclk`` and the data appear 0.218 ns later (the library's time unit is
ns, setup 0.050 ns on every input), and they stay until the next read. The bit mask lets a
W beat write only the bytes its strobes select, so no read-modify-write is needed, and the
separate read port serves merges and drains while W beats are written.

A byte is a 13-bit code word: code bits 11:0 are the Hamming word positions 1 to 12 (check
bits at positions 1, 2, 4 and 8, data at the others) and bit 12 the overall parity
(``rb_ecc_encode`` in the package). A line of 16 bytes is 208 code bits, spread over four
column banks of four bytes each (52 of 64 bits used). One row bank per way holds that way's
128 sets, so the array is 4 row banks by 4 column banks, 16 macros, and the macro address
is the set. ``pdl_rb_ram`` wraps one macro and instantiates ``fakeregfile_128x64``.
Simulation and lint use a behavioural model of the macro written from the library, kept
with the testbench and never in the synthesis file list, because the platform's Verilog
model has other pins and no mask. The library does not give the polarity of ``ren_in``,
``wen_in`` and ``wmask_in``. We take all three as active high, so a mask bit of 1 writes
its data bit. Byte k of a line is held in column bank c = k div 4, at macro bits 13j+12 to
13j with j = k mod 4. The macro of way w and column bank c for sets 0 to 127 is instance
``u_buffer.u_data.gen_way[w].gen_block[0].gen_column[c].u_ram.u_macro`` of
``pdl_rollback``, where tests that force its pins find it.

Tags (29 bits and parity), byte-valid masks (16 bits and parity) and line states (state,
generation and parity) are flops, one array per way, each under 4,096 bits (128 x 30,
128 x 17 and 128 x 5).

.. list-table:: Line state
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - invalid
     - Free.
   * - dirty
     - Holds bytes of the epoch (mask bits set) not yet drained.
   * - clean
     - Drained, kept for merges of reads of its generation or older ones, then invalid.

Front (``pdl_rb_front``)
------------------------

Free path: the output mux and ready gate only, from the registered select and hold bits.
Pass-through counters count the outstanding transactions from the handshakes, off the path.

Locked path, per channel:

.. list-table:: Front pipeline
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t
     - AW, W or AR handshake into a two-entry input register per channel, so the readys
       come from registered occupancy. The window hit (address bits 39:12 against
       WIN_BASE), the window offset, AxCACHE[1] and AxLOCK are decoded into the register,
       and for an AW also the step of its beat addresses. Byte parity of W data is
       generated here.

       The registered ready alone would let a second request of the kind in at t+1, so
       an irrevocable or window access at the register's head lowers the ready of its
       kind in that cycle, from its registered decode. If it is not the head, the
       register is full at t+1 and its ready is already low. Either way no request of
       the kind is taken in the cycle after the handshake, as `Order of answers`_
       requires.

       ARREADY is also low while the read tracker has no room for the read and for a
       read held in the AR input register, from the tracker's registered full and
       almost-full flags. A passed read taken in t therefore finds an entry in t+1 and is
       presented then, unless an older read still waits at the manager port.
   * - t+1
     - Sort from the registered decode, with a discard's sink applied. A passed read is
       presented at the manager port from this register and sent to the merge tracker at
       its handshake there. A buffered or sunk AW enters the route queue, an irrevocable
       one the confirmation delay line, a window access the local-answer slot of its kind.
       W beats are routed by the route queue head, or by a bypass from the sort when the AW
       was taken in the same cycle, and the beat's line address is formed from the head's
       running address. A buffered beat enters the store queue.
   * - t+2, t+3
     - The buffer takes the store request from the store queue's registers and stores the
       beat (see below). The store completion of a write's last beat marks its B queue
       entry ready.
   * - t+4
     - B presented from the B queue's head register (4 cycles after the last W beat).

The confirmation delay line holds the irrevocable AW or AR (one per kind, because the next
request of the kind is held) and up to 8 W beats (``RB_HOLD_W_DEPTH``), each with an age
counter. The AW or AR age starts at 2 when the access is sorted, which is at least one
cycle after its handshake, so the count never runs ahead of the confirmation. A W beat's
age counts from its handshake, also while the beat waits in the W input register, and
saturates at CONFIRM_CYCLES + 2. The head leaves when its age reaches CONFIRM_CYCLES + 1,
the epoch controller has released the kind, and for W when its AW has been presented. An
error event before that turns the AW or AR into a local SLVERR answer. The discard of an
event sampled in e comes in e+2, so the W beats of an AW already presented that it empties
are those whose age is below CONFIRM_CYCLES + 2 then. The older ones leave with their data
after the discard as well. The irrevocable read leaves its slot when its last R beat is
handed over to the group. The merge unit marks that beat, because it is the last beat of
the one tracked read that takes no merge. The B queue holds one entry
per taken AW in order, with its ID, its kind and its response once known. The R output to
the group is the merge unit's output or a local read answer, the latter only when no read is
outstanding.

The front's sort results, hold bits, route queue pointers and B queue pointers are its
control copy, held twice and compared.

The epoch controller drives the front with the controls below, all from registers. The
front reads the state only through them.

.. list-table:: Controls of the front (``rb_epoch_ctrl_t``)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``locked_path``
     - Selects the locked path. It may rise only at the end of a cycle with ``pass_idle``
       and fall only at the end of a cycle with ``locked_idle``.
   * - ``hold``
     - The pass-through's hold bit. On the locked path AWREADY and ARREADY are low, while W
       beats owed to AWs already taken are still taken. Set in the first cycle after reset,
       in FREE while the lock is decoded, and in UNLOCK.
   * - ``hold_write``
     - AWREADY and WREADY low on the locked path, except that W beats are taken while an
       irrevocable write presented at the manager port still waits for them, and while an
       irrevocable write waits and an older write still owes beats. Set from the
       cycle COMMIT or FORCE is entered and while a drain runs.
   * - ``release_read``, ``release_write``
     - The confirmation delay line may present the head of that kind once its age is
       reached.
   * - ``discard``
     - One-cycle pulse in the first cycle of a discard (e+2 for an event sampled in e). The
       W beats queued for the buffer are dropped and the pending answers are settled as
       `Discard`_ gives.
   * - ``sink``
     - New requests are sorted as sunk, and a read in the read slot that was not presented
       is answered SLVERR. Set in DISCARD, and in UNLOCK from an error event until FREE.
   * - ``commit_answer``, ``commit_error``
     - One-cycle pulse that answers the pending COMMIT write, with SLVERR when
       ``commit_error`` is set. Exactly one follows each ``commit``, unless a discard came
       first.
   * - ``stable``
     - A waiting STATUS read may be answered: FIXED, REVOCABLE and UNLOCK, except in the
       cycle in which COMMITS takes a successful commit, so the answer never shows the new
       state with the old count.

.. list-table:: State of the front (``rb_front_stat_t``)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``write_seen``
     - An AW or W handshake on the locked path in this cycle.
   * - ``request_seen``
     - An AW, W or AR handshake on the locked path in this cycle.
   * - ``commit``
     - One-cycle pulse when the COMMIT write's beat is routed, in h+1 for its later
       handshake in h.
   * - ``irrevocable_read``
     - An irrevocable read is sorted and not yet presented. Raised in the cycle of the sort,
       so FORCE follows in the next one, as COMMIT does.
   * - ``irrevocable_write``
     - An irrevocable write is sorted and its AW or one of its W beats, taken or not, is
       not yet presented. Raised in the cycle of the sort.
   * - ``irrevocable_passed``
     - An irrevocable access was presented at the manager port and is not complete: a
       write until its B arrives, a read until its last beat is handed over.
   * - ``older_owed``
     - An irrevocable write is sorted and a write taken before it has a W beat not yet
       routed, taken or not. Raised in the cycle of the sort.
   * - ``pass_idle``
     - Nothing is outstanding on the pass-through and no request is presented there in this
       cycle.
   * - ``locked_idle``
     - The locked path holds nothing: no request in an input register or slot, no W beat
       owed, no answer pending, no store in flight, no read outstanding.
   * - ``quiet``
     - ``locked_idle``, and the group presents no AW, W or AR in this cycle.
   * - ``store_pending``
     - A W beat with strobes is on its way into the buffer: it is routed to the store queue
       in this cycle, waits in the queue, or was taken by the buffer and has not completed.
       Beats in the W input register behind a stalled store are not counted, so an
       overflowing beat shows here until it is stored.
   * - ``buffer_pending``
     - A W beat with strobes of a buffered write was taken and is not yet stored: it waits
       in the W input register, or ``store_pending`` holds. Each taken AW is marked as
       buffered or not in AW order, so a beat is counted from its handshake, also while
       its AW waits to be sorted. The empty pair is formed from it.

The store queue (``pdl_rb_front_store``) holds two requests, and its ready toward the W
routing is registered, so the buffer's store ready reaches only the queue's read side. The
buffer may make ``buffer_front_store_ready_i`` depend on the request of the same cycle, and
a request stays until taken unless a discard drops it. A discard empties the queue and
takes its head off the buffer's input in that cycle. The W input register takes a beat only
while the queue will have room in the next cycle, so at most two beats are taken behind a
store that waits, one in each register. The buffer reports every store
once, in store order, in S2 (``buffer_front_store_done_i``). A discard settles the answers
of the writes whose stores are in flight, so the front ignores the completions that arrive
for them afterwards. A beat without strobes goes through the store queue like the others,
and the buffer takes it without storing or allocating, so it never passes a store that waits
and a last beat's completion keeps the store order.

While a pass runs, WREADY is low, so no beat reaches the buffer during it. The drain takes
AW, W and BREADY of the manager port once no write of the group is outstanding there, and
keeps them to the end of its pass. The epoch controller starts no pass while a released
irrevocable write has not shown all its beats at the manager port, because the front takes
no W beat during a pass and the write could not complete. Once the write's beats are out,
the drain waits for its B, so drain data is never taken as that write's data. The drain's BREADY reaches the port only while it
owns it.

The marks that complete a B queue entry (beats routed, the port's B, a discard's SLVERR)
are registered before they are applied, and only a store completion counts in its own
cycle, so a local or irrevocable write's B leaves one cycle later than a buffered one's.

Buffer (``pdl_rb_buffer``)
--------------------------

.. list-table:: Store pipeline (one W beat per cycle)
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - S1 (t+2)
     - Store request from the front's store queue. Tag, mask and state read of the set's ways, tag
       compare, parity check. Hit on a dirty line: that way. Miss: the first invalid way.
       A hit on a clean copy, or a miss with no free way but a clean copy, stalls the
       request. A miss with every way dirty reports an overflow and stalls. A beat without
       strobes is taken and stores nothing.
   * - S2 (t+3)
     - Encode the 16 bytes, check the byte parity, write the row bank of the way with
       ``wmask_in`` set on the 13 code bits of each strobed byte. At the end of S2 the mask
       flops take the old mask with the strobes ORed in, and a new line also takes its tag
       and the state dirty. Store done.

Every write of a store is made at the end of S2 from registers, so a store becomes
visible to lookups and drain picks at one edge. The beat in S2 is forwarded to S1: a beat
of the same line hits the way that S2 writes, with the mask that S2 leaves, and a new line
in S2 holds its way as dirty for the other lines of the set.

A store and a drain pick never meet on one line. A beat waits in S1 while the drain asks
for a line, and the drain gets no line while a beat is in S2 or was in S2 in the last
cycle. With the epoch controller's holds, the only beat that can wait in S1 during a drain
is an overflowing one. The front presents the store request from its registers, because S1
spends most of the cycle on the tag read and compare.

Merge lookups read all four row banks at the set in R1, so the lookup does not wait for a
tag compare. The tags, masks and states of the set are read into registers in R1 as well,
at the same edge as the RAM read, and compared in R2 in parallel with the RAM access. A
lookup therefore sees the stores finished before R1 whole and the store in S2 not at all,
and no bypass is needed. Because a lookup reads every row bank, a drain pick waits in every
cycle that has a lookup and takes the next free cycle. A clean copy is merged into a read
whose generation is the copy's or older, both counted back from the current generation as
it was in R1. That keeps the order, because the current generation moves only at the end of
a pass and every read and clean copy in R2 is older than R1.
The response carries zero with zero parity in the bytes outside the line's mask, and only a
byte inside the mask can be uncorrectable.

Drain reads take the first dirty line in set order and read its row bank. A register holds
the candidate line, so a pick drives the clean mark and the read addresses from flops. In
the same cycle the next candidate is found among the live dirty bits with the taken line
left out: first the lowest group of eight sets with a dirty line, then the first line in
that group. Both searches are made with and without the current candidate, and the pick
only selects between the results, so no cycle holds a 512-input priority chain and the
drain keeps one line per cycle. The order is exact because no line turns dirty while the
drain takes lines.

The discard clears every line state at once and cancels the stores in S1 and S2: the beat
in S1 is taken and dropped, and the writes of the beat in S2 are not made. Both still report
their completion, so the front sees one completion for every beat it sent. A retire pulse
clears the clean states of its generation. It touches no dirty or invalid line, so it
cancels no store.

The buffer tells the epoch controller three levels, each registered from the last cycle:
``dirty`` (a dirty line, or a beat with strobes in S2 in this cycle or the last),
``overflow`` (the beat in S1 waits with every way of its set dirty and no line of its own)
and ``wait_clean`` (the beat in S1 waits for a clean copy to retire). A beat raises ``overflow`` once, because no
other beat enters its set while it waits, and the controller counts the rising edges. The
own-error outputs are registered as well. Tags and masks are checked for valid lines only,
because those of an invalid line are never written. Every line state is checked in every
cycle, because the find-first reads them all.

Merge (``pdl_rb_merge``)
------------------------

The tracker holds ``RB_TRACK_DEPTH`` (16) reads, each with its ID, next beat address,
length, size, burst, generation and a no-merge flag for irrevocable reads. The front takes
an AR only while the tracker has room for it and for a read held in the front's AR input
register. An age matrix gives the oldest entry per ID, so each R beat
is matched to the oldest read of its ID, which keeps AXI's per-ID order. An entry retires
with the beat that carries RLAST. A beat whose ID matches no tracked read leaves unmerged,
and RREADY toward the interconnect is low while no read is tracked.

.. list-table:: Merge pipeline (one R beat per cycle)
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - r
     - R beat at the manager port. ID match against the entries that stay valid, oldest
       entry by the age matrix, registered as a one-hot select.
   * - R1 (r+1)
     - Registered beat with byte parity generated. The selected entry's registered beat
       address and generation form the lookup request, which drives the RAM read address
       of all row banks. The entry's address advances to its next beat, which every
       entry forms ahead from its stored step.
   * - R2 (r+2)
     - Tag compare, mask and generation rule, way select, ECC decode, byte parity, merge
       of the buffered bytes over the beat. Result into the output queue.
   * - r+3
     - Beat presented to the group from the output queue head.

The output queue has ``RB_ROUT_DEPTH`` (4) entries, and RREADY toward the interconnect is
high only while its free entries exceed the beats in R1 and R2, so the pipeline never
stalls. The buffer answers a lookup in R2, the cycle after the request.

The merge also keeps the generation counter and a read count per generation, and it sends
the retire pulses. The generation advances in the cycle after the drain's ``finish`` pulse.
Each generation that has ended waits until no read of it is left and no older generation
waits, and then retires with a one-cycle pulse. Its entry valid bits, counts, age matrix and
generation counts are its control copy.

Drain (``pdl_rb_drain``)
------------------------

A pass is started by the epoch controller and reads one line per cycle while its output
queue (``RB_DRAIN_DEPTH``, 4) has room.

.. list-table:: Drain pipeline
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - D0 (c)
     - Pick the next dirty line, mark it clean with the pass's generation, drive the read
       address of its row bank.
   * - D1 (c+1)
     - ECC decode, byte parity, into the output queue. An uncorrectable byte stops the
       pass here.
   * - D2 (c+2)
     - AW (AWID 0x3F, AxLEN 0, AxSIZE 4, INCR, AxCACHE 0011, AxPROT DRAIN_PROT) and W
       (strobes = mask, WLAST) presented together, the W parity checked.

The controller raises ``start`` for one cycle while the drain is idle, and the drain
ignores it during a pass. The pass waits until the merge reports the next generation free,
and it can pick its first line in the cycle that shows ``start``. An output queue entry is
freed when both its AW and W have been accepted, and its address then waits in a B queue
of 16 entries for the B, so at most 16 drain writes wait for their B. The drain takes every
B as its own while one of its writes waits. A B whose BID is not ``RB_DRAIN_ID`` can only
come from a fault of the interconnect or of the unit's port control, because no group write
is outstanding during a pass. It is counted all the same, so the pass ends, and it raises
RB_ERR_CTRL_DRAIN, because the B count no longer follows the drain's writes. With the interconnect always
ready and each B in the cycle after its beat, a pass of L lines started in cycle c presents
its beats in c+2 to c+1+L, takes the last B in c+2+L and shows ``finish`` in c+3+L.

The pass ends when the buffer shows no dirty line, the output queue is empty and every B
has returned. Each B with SLVERR or DECERR gives the registers a one-cycle record of the
response and the address of its write, so the register block keeps the first one. The
state for the epoch controller is ``busy`` from the cycle after ``start`` until the end,
``presented`` from the first cycle a beat is presented, ``finish`` for one cycle after the
end, and ``bus_error`` and ``ecc_stop`` from the cycle after the pass meets the error until
the ``finish`` cycle, so a flag of one pass never shows in the first cycle of the next.

An uncorrectable line is not written. The drain stops requesting lines, writes the lines it
has already picked and ends the pass once they have their B. Those include the line picked in
the cycle the uncorrectable byte is found, which is already marked clean. The stopping line
takes a void entry of the output queue, which leaves in its turn without a write, stays clean
and retires with its generation. The drain reports RB_ERR_DRAIN_ECC itself, the buffer does
not. The lines not yet picked stay dirty for a later pass, so the stopping line is the only
one lost (an unlock discards the rest, see `Events in each state`_).

The pass flags, queue pointers, entry flags and B queue pointers are the control copy. The
second copy is stored in complement form and has its own next-state logic, and a line from
the buffer that no pick of the last cycle asked for also counts as a copy error. The own
errors of the drain and of the buffer are registered.

Epoch controller (``pdl_rb_epoch``)
-----------------------------------

The pins are registered on entry: lock, phase and event pairs are decoded in the cycle after
they are sampled. The controller keeps the state, the confirmation count (cycles since the
last write handshake without an event, saturating at CONFIRM_CYCLES), the arm-settle count
(cycles since the arm pair fell, saturating at ``RB_ARM_SETTLE_CYCLES``), the quiet count,
the rollback count and the flags of STATUS. It drives the controls of the front, the
discard pulse, the drain commands and the arm, empty, integrity and phase pins, all from
registers. The whole state is held twice, the second copy in complement form, and the arm
and empty rails come one from each copy.

Each copy (``pdl_rb_epoch_copy``, instances ``u_copy_a`` and ``u_copy_b`` of ``u_epoch``)
samples the pins itself and forms its next state from its own flops only. Its state
(``rb_epoch_copy_t``) is the register ``stored_q`` and its pin samples are
``stored_pins_q``, both stored inverted in ``u_copy_b``. Each copy is a kept module in
synthesis, because the tool otherwise joins a register with its complement in the other
copy. A two-rail tree compares every flop of the two copies, the sampled pins
included, and a mismatch is registered as RB_ERR_CTRL_EPOCH in the next cycle. The pin
code errors and the overflow count are formed from flops (the sampled pins and the
buffer's registered flag) and go to the register block without a further register, so a
bad code sampled in cycle p is in ERR_STATUS in p+2 and shows on the integrity pair in p+3.
They join the compare as well. The
integrity pair is a pair of flops loaded from the phase bit of each copy and from
ERR_STATUS. The pin registers take no reset and sample during reset as well, so the first
cycle after release decodes the pins of the last reset cycle (see `Reset`_). The phase
pair is checked for alternation from the third cycle after release, because the frame's
phase pair is 01 in reset and in the first cycle after it. The check compares both rails
with the pair of the cycle before, so the healthy value after a 00 or 11 is no second
phase error.

The confirmation count restarts at 0 in a cycle with a write handshake or a decoded event.
For a write handshake in cycle h it reaches CONFIRM_CYCLES at the end of h+5 (the decode of
the pins of h+4), and the drain command registered then is seen in h+6. The arm-settle
count restarts while the arm pair shows armed. With d the last armed cycle it reaches
``RB_ARM_SETTLE_CYCLES`` at the end of d+4, so a release or a drain command registered then
takes effect in d+5. An error event decoded in FIXED, COMMIT or FORCE while the count is
below ``RB_ARM_SETTLE_CYCLES``, that is from pins shown up to d+3, counts as a rollback (see
`Rollback count and limit`_). The count resets to ``RB_ARM_SETTLE_CYCLES``, because the arm
pair has not shown armed since reset.

In UNLOCK, an error event met with no pass running raises the discard pulse when lines are
dirty or an irrevocable access waits, so the front answers the access SLVERR. A running pass
takes the discard at its end, as for dirty lines.

The controller reads the front's state, given with the front above, and these signals of
the buffer and the drain. A pulse is high for one cycle.

.. list-table:: Buffer and drain inputs of the epoch controller
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``buffer.dirty``
     - A line is dirty, or a beat is in S2.
   * - ``buffer.overflow``
     - A beat waits because its set has every way dirty. Each rise counts one overflow.
   * - ``buffer.wait_clean``
     - A beat waits for a clean copy to retire.
   * - ``drain.busy``
     - A pass runs.
   * - ``drain.presented``
     - The pass has presented its first beat. Not read by the controller, whose boundary
       in FORCE is the start command.
   * - ``drain.finish``
     - Pulse in the cycle after the pass's last B, or after the start command when no
       line is dirty.
   * - ``drain.bus_error``
     - A drain B of the pass was answered SLVERR or DECERR. Held until the drain takes the
       next start command, so the controller reads it from the cycle after that command.
       The bus-error record to the registers carries one pulse per such B as its valid.
   * - ``drain.ecc_stop``
     - The pass stopped at an uncorrectable byte. Held like ``bus_error``.

The controller does not read the front's ``irrevocable_passed``, because a passed access
shows as its waiting flag falling.

A drain command (``rb_drain_cmd_t``) is a one-cycle ``start`` with the kind of the pass. A
pass counts as a drain running from its start command to its finish, also when it finds no
dirty line, so the empty pair shows not empty for the two cycles of a commit of an empty
buffer.
The COMMIT write is the last write taken, so the controller takes the COMMIT as confirmed
once the confirmation count has reached CONFIRM_CYCLES in COMMIT. An event after that
restarts the count, but it also sets the flag ``discard_after``, which asks for the discard
at the commit's end, and the controller takes that flag as the confirmation from then on.
The commit's drain starts once the COMMIT is confirmed and every W beat taken has been
stored, except a beat held by an overflow. The drain cleans the set of such a beat, so
``buffer.overflow`` falls while the beat still waits for a clean copy to retire. The
controller therefore keeps an overflow seen in COMMIT, or in the cycle the COMMIT is taken,
in the flag ``commit_overflow`` of its state until the commit ends. The flag keeps the unit
disarmed and ends the commit in FIXED with overflow_seen set, and a discard that follows
the commit's drain then ends in FIXED as well. The STATUS bit ``revocable`` is set in
REVOCABLE only. An irrevocable access counts as sorted "with dirty lines" in FIXED also
while a W beat of the buffer is on its way or waits for a clean copy, and an irrevocable
write also with ``older_owed``. The controller releases an irrevocable write only in a
cycle with none of these, and a forced drain waits for ``older_owed`` to fall unless the
buffer reports an overflow.

Registers (``pdl_rb_regs``)
---------------------------

The register block holds the configuration, the counters, the records and the cycle
counter, forms the STATUS word for the front, and ORs the own-error vectors of the units
into ERR_STATUS and ERR_FIRST.
