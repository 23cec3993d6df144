=====================================
Porpoise-DCLS interface specification
=====================================

The design
==========

Porpoise-DCLS (top module ``pdl_frame``) sits between four 64-bit RISC-V cores and
their four AXI4 ports to the SoC interconnect. Normally each core runs alone on its
port. On request the frame gathers two or three free cores into a lockstep group,
holds them in warm reset, starts them together at a common restore vector and from then
on feeds all members the inputs of one port, each member delayed by its slot. A pair's
leader drives its port directly and the checker's outputs are only compared, so a pair
costs no latency. A triple's outputs are voted, and the voted request leaves through the
group's port. A group dissolves when all its members have read the exit address.

This document specifies what is seen at the ports and registers, so that a reference
model and the top-level tests can be built without reading the RTL. Where the two
disagree, this document decides which one is fixed.

.. code-block:: text

                                    pdl_frame
             +------------------------------------------------------------------+
   core c    |                                                                  |  port c
   requests -+--+-----------------------------------------> pdl_port c ---------+-> requests
             |  |                                (window, firewall stage)  ^    |
             |  +-> pdl_deskew -> pdl_compare_matrix -> pdl_voter          |    |
             |                    (6 x pdl_comparator)      |              |    |
             |                                              v              |    |
             |                                       pdl_vote_path --------+    |
             |                                              |                   |
   core c    |                                              v                   |  port c
   responses<+-- pdl_replicate <------------------------ pdl_port c <-----------+-- responses
             |   (own port, or the group's port 0, 1 or 2 cycles late)          |
             |                                                                  |
             |   pdl_sequencer   pdl_firewall   pdl_observer   pdl_error        |
             |   pdl_regs        pdl_sync (interrupts, join trigger)            |
             +------^--------------------------------^------------------^-------+
                    |                                |                  |
       platform interrupts, halt, warm reset,   safety manager         APB
       vectors, hart IDs, join trigger          pins

Groups and slots
----------------

At most two groups exist at a time, either two pairs or one triple beside one free core.
Any free, eligible cores can form a group. Members take slots in core-index order. A pair
uses slots 0 and 2 and a triple uses slots 0, 1 and 2. A member in slot k runs k cycles
behind slot 0. In a pair we call slot 0 the leader and slot 2 the checker.

The member with the lowest core index owns the group's port (the port owner). The port
is fixed when the group forms and is kept until the group dissolves, even if its owner is
later isolated. The ports of the other members carry no traffic while the group exists.
Because any three of four cores include core 0 or core 1, a triple always runs on port 0
or port 1. A new group takes the lower free group number (0 or 1).

While a core is a member, its interrupts, halt request and hart ID are those of the port
owner, and the platform interrupt, halt request and warm reset request lines of that core
are ignored. The owner's warm reset request resets the whole group (see `Resets`_).

Clock, reset and synchronizers
==============================

The frame has one clock, ``clk_i`` (600 MHz, 1,667 ps), and one reset, ``rst_ni``
(active low, asserted asynchronously, released synchronously). The APB slave runs on the
same clock and reset. Inputs are sampled at the rising edge of ``clk_i``.

The platform interrupts and the join trigger are asynchronous. Each line passes a
two-flop synchronizer once, so a level change reaches a free core two or three cycles
after it occurs. All other inputs are synchronous. The warm reset requests pass one
register at the frame boundary before any logic sees them. Reset vectors and hart IDs are
quasi-static. They may change only while every core that uses them is held in warm reset,
and not in the last two cycles before it leaves warm reset.

Ports
=====

Each per-core array is indexed by the core index c, and core c owns port c. A dual-rail
pin is ``logic [1:0]`` with rail [1] the true rail and rail [0] the complement rail.

.. list-table:: Ports of pdl_frame
   :header-rows: 1
   :widths: 26 6 22 10 36

   * - Port
     - Dir
     - Type
     - Width
     - Timing and use
   * - ``clk_i``
     - in
     - ``logic``
     - 1
     - Cluster clock.
   * - ``rst_ni``
     - in
     - ``logic``
     - 1
     - Frame reset.
   * - ``core_frame_req_i``
     - in
     - ``axi_req_t [3:0]``
     - 4 x 300
     - AXI4 manager outputs of each core (AW, W, AR, RREADY, BREADY). See `Path
       latency`_.
   * - ``frame_core_rsp_o``
     - out
     - ``axi_rsp_t [3:0]``
     - 4 x 150
     - AXI4 subordinate outputs toward each core (AWREADY, WREADY, ARREADY, R, B).
   * - ``core_frame_halted_i``
     - in
     - ``logic [3:0]``
     - 4
     - Halt status. Compared between members of a group, otherwise unused.
   * - ``core_frame_wfi_i``
     - in
     - ``logic [3:0]``
     - 4
     - WFI status. Compared between members of a group, otherwise unused.
   * - ``frame_core_reset_o``
     - out
     - ``logic [3:0]``
     - 4
     - Warm reset, active high. Flop output, set asynchronously while ``rst_ni`` is low.
   * - ``frame_core_halt_req_o``
     - out
     - ``logic [3:0]``
     - 4
     - Halt request. Combinational from the platform for a free core and for slot 0,
       delayed k cycles for slot k.
   * - ``frame_core_meip_o``, ``frame_core_mtip_o``, ``frame_core_msip_o``
     - out
     - ``logic [3:0]`` each
     - 4 each
     - Machine external, timer and software interrupts from the synchronizers, delayed
       k cycles for slot k. ``msip`` also carries the join call.
   * - ``frame_core_reset_vector_o``
     - out
     - ``axi_addr_t [3:0]``
     - 4 x 40
     - Reset vector, sampled by the core when it leaves warm reset. The core's platform
       vector while free, the restore vector after a join, the owner's platform vector
       after a group warm reset.
   * - ``frame_core_hart_id_o``
     - out
     - ``logic [3:0][63:0]``
     - 4 x 64
     - Hart ID. The core's own while free, the port owner's while a member.
   * - ``frame_port_req_o``
     - out
     - ``axi_req_t [3:0]``
     - 4 x 300
     - AXI4 manager outputs toward the interconnect. See `Path latency`_.
   * - ``port_frame_rsp_i``
     - in
     - ``axi_rsp_t [3:0]``
     - 4 x 150
     - Interconnect responses.
   * - ``plat_frame_meip_i``, ``plat_frame_mtip_i``, ``plat_frame_msip_i``
     - in
     - ``logic [3:0]`` each
     - 4 each
     - Platform interrupts. Asynchronous, level.
   * - ``plat_frame_halt_req_i``
     - in
     - ``logic [3:0]``
     - 4
     - Halt request. Synchronous.
   * - ``plat_frame_reset_req_i``
     - in
     - ``logic [3:0]``
     - 4
     - Warm reset request per core. Synchronous, level. Registered at the frame boundary,
       so the frame acts on it one cycle after it is sampled (see `Resets`_).
   * - ``plat_frame_reset_vector_i``
     - in
     - ``axi_addr_t [3:0]``
     - 4 x 40
     - Platform reset vector. Quasi-static.
   * - ``plat_frame_hart_id_i``
     - in
     - ``logic [3:0][63:0]``
     - 4 x 64
     - Hart ID. Quasi-static.
   * - ``plat_frame_join_trigger_i``
     - in
     - ``logic``
     - 1
     - External join trigger. Asynchronous. A rising edge after synchronization is a
       join request. It must stay high, and low between two requests, for at least two
       ``clk_i`` periods.
   * - ``frame_sm_integrity_o``
     - out
     - ``logic [3:0][1:0]``
     - 4 x 2
     - Integrity pair per port. Flop outputs.
   * - ``frame_sm_availability_o``
     - out
     - ``logic [3:0][1:0]``
     - 4 x 2
     - Availability pair per port. Flop outputs.
   * - ``frame_sm_lock_o``
     - out
     - ``logic [3:0][1:0]``
     - 4 x 2
     - Lock pair per port. Flop outputs.
   * - ``frame_sm_phase_o``
     - out
     - ``logic [1:0]``
     - 2
     - Phase reference pair. Flop outputs.
   * - ``apb_frame_req_i``
     - in
     - ``apb_req_t``
     - 54
     - APB4 requester signals (12-bit address, 32-bit data, strobes, PPROT).
   * - ``frame_apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - 34
     - PRDATA, PREADY and PSLVERR. Combinational from the request and register state.

Path latency
------------

The added latency of a path counts the cycles between the handshake on one side and the
first cycle the transfer is presented on the other side. The pass-through paths are
combinational and are constrained with an input delay and an output delay of 30 percent
of the clock period at each side.

.. list-table:: Latency of each path
   :header-rows: 1
   :widths: 36 22 14 28

   * - Path
     - Port mode
     - Added cycles
     - Kind
   * - AR, core to port
     - free, pair leader
     - 0
     - combinational
   * - AW, core to port
     - pair leader
     - 0
     - combinational
   * - AW, core to port
     - free
     - 3
     - firewall stage, one AW per cycle
   * - W, core to port
     - free, pair leader
     - 0 once its AW is known
     - combinational (see `W routing`_)
   * - ARREADY, WREADY and R, B, port to core
     - free, pair leader
     - 0
     - combinational, local answers from registers
   * - AWREADY to core
     - free
     - n/a
     - from registered state of the firewall stage
   * - AWREADY to core
     - pair leader
     - 0
     - combinational
   * - Inputs of a pair checker
     - pair
     - 2 behind the leader
     - registered
   * - AW, W, AR, member 0 to port
     - triple
     - at most 5
     - registered buffer head
   * - R, B, port to member k
     - triple
     - k
     - member 0 by bypass
   * - Readys to member k
     - triple
     - k behind member 0
     - credit based, registered

Packed types
============

The types come from ``pdl_pkg``. Fields are listed from the most significant bit down.
The scalar types are ``axi_addr_t`` (40 bits), ``axi_data_t`` (128), ``axi_id_t`` (6)
and ``axi_strb_t`` (16).

.. list-table:: axi_ax_t (AW and AR payload, 75 bits)
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - [74:69]
     - AxID
   * - ``addr``
     - [68:29]
     - AxADDR
   * - ``len``
     - [28:21]
     - AxLEN
   * - ``size``
     - [20:18]
     - AxSIZE
   * - ``burst``
     - [17:16]
     - AxBURST
   * - ``lock``
     - [15]
     - AxLOCK
   * - ``cache``
     - [14:11]
     - AxCACHE
   * - ``prot``
     - [10:8]
     - AxPROT
   * - ``qos``
     - [7:4]
     - AxQOS
   * - ``region``
     - [3:0]
     - AxREGION

.. list-table:: axi_w_t (145 bits), axi_r_t (137 bits) and axi_b_t (8 bits)
   :header-rows: 1
   :widths: 20 20 60

   * - Type and field
     - Bits
     - Meaning
   * - ``axi_w_t.data``
     - [144:17]
     - WDATA
   * - ``axi_w_t.strb``
     - [16:1]
     - WSTRB
   * - ``axi_w_t.last``
     - [0]
     - WLAST
   * - ``axi_r_t.id``
     - [136:131]
     - RID
   * - ``axi_r_t.data``
     - [130:3]
     - RDATA
   * - ``axi_r_t.resp``
     - [2:1]
     - RRESP
   * - ``axi_r_t.last``
     - [0]
     - RLAST
   * - ``axi_b_t.id``
     - [7:2]
     - BID
   * - ``axi_b_t.resp``
     - [1:0]
     - BRESP

.. list-table:: axi_req_t (300 bits) and axi_rsp_t (150 bits)
   :header-rows: 1
   :widths: 20 20 60

   * - Type and field
     - Bits
     - Meaning
   * - ``axi_req_t.aw_valid``
     - [299]
     - AWVALID
   * - ``axi_req_t.aw``
     - [298:224]
     - AW payload (``axi_ax_t``)
   * - ``axi_req_t.w_valid``
     - [223]
     - WVALID
   * - ``axi_req_t.w``
     - [222:78]
     - W payload (``axi_w_t``)
   * - ``axi_req_t.ar_valid``
     - [77]
     - ARVALID
   * - ``axi_req_t.ar``
     - [76:2]
     - AR payload (``axi_ax_t``)
   * - ``axi_req_t.r_ready``
     - [1]
     - RREADY
   * - ``axi_req_t.b_ready``
     - [0]
     - BREADY
   * - ``axi_rsp_t.aw_ready``
     - [149]
     - AWREADY
   * - ``axi_rsp_t.w_ready``
     - [148]
     - WREADY
   * - ``axi_rsp_t.ar_ready``
     - [147]
     - ARREADY
   * - ``axi_rsp_t.r_valid``
     - [146]
     - RVALID
   * - ``axi_rsp_t.r``
     - [145:9]
     - R payload (``axi_r_t``)
   * - ``axi_rsp_t.b_valid``
     - [8]
     - BVALID
   * - ``axi_rsp_t.b``
     - [7:0]
     - B payload (``axi_b_t``)

.. list-table:: apb_req_t (54 bits) and apb_rsp_t (34 bits)
   :header-rows: 1
   :widths: 20 20 60

   * - Type and field
     - Bits
     - Meaning
   * - ``apb_req_t.paddr``
     - [53:42]
     - PADDR[11:0]
   * - ``apb_req_t.psel``
     - [41]
     - PSEL
   * - ``apb_req_t.penable``
     - [40]
     - PENABLE
   * - ``apb_req_t.pwrite``
     - [39]
     - PWRITE
   * - ``apb_req_t.pwdata``
     - [38:7]
     - PWDATA[31:0]
   * - ``apb_req_t.pstrb``
     - [6:3]
     - PSTRB[3:0]
   * - ``apb_req_t.pprot``
     - [2:0]
     - PPROT[2:0], ignored
   * - ``apb_rsp_t.prdata``
     - [33:2]
     - PRDATA[31:0]
   * - ``apb_rsp_t.pready``
     - [1]
     - PREADY
   * - ``apb_rsp_t.pslverr``
     - [0]
     - PSLVERR

AXI behaviour
=============

Each core has a full AXI4 manager interface without user bits (128-bit data, 40-bit
address, 6-bit ID), and each port drives the same set toward the interconnect. The frame
keeps the AXI4 handshake rules at both sides. It does not reorder responses or change a
payload that it forwards. Exclusive accesses are forwarded like any other.

Port modes
----------

.. list-table:: Behaviour per port mode
   :header-rows: 1
   :widths: 16 28 28 28

   * - Mode
     - Requests
     - What the core sees
     - Firewall
   * - Free core
     - The core's requests go to its port. AR and W are combinational, AW passes the
       firewall stage.
     - Readys, R and B of its port. AWREADY comes from the firewall stage.
     - Writes are checked.
   * - Pair leader (slot 0)
     - The leader's requests go to the group's port, all combinational.
     - Readys, R and B of the group's port.
     - Bypassed.
   * - Pair checker (slot 2)
     - Compared with the leader's and not forwarded.
     - What the leader saw, delayed by the slot.
     - n/a
   * - Triple member (slot k)
     - Compared and voted. The voted request leaves through the group's port.
     - Credit readys and the voted response view, delayed by the slot.
     - n/a
   * - Voted port (port of a triple)
     - The voted request from a buffer head register.
     - n/a
     - Bypassed.
   * - Quiet port (other members' ports)
     - None. AWVALID, WVALID and ARVALID are low.
     - n/a
     - n/a

A quiet port drives RREADY and BREADY high and discards any beat it receives. Nothing
should be outstanding on it, because the drain emptied it before the group formed.

Free cores and pair leaders
---------------------------

A free core's reads pass to its port in the same cycle, and the port's ARREADY, R and B
pass back in the same cycle. Its writes pass the firewall stage (capture, compare,
decide). The AW is presented on the port three cycles after the core-side handshake at
the earliest, and the stage accepts one AW per cycle. The W beats follow the W routing
rule below.

A pair leader's reads and writes all pass in the same cycle. The checker is fed the
leader's core-side inputs (readys, R, B, interrupts and halt request) through two
registers, so in cycle t+2 it sees what the leader saw in cycle t. The checker's outputs
are compared with the leader's outputs of two cycles earlier.

Triples
-------

A triple's requests are compared and voted, and the voted request is pushed into a
request buffer of eight entries per channel (AW, W, AR). The buffer head is a register
that drives the group's port. If member 0 hands a request over in cycle t and the buffer
of its channel holds nothing ahead of it, the request is presented on the port in cycle
t+5. A member that has been named by the voter takes no part in later votes, so when
member 0 is outvoted, t is the slot-0 time of the first handover by a member still voting. Otherwise it is presented in the cycle after the request ahead of it was accepted.
A W beat handed over before its AW is taken on credit and presented with its AW or after
it, and its 5-cycle bound counts from its AW's handover.

The readys seen by the members come from credits, not from the port. A channel's ready is
high for member 0 only if the buffer occupancy plus the handovers still in the voting
pipeline is below the buffer depth, and members 1 and 2 see the same ready one and two
cycles later. A hold on the group (behind a pending window read, or after a SUCCESS exit
code, see `Leaving a group`_) lowers the credit ready too, so the members see it with the
same slot delay.
With the interconnect always ready, each channel of a triple carries one transfer per
cycle.

The port's R and B go into response buffers of eight entries each. Member 0 sees a beat
in the cycle it arrives at the port, and members 1 and 2 see the same beat one and two
cycles later. Each member consumes the beats with its RREADY and BREADY. While RVALID or
BVALID is low, the R or B payload seen by a member is undefined and may differ between
members. The port's
RREADY and BREADY are high while the matching buffer has a free entry, and an entry is
freed when every live member has consumed it.

Outstanding transactions
------------------------

A port has at most 16 reads and 16 writes outstanding (``MAX_OUTSTANDING``). On a free or
pair port a read counts from the core-side AR handshake until its last R beat is handed to
the core, and a write from the AW handshake until its B is handed to the core. Writes
inside the firewall stage and transactions answered locally count too. At the limit
ARREADY or AWREADY toward the core is low. On a voted port the limit holds the voted
request at the buffer head, and the members see it through their credits. The limit does
not hold W beats, R or B.

W routing
---------

AXI lets a W beat arrive before its AW. Each port, and the voted path in front of it,
keeps an in-order record of the destination of each accepted AW: the port, a local
answer, or swallowed by the firewall. A W beat is taken from its source only once its AW
is known, that is, accepted earlier or presented in the same cycle. Until then the port's
WREADY is low, while a triple's members hand W beats over on credit (see `Triples`_). On a
free port an AW is known when it leaves the firewall stage, because only then is
the firewall decision made. On a pair leader's port an AW is known in the cycle of its
handshake.

For example, a pair leader that presents W beat 0 in cycle 10 and its AW in cycle 12 sees
WREADY low in cycles 10 and 11. In cycle 12 the AW and the W beat can both be taken. A
free core doing the same gets its W beat taken in cycle 15 at the earliest.

Reserved window
===============

Each port decodes a 4 KiB window at the address ``WIN_BASE << 12`` (after reset
0xFF_FFFF_F000). An access to it does not reach the interconnect and is answered by the
frame. The defined accesses are single beats (AxLEN 0) of at most 8 bytes (AxSIZE up to
3) at the offsets below. Address bits 2:0 are ignored, and AxBURST, AxLOCK, AxCACHE,
AxPROT, AxQOS and AxREGION are not checked. A window read returns its 64-bit value in both
halves of RDATA. A window write takes its value from WDATA[63:0] and ignores WSTRB, so
software writes REQUEST with a store that covers byte 0 and SELFTEST with one 8-byte
store.

.. list-table:: Window offsets
   :header-rows: 1
   :widths: 12 14 10 64

   * - Offset
     - Name
     - Access
     - Answer
   * - 0x000
     - JOIN
     - read
     - Held until the join barrier decides. A rejected read gets RRESP OKAY and RDATA 1.
       An accepted read is not answered, because the core is reset into the new group.
   * - 0x008
     - EXIT
     - read
     - Held until all members have issued EXIT. RDATA 0 (success, the group dissolves),
       2 (busy, the group stays) or 1 (reject, the core is in no group). RRESP OKAY.
   * - 0x010
     - REQUEST
     - write
     - WDATA[1:0] is the group size N (2 or 3). BRESP OKAY when a join opens, SLVERR when
       the request is refused.
   * - 0x018
     - STATUS
     - read
     - ``win_status_t`` of the port's own core, RRESP OKAY.
   * - 0x020
     - SELFTEST
     - write
     - WDATA[63:0] is a self-test signature. BRESP OKAY always.

The codes are ``WIN_CODE_SUCCESS`` (0), ``WIN_CODE_REJECT`` (1) and ``WIN_CODE_BUSY`` (2).

.. list-table:: win_status_t (STATUS read data, 64 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Meaning
   * - ``reserved``
     - [63:10]
     - Zero.
   * - ``call``
     - [9]
     - A join call is pending for this core.
   * - ``locked``
     - [8]
     - The port carries a group.
   * - ``isolated``
     - [7]
     - The core was released from isolation and is still untested.
   * - ``slot``
     - [6:5]
     - Slot of this core, 0 when free.
   * - ``group_id``
     - [4]
     - Group number, 0 when free.
   * - ``size``
     - [3:2]
     - Group size, 0 when free.
   * - ``core``
     - [1:0]
     - Index of the port's own core.

In a group the members receive the answer given to the group's port, so all members
read the port owner's STATUS.

Illegal accesses
----------------

Any other access to the window gets SLVERR. This covers a burst, a size above 8 bytes,
an unknown offset, a read of a write offset and a write of a read offset. A read gets
AxLEN+1 beats with RRESP SLVERR, RDATA 0 and RLAST on the last beat. A write has all its W
beats consumed and gets one B with BRESP SLVERR.

Order of local answers
----------------------

A local answer carries the ID of its request. A window read is answered only when the
port has no read outstanding at the interconnect, and a window write or a firewall refusal
only when the port has no write outstanding. While a local read answer is pending the port
takes no further AR (ARREADY low). While a local write answer is pending it takes no
further AW, and the AWs already inside the firewall stage wait too. Local write answers
leave in AW order. Together this keeps AXI's order per ID without tracking IDs.

Joining a group
===============

The join follows the on-demand scheme of "Dynamic Lockstep Processors for Applications
with Functional Safety Relevance" (section III). The frame calls the eligible cores, each
answers with a blocking read, and the first N responders are accepted. One join runs at a
time.

Opening a join
--------------

A join is requested by a REQUEST write from any port, by an APB write to JOIN_CMD, or by
a rising edge of the synchronized trigger while JOIN_CFG.TRIGGER_EN is set (the size is
JOIN_CFG.TRIGGER_SIZE). An APB write to JOIN_CMD makes its request in the cycle after its
access phase, so its join opens two cycles after the access phase. A REQUEST write makes
its request in the cycle after its W beat is taken by the port. An edge while TRIGGER_EN is
clear is ignored. A request is refused when any of these holds:

- a join is running (JOIN_STATUS.state not idle),
- N is not 2 or 3,
- N is greater than the number of eligible cores,
- N is 3 and any group exists,
- N is 2 and two groups or a triple exist.

A refused REQUEST write gets SLVERR. A refused APB or trigger request sets
JOIN_STATUS.refused. When several requests meet in one cycle, the APB write is taken
first, then REQUEST writes in port index order, then the trigger. Only the first can open
a join and the others are refused. When a join opens in the same cycle as an APB or
trigger request is refused, JOIN_STATUS shows the refusal (refused set, opened clear)
while JOIN_STATUS.state shows the running join.

A core is eligible when it is free, not isolated, not untested, not held in warm reset by
its platform request, not one of the two cores of a running comparator self-test, and its
ELIGIBLE bit is set. The eligible set is taken as a snapshot in the cycle the join opens.

Join steps
----------

1. Call. The join opens in the cycle after the request. The snapshot becomes the call
   mask, and the call is ORed into ``frame_core_msip_o`` of every called core no later
   than two cycles after the request. The barrier timer starts.
2. Barrier. A JOIN read arrives in the cycle after its core-side AR handshake. A called
   core's JOIN read is held, and so are its later reads (ARREADY low), while its writes
   keep flowing. A JOIN read from a core that is not called, or while no barrier is open,
   is rejected at once (still behind the port's earlier reads). When N reads have
   arrived, the first N are accepted. Reads that arrived in earlier cycles come first,
   and reads arriving in the same cycle are taken in rotating order starting at the
   priority pointer. The pointer then moves to the core after the last core taken in
   that cycle (reset value 0). The other held JOIN reads are rejected, later ones are
   rejected at once, and the call drops.
3. Drain. The frame waits until no member has anything outstanding at the interconnect,
   no W beat is owed and no AW is in a firewall stage. W beats and responses keep
   flowing, and writes are still accepted. From the cycle the drain completes, the
   request readys toward the members are low.
4. Reset. The members are held in warm reset for 16 cycles (``RESET_CYCLES``) with the
   restore vector (RESTORE_HI, RESTORE_LO) as reset vector and the port owner's hart ID.
   In the first cycle of this step the group appears in GROUP0 or GROUP1, the lock
   indicators of all member ports switch to locked, and JOIN_STATUS returns to idle. The
   accepted JOIN reads are dropped unanswered.
5. Release. Slot 0 leaves warm reset first, slot 1 one cycle later and slot 2 two
   cycles later. Members are compared from the first aligned cycle after both have left
   reset. The group is LOCKED in the cycle after the last member leaves reset.

The drain completes in the cycle after the last response handshake of any member, or in
the cycle after the last accepted arrival if nothing was outstanding. Slot k is held in
warm reset for ``RESET_CYCLES`` + k cycles. The time from the later of the last accepted
arrival and the drain's completion until the leader leaves reset is limited in
`Targets`_.

Join failures
-------------

.. list-table:: How a join ends without a group
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Outcome
   * - Barrier timer expires (TIMER_BARRIER) with fewer than N arrivals
     - Held JOIN reads rejected, join closes, call drops. ERR_TIMER_BARRIER naming the
       called cores. An arrival in the barrier's last cycle is taken, one a cycle later is
       rejected.
   * - Drain timer expires (TIMER_DRAIN)
     - Accepted JOIN reads rejected, join closes. ERR_TIMER_DRAIN naming the accepted
       cores.
   * - Platform warm reset request of a free core waiting in the barrier
     - Its JOIN read is withdrawn and not answered. It stays called, so after its reset
       it can arrive again while the barrier is open.
   * - Platform warm reset request of an accepted core before the reset step
     - Join abandoned. The other accepted reads are rejected, the reset core's read is
       dropped. ERR_JOIN_ABANDON naming the accepted cores. No lock pin changes.

A lone JOIN read therefore blocks only the core that issued it, until the barrier timer
expires.

Join example
------------

The table shows a pair formed from cores 1 and 3 with all cores free and ELIGIBLE at
0xF. Core 1 becomes the leader and port owner (slot 0) and core 3 the checker (slot 2).
The cycles between the rules above (when a called core answers, how long the drain takes,
the cycle in which the reset step begins) are one legal timing. Only the rules and limits
in this section are binding.

.. list-table:: Pair join of cores 1 and 3
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - What is seen
   * - 0
     - APB access phase writes 2 to JOIN_CMD.
   * - 2
     - JOIN_STATUS reads state 1 (barrier), call 0xF, opened 1. ``frame_core_msip_o``
       is high for all four cores.
   * - 40
     - Core 3 hands over a JOIN read (AR handshake).
   * - 41
     - Core 3 arrives. Its ARREADY is low from here, and JOIN_STATUS.arrived shows bit 3
       from cycle 42.
   * - 52
     - Core 1 hands over a JOIN read.
   * - 53
     - Core 1 arrives. Two have arrived, so cores 3 and 1 are accepted. The pointer moves
       to core 2.
   * - 54
     - JOIN_STATUS reads state 2 (drain), accepted 0xA, call 0. ``msip`` drops. A JOIN
       read from core 0 or 2 is now rejected. Core 1 still has one read outstanding.
   * - 57
     - The last R beat of core 1's read is handed to core 1.
   * - 58
     - Drain complete. The request readys toward cores 1 and 3 are low.
   * - 59
     - Reset step. ``frame_core_reset_o`` bits 1 and 3 rise, reset vector is the restore
       vector, core 3's hart ID is core 1's. GROUP0 reads state 4 (reset), members 0xA,
       size 2, port 1. JOIN_STATUS reads idle.
   * - 60
     - Lock pins of ports 1 and 3 show locked.
   * - 75
     - Core 1 leaves warm reset (16 cycles, 59 to 74). GROUP0 reads state 5 (release).
   * - 77
     - Core 3 leaves warm reset.
   * - 78
     - GROUP0 reads state 1 (locked). Core 1's outputs of cycle 75 on are compared with
       core 3's outputs of cycle 77 on.

Here the leader leaves reset 17 cycles after the drain's completion.

Leaving a group
===============

Software leaves a group by reading EXIT on all members. An EXIT read from a core that is
in no group is answered REJECT at once (behind the port's earlier reads).

Each member's EXIT read sets that member's arrival bit in the cycle of its AR handshake,
as the member itself sees it. The first arrival starts the exit timer. The group is shown
in EXIT (GROUP0 or GROUP1) from the cycle after that arrival, and the timer counts from
the same cycle. When all live members have arrived and the group's EXIT read (the leader's
in a pair, the voted one in a triple) is pending at the group's port, that read is
answered with one of two codes. The code is chosen in that cycle, which comes at least one
cycle before the answer's R beat is presented.

- SUCCESS (0) if the group has nothing else outstanding, neither at the port nor in the
  voted path,
- BUSY (2) otherwise.

A transaction whose last response is handed over in the cycle the code is chosen still
counts as outstanding, so the code is BUSY.

Like any window read, the answer leaves the port only once the port has no read
outstanding at the interconnect (see `Order of local answers`_). A BUSY answer clears the
arrival bits in the cycle after its code is chosen, before its R beat can reach any member,
so every EXIT read handed over after the BUSY answer's R handshake is counted, also a retry
in the very next cycle. The group is shown in EXIT, and its exit timer keeps running, until
the answer has left. A BUSY answer held behind a read that outlasts the TIMER_EXIT limit
therefore ends in ERR_TIMER_EXIT and the safe state, and the safe state drops the answer.

Let b be the cycle in which the port hands the BUSY answer's R beat over to the leader in a
pair. In a triple, b is the cycle the BUSY beat enters the voted response buffer. The group
is shown in EXIT up to b+1 and as LOCKED in b+2,
whether or not a retry has arrived, and the exit timer stops in b+2. A retry that arrives in
b+1 or b+2 shows the group in EXIT again from b+3, and a later one from the cycle after its
arrival, as a first arrival does. The exit timer then counts afresh from the first cycle the
group is shown in EXIT again. For example, a retry that arrives in b+3 leaves the group
LOCKED in b+2 and b+3 and shows it in EXIT from b+4. These LOCKED cycles are no regroup,
because a regroup is a completed join or a completed exit. They do not restart the
heartbeat and are no group boundary for a pending firewall copy, and the group keeps its
members, slots and lock pins. A STATUS read answered in these cycles returns the member's
word of a locked group (``locked`` set, with the group's slot, number and size), as in any
other cycle of the group, because ``win_status_t`` does not carry the group state.

No request is taken between a SUCCESS code and the answer's beat. While a pair's EXIT read
waits at the group's port, from the cycle after the leader's EXIT read handshake up to and
including the cycle the code is chosen, the port takes no AR and no AW. In a triple, a
request that member 0 hands over in the cycle the code is chosen counts as outstanding, so
the code is BUSY. If the code chosen in cycle c is SUCCESS, the group's request readys
(AWREADY, WREADY and ARREADY) are low from c+1, in slot-0 time, until each member's release,
and a member in slot k sees them low from c+1+k. A request that a member presents in that
time is taken at its own port, the port owner's in its release cycle and another member's
from the cycle after its release cycle.

The members receive the answer through their normal input path. Each member is released in
the cycle after it consumes the answer (its R handshake as it sees it), unless it was
outvoted (see `Errors against the answer`_). From its release cycle the member's inputs
come from its own port, that port is free (writes pass the firewall), and the port's lock
pin shows free from the next cycle. The group is compared until its last member is
released, and the group dissolves (GROUP_NONE) at that release. A pending firewall commit
is applied at the last release.

Every output that a member drives up to and including the cycle in which it takes the
answer is compared, also where it reaches the compare after the member's release. In a
degraded triple of slots 0 and 1 the two members' outputs of their answer cycles meet at
the compare in the cycle after the group dissolves, so the entry of the two members stays
enabled for that one cycle.

In a triple the port owner is released first, while members 1 and 2 still read the voted
response buffers. From the owner's release cycle the voted path takes no R or B beat and
no ready from that port, which now answers the free owner alone. For example, if the
owner issues a read in its release cycle and the interconnect answers at once, only the
owner sees the R beat, and members 1 and 2 see only the EXIT answer before their own
release.

In a pair the checker sees the group's port two cycles late, so after the leader's release
its view would show the free leader's traffic. If the leader takes the answer in cycle u
and the checker has not taken it by u+2, the checker sees no R or B valid and no request
ready from u+3 until it is held. Its RREADY differs from the leader's, so the reaction
follows (see `Exit tail`_).

The time from the last member's EXIT read handshake to the last release is limited in
`Targets`_.

.. list-table:: Pair exit of cores 1 and 3 (leader core 1)
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - What is seen
   * - t
     - Core 1 hands over its EXIT read. GROUP0 reads state 2 (exit) from t+1.
   * - t+1
     - The EXIT read is pending at port 1. Core 1's ARREADY and AWREADY are low until its
       release.
   * - t+2
     - Core 3 hands over its EXIT read (it saw ARREADY high two cycles late).
   * - t+3
     - Core 1 sees R with RDATA 0 and consumes it. The answer is decided in this cycle (a),
       so an error of the pair judged in t+3 or earlier would have withheld it.
   * - t+4
     - Core 1 is released. Port 1 is free.
   * - t+5
     - Core 3 sees the same R beat and consumes it. Lock pin of port 1 shows free.
   * - t+6
     - Core 3 is released, the group dissolves. Lock pin of port 3 shows free from t+7.

.. list-table:: Triple exit of cores 0, 1 and 2 with nothing outstanding
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - What is seen
   * - t
     - Member 0 hands over its EXIT read. Members 1 and 2 hand over theirs in t+1 and t+2.
   * - t+5
     - The voted EXIT read is presented on the group's side of port 0.
   * - t+7
     - The SUCCESS answer enters the voted response buffer and member 0 consumes it. The
       answer is decided in this cycle (a).
   * - t+8
     - Member 0 is released, member 1 consumes the answer.
   * - t+9
     - Member 1 is released, member 2 consumes the answer.
   * - t+10
     - Member 2 is released, the group dissolves. This is 8 cycles after member 2's EXIT
       read in its own cycle t+2.

A stray EXIT read from one member of a pair makes the pair diverge, so it ends in a
mismatch and the safe state. The safe state clears the arrival bits before the exit timer
can expire, and the lock pins keep their value until SAFE_RELEASE. In a triple, a stray
EXIT from one member is outvoted. Isolating that member clears its arrival bit, and the
group returns to LOCKED if no live member has arrived.

Errors against the answer
-------------------------

A SUCCESS answer is decided in the cycle in which the group's port first presents its R
beat, to the leader in a pair or to the voted response buffer in a triple, where member 0
sees it in the same cycle. We call this cycle a. With the members' RREADY high the beat is
taken in a, and with nothing outstanding a is three cycles after the last member's EXIT
read in a pair and seven cycles after it in a triple, counted in slot-0 time (a member in
slot k hands its read over k cycles after the slot-0 cycle).

An error of the group that is judged in cycle a or earlier wins over the answer. An error
is judged in the cycle before the pins first show it. A divergence that the pair leader
drives in cycle t is judged in t+3, so it wins for t up to a-3, and one that the checker
drives first in its own cycle u is judged in u+1, so it wins for u up to a-1. A
divergence that triple member k drives in its own cycle u is judged in u-k+4 and wins for
u up to a+k-4. Every other error source wins if its pins show it in cycle a+1 or earlier.

- An error whose reaction is the safe state (a pair mismatch, no majority, and every other
  group error in `Reaction`_): the port does not present the R beat from the cycle of the
  judgment on, so no member takes an EXIT answer. A beat presented before the judgment
  stays presented until it is taken, as AXI requires. The group enters the safe state as
  for any error. The safe state drops the pending EXIT read and clears the arrival bits,
  and all members, the leader and member 0 included, stay members and are held in warm
  reset.
- An outvote in a full triple: the outvoted member is isolated and is not released by
  the exit. It still sees the answer's beat in its usual cycle and may take it before its
  isolation takes effect (no later than 3 cycles after the pins show the error), but the
  release does not follow. The EXIT read stays answered for the other two members. They
  take the beat in their usual cycles (a+k for slot k) and are released as usual. The
  group dissolves at the later of their last release and the cycle the isolation takes
  effect, so the outvoted core is a member until it is isolated. Isolation clears its
  arrival bit.

An error judged after cycle a follows `Exit tail`_. For example, if the leader of a pair
drives a divergence in cycle a-3, the pins show ERR_MISMATCH in a+1, neither member takes
an answer and both are held in warm reset by a+4. If it drives it in a-2, the leader takes
the answer in a and is released in a+1, and the checker, due in a+2, is released or held.

Triple voting and degrade
=========================

Voting follows the compare matrix and majority voter of "Dynamic Lockstep Processors for
Applications with Functional Safety Relevance" (section III). In each cycle the frame
selects the first live member, in slot order, that agrees with at least one other live
member, and pushes that member's request. A live member that disagrees with the selected
one is outvoted.

- Outvote. The outvoted member is named (ERR_OUTVOTE) and isolated. It is held in warm
  reset, and it leaves the member mask and the credit and buffer accounting. The group
  continues as a degraded triple (a voted pair) on the same port. The lock pin of the
  isolated member's port shows free from the isolation, unless that port is the group's
  port, which stays locked until the group dissolves. An isolated port owner stays in
  warm reset until the group dissolves.
- No majority. When no two live members agree, nothing is pushed, the voted bus idles,
  and the group goes to the safe state with ERR_NO_MAJORITY. In a degraded triple any
  disagreement of its two live members is a case of no majority.

A named member is left out of the vote from the cycle after it is named, so a second member
diverging within the detection window of the first meets a degraded triple and ends in
the safe state. A voted request leaves only when two live members agree on it.
Disagreements in a triple are reported only as ERR_OUTVOTE or ERR_NO_MAJORITY, never as
ERR_MISMATCH, also in the exit tail below.

Exit tail
---------

A member stops voting at its release, but its outputs up to and including the cycle in
which it takes the EXIT answer are still compared (see `Leaving a group`_). The voter
judges the outputs of slot k with the live members as they stood when those outputs were
driven, 4-k cycles before the judgment, so a member released in the meantime still counts.
An exit-tail disagreement is therefore reported as in a locked triple, in t+5: ERR_OUTVOTE
naming the disagreeing member of a full triple, and ERR_NO_MAJORITY naming both members
of a degraded one. The pins light on the ports of every core the group had in the cycle
before the judgment.

The reaction applies only to cores that are still members. A released core runs free and
is neither held in warm reset nor isolated. An error judged after the answer was decided
(after cycle a, see `Errors against the answer`_) does not withdraw it. A member due to
take the answer between the judgment and the reaction either takes it and is released, or
is held. The first-error record and GROUP_STATUS tell which. An outvoted member is the
exception. It is released only if it takes the answer before the cycle after its judgment
(member 0 before the judgment cycle itself). Otherwise it is isolated, whether or not it
took the answer.

If the last unreleased member of a full triple is outvoted after the other two were
released, it is isolated and the group dissolves in the cycle the isolation takes effect.
The dissolve is a group boundary (see `Shadow and active settings`_) and a completed exit
for the heartbeat, as a last release is, and the isolated core stays held in warm reset
until ISO_RELEASE.

For example, if the slot-0 member of a full triple takes the answer in cycle t, the three
members' answer-cycle outputs (t, t+1 and t+2) meet at the compare in t+2. A divergence of
one of them is voted in t+4, after the group has dissolved, and shows as ERR_OUTVOTE on the
integrity pins in t+5. In a triple degraded to slots 0 and 1 the same outputs meet at the
compare in the cycle after the group dissolves. The two members' entry stays enabled for
that one cycle, and a divergence there shows as ERR_NO_MAJORITY.

Firewall
========

The firewall has 16 regions. Region n is enabled by REGION_CTRL[n].EN and covers the 4 KiB
granules from REGION_BASE[n] to REGION_LIMIT[n] inclusive (address bits 39:12). A region
whose base is above its limit covers nothing. A write from a free port is refused when
the granule of its AW address lies in any enabled region. An AXI burst never crosses a
4 KiB boundary, so the AW address decides for the whole burst. Ports that carry a group
bypass the firewall, and reads are not checked. Window accesses are decoded before the
firewall, so a window write is not refused even if the window lies in a region.

A refused write does not reach the interconnect. Its W beats are consumed and it gets one
B with BRESP SLVERR and the AW's ID, ordered like any local write answer.

Shadow and active settings
--------------------------

The region registers are a shadow set. The frame decides with an active set, which is a
copy taken as follows. Writing 1 to FW_CTRL.PENDING requests a copy. Like any register
write it takes effect at the end of the access phase, so PENDING is set from the next
cycle. The shadow set is copied at the end of the first cycle in which PENDING is set and
either no group exists or a group boundary occurs. PENDING reads 0 from the next cycle.
The group boundaries are a new group's release (slot 0 leaving warm reset), an exit's last
release, the dissolve of an exit whose last member is isolated (see `Exit tail`_) and a
group's entry into the safe state. Without PENDING a boundary copies nothing.
For example, with no group, PENDING written in an access phase in cycle a is copied at the
end of cycle a+1, and a write handed over in cycle a+1 or later is decided by the new set.

While PENDING is set, a write to any region register gets PSLVERR and is ignored. An AXI
write handed over by a core in the cycle of the copy or later is decided by the new set,
and one handed over three or more cycles earlier by the old set. For the two cycles in
between either set can decide. The decision is tied to the cycle of the handover. A write
keeps it however long it then waits in the port, for example while the interconnect holds
AWREADY low, so a copy made during the wait changes neither its refusal nor its forwarding.

Integrity of the decision
-------------------------

Each region's parity is formed by the register block when software writes the region, and
it travels with the shadow set. A copy takes that parity into the active set as it is, so a
bit that changes between the register and the active set shows as a parity error rather
than being given a fresh, matching parity. The active set's parity is checked in each cycle
in the firewall unit. A parity error there refuses all writes from free ports while it
persists, sets FW_STATUS.parity_error and raises ERR_FW_PARITY on all cores. A new copy
rewrites the parity.

Every port's firewall stage checks the parity of the active set again where its decision
copies read it, in every cycle. A mismatch there raises ERR_FW_PARITY on the port's core
only. It does not refuse writes by itself, because the firewall unit's check refuses them
whenever the fault lies in the set the unit holds.

Each decision is computed twice, and if the two copies disagree the write is refused and
ERR_FW_COPY is raised. The two copies also hold their own stage control, the second in
complement form: the valid flag of each of the three slots, the flag that marks a fresh
capture and the slot load enables. Each decision copy is moved by its own control, the
payload registers by the first. The stage compares the two control copies in every cycle
and raises ERR_FW_COPY on the port's core when they are not complementary. The window bit
travels through the stage twice, the second in complement form, and an output pair that is
not complementary raises ERR_FW_COPY as well. The port also counts the AWs it has handed to
the stage and taken out of it, and raises ERR_FW_COPY when that count and the stage's busy
flag disagree, which covers a stage input or reset that both control copies share.

The AW payload and its parity leave the stage from the decide slot, and the port checks
them against each other in every cycle, not only when the AW is taken. The decide slot
holds only AWs that were handed over, or its reset value, so the check cannot fire on an
idle cycle. The capture slot is not checked, because it also loads on idle cycles, whose
parity is formed from the payload gated by AWVALID while the payload itself is not gated.
A mismatch raises ERR_PAR_PORT on the port's core. Every one of these checks is registered
and lies off the request path, so the latency of free-port reads and the stage latency of
writes are unchanged.

A port counts as locked, and bypasses the firewall, only while both rails of its lock
indicator say locked.

Observer timers
===============

Each join and group state that is expected to end has a timer. A timer restarts whenever
its state machine changes state and expires when the state has lasted as many cycles as
its limit register says. A new limit applies at once, also to a state already running.

.. list-table:: Timers
   :header-rows: 1
   :widths: 22 26 52

   * - Limit register
     - Timed state
     - On expiry
   * - TIMER_BARRIER
     - join barrier
     - Join closes (see `Join failures`_).
   * - TIMER_DRAIN
     - join drain
     - Join closes (see `Join failures`_).
   * - TIMER_RESET
     - group reset step
     - ERR_TIMER_RESET, safe state.
   * - TIMER_RELEASE
     - group release
     - ERR_TIMER_RELEASE, safe state.
   * - TIMER_EXIT
     - group EXIT
     - ERR_TIMER_EXIT, safe state.
   * - TIMER_QUIESCE
     - group warm reset quiesce
     - ERR_TIMER_QUIESCE, safe state.

The reset step lasts ``RESET_CYCLES`` (16) and the release step three cycles, both below
the smallest limit of 32. Their timers therefore expire only when the sequencer is stuck
in the step by a fault, and they are there to catch exactly that.

The safe state is not timed. It lasts until SAFE_RELEASE. The heartbeat counts cycles
since the last regroup or the last write to HEARTBEAT. A regroup is a completed join (the
group reaching LOCKED from its release step) or a completed exit (the last release, or the
dissolve of an exit whose last member is isolated). When the count reaches the HEARTBEAT
value, ERR_HEARTBEAT is raised and the count restarts. A HEARTBEAT of 0 turns it off.

Errors
======

Error sources
-------------

Each error source has a number (``err_src_e``) that is also its bit in ERR_STATUS. An
error names one or more cores. It lights the integrity or availability pair of each named
core's port, and for a named core that is a member of a group, the pairs of the ports of
every core the group was formed with, isolated members included, until the group
dissolves. In the table, members means the members of the group concerned.

.. list-table:: Error sources
   :header-rows: 1
   :widths: 5 19 11 35 14 16

   * - No.
     - Name
     - Class
     - Raised when
     - Cores named
     - Pins show it
   * - 1
     - ERR_MISMATCH
     - integrity
     - The two members of a pair differ in any compared bit (AW, W, AR, RREADY, BREADY,
       halt and WFI status, payload parity). A payload is compared only in cycles in
       which its valid is high.
     - both members
     - t+4 (see below)
   * - 2
     - ERR_OUTVOTE
     - integrity
     - A triple member disagrees with the two others.
     - the outvoted member
     - t+5
   * - 3
     - ERR_NO_MAJORITY
     - availability
     - No two live members of a triple agree.
     - live members
     - t+5
   * - 4
     - ERR_PAR_DELAY
     - integrity
     - Parity error on a member's delayed input bus.
     - that member
     - within 3 cycles
   * - 5
     - ERR_PAR_BUFFER
     - integrity
     - Parity error on a voted buffer entry.
     - members
     - within 3 cycles
   * - 6
     - ERR_PAR_PORT
     - integrity
     - Outgoing payload does not match its parity on a valid cycle at a port, or the AW at
       the output of a free port's firewall stage does not match its parity in any cycle.
     - the port's source cores
     - within 3 cycles
   * - 7
     - ERR_BUF_INDEX
     - integrity
     - A voted buffer entry is read with the wrong index.
     - members
     - within 3 cycles
   * - 8
     - ERR_RAIL
     - integrity
     - A replicated single-bit input arrives with rails that are not complementary.
     - that member
     - within 3 cycles
   * - 9
     - ERR_CMP_CODE
     - integrity
     - A compare entry in use gives a code that is not a valid alternating pair.
     - the entry's cores
     - within 3 cycles
   * - 10
     - ERR_CTRL_COPY
     - integrity
     - The two copies of group control state disagree, an output of the sequencer differs
       from the same output formed from the second copy, a window request does not match
       its parity, a reader of the sequencer's or the voter's outputs finds them apart
       from their second rail, or the two rails of a port's answer hold agree (see below).
     - all cores, or the cores a reader's check concerns
     - within 3 cycles
   * - 11
     - ERR_FW_PARITY
     - integrity
     - Parity error on the active firewall settings, in the firewall unit (all cores) or
       at a port's firewall stage (the port's core).
     - all cores, or the port's core
     - within 3 cycles
   * - 12
     - ERR_FW_COPY
     - integrity
     - The two firewall decisions for a write disagree, the two control copies or window
       bits of a firewall stage are not complementary, or the port's count of AWs in the
       stage disagrees with the stage's busy flag.
     - the port's core
     - within 3 cycles
   * - 13
     - ERR_SELFTEST
     - integrity
     - An untested core writes a SELFTEST signature that differs from SELFTEST_EXP.
     - that core
     - within 3 cycles
   * - 14
     - ERR_CMP_SELFTEST
     - integrity
     - A comparator self-test fails, or a compare entry that is not in use shows a code
       other than the healthy pair (see `Background check of unused entries`_).
     - the entry's cores
     - within 3 cycles
   * - 15
     - ERR_TIMER_BARRIER
     - availability
     - Barrier timer expired.
     - called cores
     - within 3 cycles
   * - 16
     - ERR_TIMER_DRAIN
     - availability
     - Drain timer expired.
     - accepted cores
     - within 3 cycles
   * - 17
     - ERR_TIMER_RESET
     - availability
     - Reset timer of a group expired.
     - members
     - within 3 cycles
   * - 18
     - ERR_TIMER_RELEASE
     - availability
     - Release timer of a group expired.
     - members
     - within 3 cycles
   * - 19
     - ERR_TIMER_EXIT
     - availability
     - Exit timer of a group expired.
     - members
     - within 3 cycles
   * - 20
     - ERR_TIMER_QUIESCE
     - availability
     - Quiesce timer of a group expired.
     - members
     - within 3 cycles
   * - 21
     - ERR_HEARTBEAT
     - availability
     - No join or exit completed within the heartbeat window.
     - all cores
     - within 3 cycles
   * - 22
     - ERR_JOIN_ABANDON
     - availability
     - An accepted core got a platform warm reset request before the reset step.
     - accepted cores
     - within 3 cycles

Sequencer copy check
--------------------

The sequencer holds the group table and its registered controls twice, the second copy in
complement form, and each copy runs its own next-state logic. In every cycle the sequencer
compares the two copies' state and controls, the decisions of the cycle (window answers,
error flags, boundary and regroup pulses), and every output it drives to the other units
against the same output formed from the second copy alone. The compare reads each output
after its last gate, so a stuck output net disagrees with the second copy as well. The
outputs compared are the window answers, the STATUS words, the port and core controls, the
voted path controls, the compare enables and the sequencer state that the registers, the
error unit and the firewall read.

Both copies read the same window requests, so each port sends the even parity of its
request (valid bit, operation and data) beside it. The sequencer checks every request
against its parity in every cycle, whether or not the request is valid.

A disagreement or a parity error raises ERR_CTRL_COPY in the next cycle. The sequencer's
own error flags and the lock rails are not part of this compare. The lock rails come one
from each copy and are checked as a complementary pair (see Safety-manager pins).

The compare reads each output ahead of the branch that carries it to its reader, so some
readers check what they receive as well. The sequencer sends the voted path controls a
second time, from the second copy in complement form, and sends each port the even parity of
its port controls and STATUS word, formed from the second copy. The voter's second selection
copy reads the complement controls, and the voter compares both control words in every
cycle. Each port compares its controls and STATUS word with their parity in every cycle and
raises ERR_CTRL_COPY on its own core in the next cycle. In the same way the voter sends its
push, its selection and the cores it names for ERR_OUTVOTE and ERR_NO_MAJORITY from both
selection copies, the second in complement form. The voted path pushes only when both push
rails agree on a push and raises ERR_CTRL_COPY when either pair is not complementary, and
the error unit raises ERR_CTRL_COPY in the next cycle on every core whose two flag rails are
not complementary.

Answer hold
-----------

The hold that keeps a group's local read answer back while an error judged in its decision
cycle is taken up (see `Errors against the answer`_) is formed twice by the error unit and
reaches each port as a pair of rails. The true rail is formed from the error unit's own
registered flags, its decode of the compare pairs, the voter's flags and the group table.
The complement rail is formed by separate logic from the unit flags before the error unit
registers them, the voter's complement flags, its own decode of the compare pairs and a
complement copy of the group table that the sequencer sends from its second copy. In
fault-free operation the rails are complementary in every cycle, so no port sees a change
in any cycle.

A port holds its local read answer in a locked mode when either rail asks for it (true
rail 1 or complement rail 0). When the two rails of a port agree, in any mode and whether or
not an answer waits, the port raises ERR_CTRL_COPY on its own core in the next cycle. Like
every ERR_CTRL_COPY it lights the integrity pins of every port and puts every group in the
safe state, and ERR_FIRST names the port's core unless an earlier error is recorded. For
example, with the true rail of port 0 stuck at 0 and a pair error judged in the decision
cycle a, the complement rail alone holds the answer in a, so no member takes SUCCESS, and
the integrity pins of every port show the error from a+3. A rail stuck at its hold value
shows once the fault-free hold falls. A rail stuck at its no-hold value shows in the first
cycle the other rail asks for a hold, which the port then still applies.

The isolation hold, which keeps an outvoted member from being released by the exit tail
(see `Errors against the answer`_), is formed by the same two forms and sent to the
sequencer in two rails. The first table copy reads the true rail and the second copy the
complement rail, and the sequencer copy check compares the two rails in every cycle, so a
disagreement raises ERR_CTRL_COPY in the next cycle whether or not an exit tail reads the
hold. A member of a group in the safe state carries no isolation hold, because the tail
releases no member of such a group.

Detection bounds
----------------

If a pair leader drives a divergent output in cycle t, the integrity pins of both member
ports show the error in cycle t+4. If the checker diverges first, in cycle u, they show it
in u+2. In a triple, a divergence that member 0 drives in cycle t shows in t+5, and one
that member k drives first in cycle u shows in u-k+5. The other sources show on the pins
within 3 cycles after the cycle in which the faulty value reaches its check (for a timer,
the cycle it expires).

Note that a pair leader's port is not stopped before the reaction takes effect, so
requests the leader hands over until then can reach the interconnect. The integrity pin is
what the safety manager acts on.

Reaction
--------

.. list-table:: Reaction to errors
   :header-rows: 1
   :widths: 50 50

   * - Situation
     - Reaction
   * - Mismatch, parity, index, rail or comparator code error in a group (sources 1, 4 to
       9)
     - The group enters the safe state.
   * - Triple member outvoted
     - The member is isolated, and the group continues as a voted pair.
   * - No majority
     - Safe state. The error is an availability error.
   * - Any error on a free core
     - Reported only.
   * - Comparator self-test error (source 14), also on a member of a group
     - Reported only. The entry is never one that a group compares with.
   * - Barrier or drain timer, join abandoned
     - The join ends without a group. Availability error.
   * - Reset, release, exit or quiesce timer of a group
     - Safe state. Availability error.
   * - Control copy disagreement
     - Integrity error on all ports, and all groups enter the safe state.
   * - Firewall parity or copy error
     - Free ports' writes refused as described. No group reaction.
   * - Heartbeat
     - Reported only.

The warm reset of a safe state or an isolation is asserted no later than 3 cycles after
the pins show the error.

In the safe state all members are held in warm reset and the group's port is flushed.
Open write bursts are completed with zero-strobe W beats, a request already presented to
the interconnect is kept presented until accepted, responses are sunk, the voted buffers
are emptied and pending local answers are dropped. No new request is issued. The lock
pins keep their value. An APB write to SAFE_RELEASE then dissolves the group. Its members
become isolated (still held in warm reset) and the lock pins of their ports show free.

Error record
------------

The first error after reset, or after ERR_FIRST.valid is cleared, is recorded in ERR_FIRST
(source and core) and ERR_STAMP (48-bit stamp). The core is the lowest index the source
names. When several errors occur in the same cycle, the lowest source number is recorded.
The stamp is the value of the cycle counter in the cycle before the pins show the error.
Each error also sets its ERR_STATUS bit and the ERR_PORT bits of the ports it lights.
These stay set until software clears them. A bit being cleared in the same cycle as a new
error of that bit stays set. ERR_FIRST, ERR_STAMP and ERR_PORT show an error from the cycle
its pins first show it, and ERR_STATUS from the cycle after.

Safety-manager pins
-------------------

The pins use the alternating dual-rail code of "A Reconfigurable Generic Dual-Core
Architecture" (section IV.C). A phase bit is 0 during reset and toggles every cycle after
``rst_ni`` is released, and ``frame_sm_phase_o`` is {phase, ~phase}.

- A healthy integrity or availability pair equals the phase pair, and an error is 00.
  The pair stays 00 while its ERR_PORT bit is set.
- A free lock pair equals the phase pair, and a locked one is the inverted phase pair.
  The two rails are driven from two separate copies of the group state, so a
  disagreement shows as 00 or 11.
- While ``rst_ni`` is low, all pairs are 01 (healthy and free) and nothing alternates.

A safety manager decodes the pins against ``frame_sm_phase_o`` of the same cycle. Any
integrity or availability value other than the phase pair is an error, and so is a phase
pair that fails to alternate. The pins are flop outputs, so a change that takes effect
inside the frame in cycle r is seen on the pins in cycle r+1.

.. list-table:: Pins of port 0 around a join and a mismatch
   :header-rows: 1
   :widths: 16 14 18 14 38

   * - Cycle
     - phase
     - integrity[0]
     - lock[0]
     - Event
   * - ``rst_ni`` low
     - 01
     - 01
     - 01
     - reset, no alternation
   * - 1
     - 10
     - 10
     - 10
     - free, healthy
   * - 2
     - 01
     - 01
     - 01
     - free, healthy
   * - 3
     - 10
     - 10
     - 01
     - locked by a join's reset step
   * - 4
     - 01
     - 01
     - 10
     - locked, healthy
   * - 5
     - 10
     - 00
     - 01
     - mismatch shown
   * - 6
     - 01
     - 00
     - 10
     - stays 00 until ERR_PORT bit 0 is cleared

Self-test
=========

Comparator self-test
--------------------

Software tests one compare-matrix entry at a time. The entry is chosen in CST_CTRL.ENTRY
and the test starts when 1 is written to CST_CTRL.START.

.. list-table:: Compare-matrix entries
   :header-rows: 1

   * - ENTRY
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - Cores
     - 0, 1
     - 0, 2
     - 0, 3
     - 1, 2
     - 1, 3
     - 2, 3

A start is refused (CST_STATUS.refused) if a test is running, if ENTRY is 6 or 7, if
either core of the entry is a member of a group, if either is in the running join (in
its call mask or accepted), or if the entry compares a group's outputs in the cycle of the
START write's access phase or in one of the two cycles after it. The last case covers the
held compare of a degraded triple of slots 0 and 1, whose entry compares in the cycle after
the group dissolves (see `Exit tail`_), so a START written in that cycle or in one of the
two cycles before it is refused. A pair's entry compares a group's outputs up to and
including the cycle of its last release. Refusal rather than a deferred start keeps the
self-test pattern away from a compare that is still judged, and software simply retries. An
accepted start clears pass, fail and refused and sets busy.
While the test runs, both cores run on as free cores and are left out of join snapshots.

During the test both comparator inputs are taken from the first core of the entry, and a
walking one is XORed into the second input, one bit position per injected cycle, over all
342 compared bit positions (``CMP_W``), with a clean cycle between injections. The entry
must match on all clean cycles and mismatch on all injected ones. CST_STATUS.busy clears
within 700 cycles of the start, and then either pass or fail is set. A fail raises
ERR_CMP_SELFTEST. The mismatches that the test provokes do not reach the reaction.

Background check of unused entries
----------------------------------

A compare entry that is not enabled takes both comparator inputs from its first core, with
no pattern unless it is under a comparator self-test. Its code is therefore the healthy
alternating pair in every cycle, whatever its two cores do, and the error unit checks it
at both outputs of the entry, the unregistered pair and the registered one. A fault inside
an unused entry is found this way as soon as it changes the entry's outputs, rather than
when a group later enables the entry.

A wrong code raises ERR_CMP_SELFTEST on the entry's two cores. For example, a stuck net in
entry 1 while the pair {0,1} runs on entry 0 names cores 0 and 2, so the integrity pins of
ports 0, 1 and 2 show the error. The pair keeps running, because the entry is not one it
uses (see `Reaction`_). The entry under a comparator self-test is left to the test in the
cycles its pattern reaches each output, so a failing test is reported once, by the test.
An entry's enable travels through the comparator with its data, so an entry that is
enabled or disabled as a group forms, degrades, dissolves or runs its exit tail is always
judged by the enable its data was compared under.

Core self-test and rejoin
-------------------------

A core that leaves the safe state is isolated and held in warm reset. APB ISO_RELEASE
lets it out of reset as a free, untested core. It starts at its platform reset vector
with its platform hart ID and is not eligible for joins while untested. The release is
refused with PSLVERR while the core's port still carries a group.

The core runs its self-test and writes a 64-bit signature to SELFTEST. If the signature
equals SELFTEST_EXP, the core is no longer untested, and its SELFTEST_STATUS pass bit is
set. If it differs, ERR_SELFTEST is raised, the fail bit is set and the core stays
untested, running as a free core, so it can try again. A SELFTEST write from a core that
is not untested is answered OKAY and has no effect.

Resets
======

Frame reset
-----------

While ``rst_ni`` is low the whole frame is in reset. All valids and readys at the core
side and at the port side are low, all cores are held in warm reset, the pins are as
described above and the registers take their reset values. When ``rst_ni`` is released
all cores are free. ``frame_core_reset_o`` stays high for 8 more cycles
(``FRAME_RESET_CYCLES``), counted from the first clock edge that samples ``rst_ni`` high,
and then falls for all cores together. A core whose platform warm reset request is high
stays in reset until the request falls.

``rst_ni`` must be applied together with the interconnect's reset, because AXI gives both
ends of an interface one reset. Applied alone while the interconnect holds an open write
burst, that burst takes the beats of the port's next write. The frame keeps no record of
the transactions in flight.
While a core is held in warm reset after the frame reset, its port sinks any response that
still arrives (RREADY and BREADY high from the second cycle after ``rst_ni`` is released,
because the port's state registers leave reset at the first clock edge). A response that arrives after the core has left
reset is passed to the core like any other, and the outstanding counts stay at zero.

Warm reset of a free core
-------------------------

The request is registered at the frame boundary, so ``frame_core_reset_o[c]`` of a free
core rises in the second cycle after ``plat_frame_reset_req_i[c]`` is first sampled high
and falls in the second cycle after it is first sampled low. For example, a request sampled
high at the edges of cycles 10 to 14 holds the core in reset in cycles 12 to 16. While the
core is in reset its port is flushed. A pending window access is dropped unanswered (a
JOIN read in the barrier is withdrawn), a request already presented to the interconnect is
kept presented until accepted, open write bursts are completed with zero-strobe beats, and
responses are sunk. After the reset falls, the port takes new requests only once nothing
is outstanding.

Warm reset of a group
---------------------

The warm reset request of a group's port owner, while the group is LOCKED or in EXIT,
starts a group warm reset. As for a free core, the frame sees the request one cycle after
it is sampled, because it is registered at the frame boundary. All members are held in
warm reset and the port is flushed as for a free core (pending EXIT reads are dropped, the
arrival bits clear). The group stays in this quiesce state until the request is low and
the port has nothing outstanding. It then holds the members in reset for ``RESET_CYCLES``
and releases them staggered as after a join, with the owner's platform reset vector and
hart ID. The group stays locked throughout. The quiesce state is timed by TIMER_QUIESCE,
so the platform must not hold the request longer than that limit. A request that is high
while the group is in its reset or release step is acted on once the group is LOCKED.
Around an exit the request is ordered against the SUCCESS answer's decision cycle a (see
`Errors against the answer`_). A request that the frame sees in cycle a-1 or earlier starts
the group warm reset, so the answer's R beat is never presented and the EXIT reads are
dropped with the flush. A request seen from cycle a on is acted on once the owner is
released, as for a free core.

The owner's request keeps this role after the owner was isolated from a triple, because the
degraded group still runs on the owner's port under the owner's hart ID. The isolated owner
stays isolated and in warm reset throughout, and the two live members are held and
released as above.

The warm reset requests of the other members are ignored while they are members. A
request still high when a core is released from a group (exit, or ISO_RELEASE after the
safe state) is then acted on as for a free core.

First access after a reset
--------------------------

While a core is held in warm reset, all valids and readys driven toward it are low. An
access in the first cycle after a reset ends is handled as follows.

.. list-table:: First cycle after each reset
   :header-rows: 1
   :widths: 30 70

   * - Reset that ends
     - Access in the first cycle after it
   * - ``rst_ni`` (APB)
     - An APB transfer is served normally and reads reset values.
   * - ``rst_ni`` (cores)
     - Cores are still in warm reset for ``FRAME_RESET_CYCLES``. The port keeps its readys
       low in the core's first cycle out of warm reset and takes its request from the
       second cycle under the normal rules.
   * - Free core warm reset
     - The readys are low in the core's first cycle out of warm reset. From the second
       cycle a request is taken if the port has nothing outstanding, otherwise the readys
       stay low until it has.
   * - Join or group warm reset (release)
     - Slot 0's request in its first cycle out of reset is taken by the group's port (a
       triple's credits are full, so its readys are high).
   * - ISO_RELEASE
     - Taken like a free core's after its warm reset, so the readys are low in the core's
       first cycle out of warm reset.
   * - Exit release
     - The port owner's request in its release cycle is taken by its port as a free
       core's. A member whose port carried no traffic (a pair's checker, a triple's slots
       1 and 2) has its request taken from the cycle after its release cycle. A write
       passes the firewall.

Interrupts stay aligned across a release. Because each member leaves reset and receives
the owner's interrupts with the same slot delay, an interrupt edge that leaves the
synchronizer in the cycle slot 0 leaves reset is seen by each member in its first cycle
out of reset.

Register map
============

The APB4 slave has a 12-bit address and 32-bit data and inserts no wait states (PREADY
is high). PADDR[1:0] and PPROT are ignored. A write takes effect at the end of its
access phase. PSTRB selects bytes for RW fields, and W1C, W1S and command fields ignore
PSTRB. Unused bits read 0 and ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 18 10 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x50444C53
     - Block identifier.
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Version.
   * - 0x008
     - WIN_BASE
     - RW
     - 0x0FFFFFFF
     - [27:0] window granule (address bits 39:12).
   * - 0x00C
     - RESTORE_LO
     - RW
     - 0
     - [31:0] restore vector bits 31:0.
   * - 0x010
     - RESTORE_HI
     - RW
     - 0
     - [7:0] restore vector bits 39:32.
   * - 0x014
     - ELIGIBLE
     - RW
     - 0xF
     - [3:0] cores allowed to join.
   * - 0x018
     - JOIN_CFG
     - RW
     - 0x2
     - [1:0] TRIGGER_SIZE, [4] TRIGGER_EN.
   * - 0x01C
     - JOIN_CMD
     - WO
     - n/a
     - [1:0] size N. A write is a join request.
   * - 0x020
     - JOIN_STATUS
     - RO
     - 0
     - Join state, see below.
   * - 0x024
     - GROUP_STATUS
     - RO
     - 0
     - One byte per core, see below.
   * - 0x028
     - GROUP0
     - RO
     - 0
     - Group 0, see below.
   * - 0x02C
     - GROUP1
     - RO
     - 0
     - Group 1, same layout.
   * - 0x030
     - TIMER_BARRIER
     - RW
     - 1024
     - [15:0] limit in cycles. A value below 32 is stored as 32.
   * - 0x034
     - TIMER_DRAIN
     - RW
     - 1024
     - Same.
   * - 0x038
     - TIMER_RESET
     - RW
     - 1024
     - Same.
   * - 0x03C
     - TIMER_RELEASE
     - RW
     - 1024
     - Same.
   * - 0x040
     - TIMER_EXIT
     - RW
     - 1024
     - Same.
   * - 0x044
     - TIMER_QUIESCE
     - RW
     - 1024
     - Same.
   * - 0x048
     - HEARTBEAT
     - RW
     - 0
     - [31:0] window in cycles, 0 is off. A value from 1 to 63 is stored as 64.
   * - 0x04C
     - CYCLE_LO
     - RO
     - 0
     - Cycle counter bits 31:0. A read latches bits 47:32 for CYCLE_HI.
   * - 0x050
     - CYCLE_HI
     - RO
     - 0
     - [15:0] counter bits 47:32 latched by the last CYCLE_LO read.
   * - 0x060
     - ERR_STATUS
     - W1C
     - 0
     - [22:1] sticky bit per error source. Bit 0 reads 0.
   * - 0x064
     - ERR_PORT
     - W1C
     - 0
     - [3:0] integrity error per port, [11:8] availability error per port.
   * - 0x068
     - ERR_FIRST
     - RO, [31] W1C
     - 0
     - [4:0] source, [9:8] core, [31] valid.
   * - 0x06C
     - ERR_STAMP_LO
     - RO
     - 0
     - First error stamp bits 31:0.
   * - 0x070
     - ERR_STAMP_HI
     - RO
     - 0
     - [15:0] first error stamp bits 47:32.
   * - 0x080
     - SAFE_RELEASE
     - WO
     - n/a
     - [1:0] group mask.
   * - 0x084
     - ISOLATED
     - RO
     - 0
     - [3:0] isolated (held in warm reset), [11:8] untested.
   * - 0x088
     - ISO_RELEASE
     - WO
     - n/a
     - [3:0] core mask.
   * - 0x08C
     - SELFTEST_EXP_LO
     - RW
     - 0
     - Expected signature bits 31:0.
   * - 0x090
     - SELFTEST_EXP_HI
     - RW
     - 0
     - Expected signature bits 63:32.
   * - 0x094
     - SELFTEST_STATUS
     - RO
     - 0
     - [3:0] last signature matched, [11:8] last signature mismatched, per core.
   * - 0x0A0
     - CST_CTRL
     - RW, [8] W1S
     - 0
     - [2:0] ENTRY, [8] START (reads 0).
   * - 0x0A4
     - CST_STATUS
     - RO
     - 0
     - [0] busy, [1] pass, [2] fail, [3] refused.
   * - 0x0C0
     - FW_CTRL
     - W1S
     - 0
     - [0] PENDING (reads the pending state).
   * - 0x0C4
     - FW_STATUS
     - RO
     - 0
     - [0] pending, [1] parity error.
   * - 0x100 + 16n
     - REGION_BASE[n]
     - RW
     - 0
     - [27:0] first granule of region n (n = 0 to 15).
   * - 0x104 + 16n
     - REGION_LIMIT[n]
     - RW
     - 0
     - [27:0] last granule of region n.
   * - 0x108 + 16n
     - REGION_CTRL[n]
     - RW
     - 0
     - [0] EN.

All other offsets are unmapped, including 0x10C + 16n and everything from 0x200 up.

Status registers
----------------

.. list-table:: JOIN_STATUS (0x020)
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Meaning
   * - [1:0]
     - Join state (``join_state_e``): 0 idle, 1 barrier, 2 drain.
   * - [7:4]
     - Call mask.
   * - [11:8]
     - Cores that have arrived and are held. An arrival shows from the cycle after it.
   * - [15:12]
     - Accepted cores.
   * - [17:16]
     - Size of the last join that opened.
   * - [24]
     - refused. Set by a refused APB or trigger request, cleared when a join opens.
   * - [25]
     - opened. Set when a join opens, cleared by a refused APB or trigger request.

The masks in bits 15:4 clear when the join state returns to idle. A refused REQUEST write
changes neither refused nor opened, because its SLVERR already tells the requester.

.. list-table:: GROUP_STATUS (0x024), byte c for core c
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Meaning
   * - [8c]
     - member of a group
   * - [8c+1]
     - group number
   * - [8c+3:8c+2]
     - slot
   * - [8c+4]
     - isolated (held in warm reset)
   * - [8c+5]
     - untested
   * - [8c+6]
     - platform warm reset request of this core is high (as registered at the frame
       boundary, whether or not it is acted on). It reads 1 from the second cycle after
       the request is first sampled high.

.. list-table:: GROUP0 (0x028) and GROUP1 (0x02C)
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Meaning
   * - [2:0]
     - State (``group_state_e``): 0 none, 1 locked, 2 exit, 3 quiesce, 4 reset,
       5 release, 6 safe.
   * - [7:4]
     - Live members.
   * - [9:8]
     - Size at formation. A degraded triple reads size 3 with two members.
   * - [13:12]
     - Port of the group.

Side effects
------------

.. list-table:: Register side effects
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Effect
   * - JOIN_CMD
     - A write is a join request of size PWDATA[1:0]. A refusal is reported in JOIN_STATUS,
       not by PSLVERR.
   * - CYCLE_LO
     - A read latches counter bits 47:32 into CYCLE_HI. The counter is 0 in the first
       cycle after ``rst_ni`` is released and wraps after 2^48 cycles.
   * - ERR_STATUS, ERR_PORT
     - Writing 1 clears a bit. An ERR_PORT bit drives its pin, so clearing it returns the
       pin to healthy within two cycles after the access phase unless a new error occurs.
   * - ERR_FIRST
     - Writing 1 to bit 31 clears valid and re-arms the record. Source, core and stamp
       keep their values until the next record. Other bits ignore writes.
   * - SAFE_RELEASE
     - Dissolves each named group that is in the safe state. Other groups are ignored,
       without PSLVERR.
   * - ISO_RELEASE
     - Releases each named core from isolation as a free, untested core and clears its
       SELFTEST_STATUS bits. PSLVERR and nothing done if any named core is not isolated or
       its port still carries a group.
   * - SELFTEST_STATUS
     - A match sets the core's pass bit and clears its fail bit, a mismatch the reverse.
   * - CST_CTRL
     - Writing 1 to START requests a comparator self-test of the entry that CST_CTRL holds
       after the same write.
   * - FW_CTRL
     - Writing 1 to PENDING requests a copy of the shadow set. Writing 0, or 1 while
       pending, has no effect.
   * - TIMER_*, HEARTBEAT
     - The minimum is applied to the value after the byte strobes are merged.
   * - RESTORE_LO, RESTORE_HI
     - Read by members when they leave the join's reset step, so they must not change
       while a join runs.
   * - ELIGIBLE
     - Used by the next join snapshot.
   * - WIN_BASE
     - Decodes accesses handed over from the next cycle. An access already presented at
       the port keeps its decode. Pending window accesses are not affected. A group's
       access is decoded with the base of its slot-0 handover for every member's copy,
       including the copy that counts as the member's EXIT arrival.

PSLVERR rules
-------------

.. list-table:: APB error responses
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Response
   * - Read or write of an unmapped offset
     - PSLVERR, PRDATA 0, no effect.
   * - Write to an RO register
     - PSLVERR, no effect.
   * - Read of a WO register
     - PRDATA 0, no error.
   * - Write to a region register while FW_STATUS.pending is set
     - PSLVERR, ignored.
   * - ISO_RELEASE naming a core that is not isolated or whose port carries a group
     - PSLVERR, nothing done.
   * - Refused JOIN_CMD, refused CST START, SAFE_RELEASE of a group not in safe state
     - No error. See JOIN_STATUS and CST_STATUS.

Software contract
=================

Joining. A called core sees the machine software interrupt, which it shares with the
platform, so the handler first reads STATUS and joins only if ``call`` is set. It saves
its context, executes a full fence (``fence iorw, iorw``) so that no older store is still
inside the core, and reads JOIN with an 8-byte load. A return value of 1 means rejected,
and the handler returns. An accepted core does not return from the read. It restarts at the
restore vector with the port owner's hart ID, and the restore code loads the group's task.

Leaving. Each member executes a full fence and reads EXIT. On 0 the core is free again
and reads STATUS to learn its core index, because its hart ID input was the owner's
while it was a member. On 2 the group had a transaction outstanding, so software fences
again and retries. On 1 the core was in no group.

Rejoin after the safe state. Software reads ERR_FIRST and ERR_STATUS, clears the ERR_PORT
bits once the safety manager has acted, and writes SAFE_RELEASE. It writes SELFTEST_EXP,
then ISO_RELEASE for the isolated cores whose port carries no group. Each released core
runs its self-test and writes its signature to SELFTEST with one 8-byte store. A core with
its pass bit set in SELFTEST_STATUS takes part in the next join if its ELIGIBLE bit is
set.

Comparator self-test. Software picks an entry whose cores are in no group and not in a
running join, writes ENTRY and START, checks that CST_STATUS.refused is clear and polls
busy until it clears, then reads pass and fail.

Moving a firewall region. The active set changes only as a whole, so a half-written
region cannot come into force. Software waits until FW_STATUS.pending reads 0, writes the
shadow registers that change, writes 1 to FW_CTRL.PENDING and polls FW_STATUS.pending
until it reads 0. With no group the copy is made at once. With a group it waits for the
next group boundary. For example, to move region 3 from granules 0x80000 to 0x800FF to
granules 0x90000 to 0x900FF, software writes REGION_BASE[3] = 0x90000 and REGION_LIMIT[3]
= 0x900FF, then sets PENDING. Until the copy the old range stays protected. If both
ranges must be protected for a while, software enables a second region for the new range
first and retires the old one with a second commit.

Contention
==========

.. list-table:: Requests that meet on one resource
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two JOIN reads arrive in one cycle
     - Both are held. If they complete N, the rotating pointer decides between them and
       the loser is rejected.
   * - A JOIN read and an EXIT read in one cycle (different cores)
     - Independent. Order is free.
   * - REQUEST write, APB JOIN_CMD and trigger in one cycle
     - APB first, then REQUEST writes in port index order, then the trigger. Only the
       first can open the join, the others are refused.
   * - A join request while a join runs
     - Refused.
   * - APB write to a region register in the cycle the shadow set is copied
     - PENDING is still set in that cycle, so the write gets PSLVERR and is ignored.
   * - PENDING written in the cycle of a group boundary
     - The boundary does not take it. The copy is made in the next cycle if no group
       exists, otherwise at the following boundary.
   * - A window access whose address also lies in an enabled firewall region
     - The window wins. The access is answered locally and not refused.
   * - A window write and a firewall refusal on one port
     - Both are local write answers and leave in AW order, behind earlier writes.
   * - A window read and a firewall refusal on one port
     - Independent channels. Order between the R and the B is free.
   * - Platform warm reset request of a free core, as registered at the frame boundary,
       and its held read (JOIN in the barrier, or any read behind a pending local answer)
       in one cycle
     - The reset wins. The pending window access is dropped unanswered, and a JOIN
       arrival is not counted in that cycle.
   * - Warm reset request of an accepted core during the drain
     - The join is abandoned (ERR_JOIN_ABANDON). From the first cycle of the reset step
       the request is a member's request instead.
   * - Comparator self-test start during a join
     - Refused if either core of the entry is called or accepted, otherwise started.
   * - Join opening during a comparator self-test
     - The entry's two cores are left out of the snapshot.
   * - Comparator self-test start in the cycle a join opens
     - The join is taken first. The start is refused if either core is in the new
       snapshot.
   * - ISO_RELEASE of a core whose port carries a group
     - PSLVERR, nothing done for any named core.
   * - A SUCCESS answer decided in cycle a and a group error judged in cycle a or earlier
     - The error wins (see `Errors against the answer`_). For a safe-state error no member
       takes the answer, the EXIT reads are dropped and the group enters the safe state.
       An outvoted member is isolated, not released, and the other two leave.
   * - A group error judged after cycle a, before the last release
     - Members already released stay free and keep running. The others are held in the
       safe state. The error lights all ports the group had.
   * - An EXIT retry in the cycle after a BUSY answer's R handshake
     - Counted. The arrival bits were cleared when the BUSY code was chosen.
   * - The port owner's warm reset request and a SUCCESS answer decided in cycle a
     - A request seen in a-1 or earlier wins: group warm reset, no answer. One seen from a on
       waits for the owner's release.
   * - SAFE_RELEASE of a group not in the safe state
     - Ignored, no error.
   * - Two errors in one cycle
     - Both sticky bits are set. ERR_FIRST takes the lower source number, and for one
       source the lowest named core.
   * - A safety-region write in the cycle a group dissolves
     - The group takes no request between the SUCCESS code and a member's release (see
       `Leaving a group`_). From its release cycle the member's port is free, so the write
       passes the firewall and is refused with SLVERR.

Targets
=======

These are the specification's limits. Fault coverage is counted by stuck-at fault
simulation of the synthesized netlist under lock-mode traffic.

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Limit
   * - Added latency on a pair leader's path
     - 0 cycles.
   * - Added latency on the voted path
     - At most 5 cycles under full backpressure, not counting cycles in which the
       interconnect holds the channel's ready low.
   * - Detection in a pair
     - The integrity pins show the error within 4 cycles of the leader driving the
       divergence.
   * - Detection in a triple
     - Within 5 cycles of member 0 driving the divergence.
   * - Join
     - The leader leaves warm reset within 32 cycles after the later of the last accepted
       JOIN arrival and the drain's completion.
   * - Exit
     - The last member is released within 8 cycles of the last member's EXIT read.
   * - Fault coverage
     - At least 99 percent of activated stuck-at faults in the comparator, voter,
       sequencer and firewall are detected within the detection bound or have no
       effect at the ports, with faults classified as in "A Reconfigurable Generic
       Dual-Core Architecture" (section VI.A).
