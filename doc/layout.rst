======
Layout
======

The frame is laid out whole. ``make pnr`` synthesizes ``pdl_frame`` at the ASAP7 slow
corner, places and routes the flat netlist with the stock OpenROAD flow scripts for ASAP7
at 600 MHz, and proves the routed netlist equal to the RTL. The flow is set up by one file,
``syn/pnr/config.mk``, and timed by the frame's own constraints, ``syn/pdl_frame.sdc``,
which ``make synth`` reads too. The frame has no memory macros. The run leaves everything
in ``build/pnr/`` and ends with ``syn/pnr/results.py``, which prints the figures below and
fails the target on any miss. The tools behind each step are listed in ``tools/``.

Flow settings
=============

Timing is signed off at the slow (WC) and fast (BC) corners of the kit's NLDM libraries.
The core is sized for 45 percent utilisation at a square aspect ratio, and placement aims
at a density of 0.6. Setup and hold are repaired at both corners, hold with 10 ps of
margin. The frame has 4,597 signal pins, so they are spread over every track of M4 to M7.

Two hooks of the flow live beside ``config.mk``. ``reset_timing.tcl`` runs before CTS
and lifts the reset exception described below. ``final_report.tcl`` runs after the final
report and writes ``6_layout_summary.rpt`` (cells, area, utilisation, routed nets and the
worst and total negative slack at each corner) together with the worst setup and hold
paths of each corner.

Clock and ports
===============

The clock is 1,667 ps, with 50 ps of uncertainty for setup and 20 ps for hold. Until CTS
it is ideal with 340 ps of latency, about what the tree of some 19,000 registers takes at WC
after placement. The routed tree reaches the registers after about 250 ps at WC and 150 ps
at BC.

Every neighbour of the frame (cores, interconnect, APB requester, platform and safety
manager) runs on the cluster clock, so its registers sit behind a tree like ours. We time
each port with ``-reference_pin`` from the clock pin of one of our own leaf registers
(``plat_seq_reset_req_q[0]``, the warm reset request stage), so that the neighbour's clock
arrives when ours does at either corner. Synthesis reads that pin as the plain clock. Our
first layout run used a virtual clock with one fixed latency (340 ps) instead. No single
figure suits both corners, so that run inserted 17,762 hold buffers and still missed hold
at BC by 12.8 ps, on outputs whose far register was taken to see its clock 340 ps late.
Should the register lose its name, the constraints fall back to a virtual clock at the
same latency, and ``results.py`` refuses the run because a port delay lacks the reference
pin. OpenSTA takes the reference pin at zero ideal latency, so the hold report of ``make
synth`` (``syn/hold.tcl``) drops the clock's latency before it times the netlist.

Every port has a maximum and a minimum delay, taken from what the interface specification
asks of each neighbour in its sections "Clock, reset and synchronizers" and "Path
latency":

.. list-table:: Port delays
   :header-rows: 1
   :widths: 34 12 12 42

   * - ports
     - maximum (ps)
     - minimum (ps)
     - reason
   * - core AXI requests, halt and WFI status, interconnect responses, APB request
     - 500
     - 30
     - 30 percent of the period on the neighbour's side of a same-cycle path, as the
       specification gives for the pass-through paths. The minimum is the fastest
       clock-to-q of a neighbour's register at BC.
   * - AXI answers to the cores, AXI requests to the interconnect, APB answer
     - 500
     - -10
     - the same 30 percent. The minimum keeps the 10 ps that a register at the far end
       needs held at BC.
   * - warm reset, halt request and interrupts to the cores, safety-manager pins, reset
       vectors and hart IDs to the cores
     - 500
     - -10
     - the neighbour's 30 percent, since the specification asks for nothing tighter.
       Reset vectors and hart IDs are timed in full because their selects change with
       the groups.
   * - platform halt and warm reset requests, ``rst_ni``
     - 500
     - 30
     - synchronous platform inputs, one of them passed to a free core in the same cycle
   * - platform interrupts, join trigger, platform reset vectors and hart IDs
     - 500
     - 30
     - carried for completeness under the exceptions below

Timing exceptions
=================

.. list-table:: Exceptions
   :header-rows: 1
   :widths: 40 60

   * - exception
     - reason
   * - false path from the platform interrupts and the join trigger
     - asynchronous, and each reaches only its two-flop synchronizer
   * - false path from the platform reset vectors and hart IDs
     - quasi-static, they change only while every core that uses them is held in warm
       reset, and not in the last two cycles before it leaves warm reset
   * - false path from ``rst_ni`` to the asynchronous reset pins of the registers, until
       CTS
     - the net is unbuffered until placement buffers it, so only data pins are timed
       before that. From CTS on, recovery and removal are timed from ``rst_ni`` like any
       other input.

The constraints also set a maximum fanout of 8 and a maximum transition of 120 ps. These
are design rules for buffering, not exceptions.

Results
=======

Results of ``make pnr PNR_THREADS=4`` on the RTL of this commit (area in square micrometres,
slack in ps, time in minutes on a shared 8-core machine):

.. list-table:: Results of make pnr
   :header-rows: 1

   * - figure
     - value
   * - cells (logic, clock tree and repair buffers, ties; no taps or fillers)
     - 147,876
   * - area
     - 19,281.9
   * - utilisation
     - 49.8 percent
   * - setup slack WC / BC
     - +63.1 / +339.9 (no negative slack at either corner)
   * - hold slack WC / BC
     - +28.8 / +9.4
   * - router violations
     - 0
   * - routed nets
     - 148,675 of 148,675
   * - routed netlist equal to the RTL
     - proved
   * - time (synthesis, layout, equivalence)
     - 0.3, 5.6 and 0.9

The worst paths at each corner are:

.. list-table:: Worst paths of make pnr
   :header-rows: 1
   :widths: 14 36 36 14

   * - check
     - from
     - to
     - slack (ps)
   * - setup WC
     - ``core_frame_req_i[267]``
     - ``frame_core_rsp_o[449]``
     - 63.1
   * - hold WC
     - ``core_frame_req_i[887]``
     - ``gen_port[2].u_port.u_fw_stage.u_decision_true/granule_q[22]``
     - 28.8
   * - setup BC
     - ``core_frame_req_i[1168]``
     - ``frame_core_rsp_o[449]``
     - 339.9
   * - hold BC
     - ``u_deskew.delay1_q[935]``
     - ``u_deskew.delay2_q[935]``
     - 9.4

The worst setup path at WC runs from a core request input to a core response output, both
timed with the port budgets of the constraints. The paths that missed in the earlier unit-by-unit
layout meet once the frame is laid out whole. In an earlier run of this flow, before the
sequencer registered the handshakes, the sequencer's control copy to a core's AXI answer
had 81.6 ps of setup slack at WC, a port response through the replication unit into the
error unit 175.5 ps, and the voted path into the sequencer 280.2 ps. These were found by
the cell names of each unit, which the flat netlist keeps for most cells but not all. A
core's EXIT read into the window answer could not be picked out that way and is covered
only by the frame's worst slack.

``syn/pnr/results.py`` reads the summary, the final constraints, the router's log and its
violation report, the worst-path reports of both corners, the equivalence result and the
run times. It fails
when any of them is missing, when a line cannot be read, and on any miss: an unrouted net,
a router violation, negative setup or hold slack at either corner, or an equivalence run
that did not prove the netlists equal.

XOR2 and XNOR2 cells at BC
==========================

Static timing warns, at BC, that the fast-corner library's A-to-Y group of XOR2x1, XOR2x2,
XNOR2x1 and XNOR2x2 has no match in the cell as linked, and passes that group by. The
fast-corner cells carry three A-to-Y groups (positive unate when B is low, non-unate, and
negative unate when B is high), and the slow-corner cells, which the design is linked
to, carry only the two conditional ones. The group that is passed by is the non-unate
one. Its delay tables are equal to one of the two conditional groups in every case, and
the conditional groups are used at BC: ``report_dcalc`` at BC on one instance of each of
the four cells gave all four A-to-Y transitions from the fast-corner library. Setup and
hold at BC are therefore checked through these arcs, and the cells are kept.

Gate-level test
===============

``make gatesim`` runs the synthesized frame netlist of ``make synth`` in the simulator from
unknown values, with the kit's functional cell models and no timing. It runs the
top-level tests ``top_pair_traffic`` (seeds 1 and 2) and ``top_triple_join`` (seeds 1 to
4), with the check of ``dv/gate/`` bound to the frame. That check fails the run if any AXI
valid or ready, warm reset, halt or interrupt line, safety-manager pin or the APB ready is
unknown at any clock edge from the first one after reset release. All six runs passed on
this commit.
