======
Layout
======

The frame has about 103,000 cells, well past the 40,000 that the requirements allow for
a block laid out whole, so ``make pnr`` lays it out unit by unit. Each unit is synthesized on its own, placed and routed
by the stock OpenROAD flow scripts for ASAP7 at the slow (WC) and fast (BC) corners, and
its routed netlist is proved equal to its RTL. All units share one flow setting file
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/pdl_unit.sdc``). The units and
their top modules are listed in ``syn/pnr/units.txt``. Two of them are small wrappers in
``syn/pnr/`` that put two RTL modules side by side (replication with deskew, and the voter
with the voted path). The port unit is placed four times but comes in two kinds, ports 0
and 1 with the voted path and ports 2 and 3 without it, so each kind is laid out once.
No unit is over 40,000 cells, so none is split further. The frame has no memory macros.
The synchronizers, the lock pins and the few gates in ``pdl_frame`` itself belong to no
unit and are not laid out.

Every port of a unit has a minimum and a maximum delay, from these rules:

.. list-table:: Port budgets of the unit constraints
   :header-rows: 1

   * - the port meets
     - maximum delay
     - minimum delay
   * - a frame port
     - 30 percent of the period outside, the frame's own budget
     - 0
   * - a register stage in another unit (register, at most two gates, port buffer)
     - due 300 ps after the clock, seen 90 ps later for the frame wiring
     - 15 ps
   * - logic in another unit
     - the period less 90 ps of wiring, split evenly between the two units
     - 15 ps
   * - a long output and the input that receives it
     - the driver keeps 70 percent of the period, the receiver gets the rest less the wiring
     - 15 ps
   * - a value made from a frame input in the same cycle (the deskew outputs)
     - due at 55 percent of the period, seen 90 ps later
     - 15 ps
   * - a frame-port value that already crossed another unit (``core_seq_exit_i``, ``core_seq_rfire_i``)
     - seen at 70 percent of the period plus the wiring
     - 15 ps

All ports are timed against a virtual copy of the clock with 80 ps of source latency,
which stands for the clock tree in front of the register at the other end. Clock
uncertainty is 50 ps for setup and 20 ps for hold. The reset is not buffered before
placement, so it is a false path until CTS and is timed from then on. The reset vectors
and hart IDs are quasi-static, as in the frame's constraints. The port lists behind each
rule are in ``syn/pnr/pdl_unit.sdc``. They hold module port names, so a change of the RTL
that keeps the ports needs no change there, and a renamed port stops the run.

``syn/pnr/unit_results.py`` reads each unit's reports and prints one row per unit. It fails
when a report or one of its sections is missing, when a line cannot be read, and on any
miss. A unit passes with every net routed, no router violation, no negative setup or hold
slack at either corner, and the equivalence proof passed.

Results of ``make pnr`` (area in square micrometres, slack in ps, time in minutes for
synthesis, layout and the equivalence proof together):

.. list-table:: Results of make pnr
   :header-rows: 1

   * - unit
     - cells
     - area
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - router violations
     - routed nets
     - equal to RTL
     - time
   * - port, ports 0 and 1
     - 10,200
     - 1,313
     - -235.9
     - 23.6
     - -187.5
     - 8.8
     - 0
     - 12,213 of 12,213
     - proved
     - 3.1
   * - port, ports 2 and 3
     - 9,541
     - 1,254
     - -233.3
     - 23.8
     - -186.9
     - 10.1
     - 0
     - 11,210 of 11,210
     - proved
     - 2.7
   * - replication and deskew
     - 33,315
     - 4,393
     - -242.9
     - 28.0
     - 5.1
     - 10.9
     - 0
     - 36,476 of 36,476
     - proved
     - 5.3
   * - compare matrix
     - 15,303
     - 2,006
     - 88.2
     - 50.8
     - 206.0
     - 6.5
     - 0
     - 17,081 of 17,081
     - proved
     - 1.8
   * - voter and voted path
     - 34,891
     - 4,825
     - -455.0
     - 35.5
     - -358.4
     - 13.4
     - 0
     - 36,673 of 36,673
     - proved
     - 3.2
   * - sequencer
     - 5,376
     - 628
     - -453.2
     - 53.5
     - -292.4
     - 6.0
     - 0
     - 6,063 of 6,063
     - proved
     - 1.6
   * - firewall region sets
     - 6,689
     - 913
     - 58.8
     - 17.1
     - 189.4
     - 12.6
     - 0
     - 7,802 of 7,802
     - proved
     - 1.1
   * - observer
     - 929
     - 122
     - 84.5
     - 22.0
     - 212.0
     - 8.2
     - 0
     - 1,169 of 1,169
     - proved
     - 0.8
   * - error unit
     - 4,625
     - 517
     - 45.7
     - 25.7
     - 180.7
     - 6.5
     - 0
     - 6,005 of 6,005
     - proved
     - 1.1
   * - register block
     - 6,886
     - 966
     - 49.3
     - 32.6
     - 184.5
     - 11.5
     - 0
     - 7,284 of 7,284
     - proved
     - 2.0

Cells are the logic cells after routing, with the clock tree and the repair buffers but
without taps and fillers. The five misses are all on paths that cross three or more units
within one clock cycle, so no split of the period closes them at unit level. They are
listed under known issues.

The gate-level test runs the synthesized frame netlist of ``make synth`` in the simulator
from unknown values, with the kit's functional cell models and no timing. It runs the
top-level tests ``top_pair_traffic`` and ``top_pair_join_request`` from ``dv/tests/``, with the
check of ``dv/gate/`` bound to the frame. That check fails the run if any AXI valid or ready,
warm reset, halt or interrupt line, safety-manager pin or the APB ready is unknown at any
clock edge from the first one after reset release (``make gatesim``).
