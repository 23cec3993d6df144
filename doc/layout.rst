======
Layout
======

The frame has about 127,000 cells after synthesis (``make synth``), well past the 40,000
that the requirements allow for a block laid out whole, so ``make pnr`` lays it out unit
by unit. Each unit is synthesized on its own, placed and routed by the stock OpenROAD flow
scripts for ASAP7 at the slow (WC) and fast (BC) corners, and its routed netlist is proved
equal to its RTL. All units share one flow setting file (``syn/pnr/config.mk``) and one
constraint file (``syn/pnr/pdl_unit.sdc``). The units and their top modules are listed in
``syn/pnr/units.txt``. Two of them are small wrappers in ``syn/pnr/`` that put two RTL
modules side by side (replication with deskew, and the voter with the voted path). The
port unit is placed four times but comes in two kinds, ports 0 and 1 with the voted path
and ports 2 and 3 without it, so each kind is laid out once. No unit is over 40,000 cells,
so none is split further. The frame has no memory macros. The synchronizers, the lock pins
and the few gates in ``pdl_frame`` itself belong to no unit and are not laid out.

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
rule are in ``syn/pnr/pdl_unit.sdc``, and a port on none of them is budgeted as logic in
another unit. They hold module port names, so a change of the RTL
that keeps the ports needs no change there, and a renamed port stops the run.

``syn/pnr/unit_results.py`` reads each unit's reports and prints one row per unit. It fails
when a report or one of its sections is missing, when a line cannot be read, and on any
miss. A unit passes with every net routed, no router violation, no negative setup or hold
slack at either corner, and the equivalence proof passed.

Results of ``make pnr NUM_CORES=3`` (area in square micrometres, slack in ps, time in
minutes for synthesis, layout and the equivalence proof together):

.. list-table:: Results of make pnr
   :header-rows: 1

   * - unit
     - cells
     - area
     - setup WC
     - setup TNS WC
     - hold WC
     - setup BC
     - hold BC
     - router violations
     - routed nets
     - equal to RTL
     - time
   * - port, ports 0 and 1
     - 11,046
     - 1,485
     - -256.1
     - -893.7
     - 29.9
     - -199.0
     - 12.5
     - 0
     - 13,090 of 13,090
     - proved
     - 1.9
   * - port, ports 2 and 3
     - 10,776
     - 1,448
     - -263.5
     - -888.0
     - 24.4
     - -199.0
     - 10.0
     - 0
     - 12,464 of 12,464
     - proved
     - 1.9
   * - replication and deskew
     - 34,462
     - 4,424
     - -209.7
     - -8,549.5
     - 22.5
     - 18.9
     - 9.0
     - 0
     - 37,673 of 37,673
     - proved
     - 3.6
   * - compare matrix
     - 15,269
     - 2,012
     - 26.3
     - 0
     - 50.1
     - 174.7
     - 12.2
     - 0
     - 17,034 of 17,034
     - proved
     - 1.7
   * - voter and voted path
     - 35,847
     - 4,940
     - -452.2
     - -36,732.9
     - 34.4
     - -359.1
     - 11.0
     - 0
     - 37,638 of 37,638
     - proved
     - 3.1
   * - sequencer
     - 7,172
     - 827
     - -344.7
     - -9,452.0
     - 42.5
     - -240.5
     - 9.7
     - 0
     - 8,122 of 8,122
     - proved
     - 1.6
   * - firewall region sets
     - 5,478
     - 786
     - 59.3
     - 0
     - 20.2
     - 192.3
     - 9.7
     - 0
     - 6,575 of 6,575
     - proved
     - 1.1
   * - observer
     - 940
     - 123
     - 86.4
     - 0
     - 24.6
     - 211.6
     - 7.4
     - 0
     - 1,181 of 1,181
     - proved
     - 0.8
   * - error unit
     - 4,891
     - 562
     - 30.4
     - 0
     - 25.8
     - 166.6
     - 6.5
     - 0
     - 6,290 of 6,290
     - proved
     - 0.9
   * - register block
     - 7,006
     - 983
     - 49.2
     - 0
     - 32.7
     - 185.8
     - 11.8
     - 0
     - 7,416 of 7,416
     - proved
     - 1.3

Cells are the logic cells after routing, with the clock tree and the repair buffers but
without taps and fillers. Five of the ten units meet: the compare matrix, the firewall
region sets, the observer, the error unit and the register block. The two port units, the
replication unit, the voter and the sequencer miss setup at WC, and all of them but the
replication unit miss it at BC too. Every unit is routed without a violation, meets hold at
both corners and is proved equal to its RTL.

Every miss is on a path that crosses three or more units within one clock cycle, so no
split of the period closes it at unit level. The worst path of each unit that misses is
taken from the WC setup report of ``make pnr``:

.. list-table:: Worst setup paths of make pnr at WC
   :header-rows: 1

   * - unit
     - path starts at
     - path ends at
     - slack (ps)
   * - port, ports 0 and 1
     - hold bit of the port control (``seq_port_ctrl_i`` bit 2)
     - W ready to the core (``port_core_rsp_o``)
     - -256.1
   * - port, ports 2 and 3
     - hold bit of the port control (``seq_port_ctrl_i`` bit 2)
     - W ready to the core (``port_core_rsp_o``)
     - -263.5
   * - replication and deskew
     - response of a port (``port_repl_rsp_i``)
     - parity error (``repl_err_parity_o``)
     - -209.7
   * - voter and voted path
     - deskewed compare values (``desk_vote_cmp_i``)
     - busy flag to the sequencer (``vote_seq_busy_o``)
     - -452.2
   * - sequencer
     - exit count (``core_seq_exit_i``)
     - window answer (``seq_port_win_o``)
     - -344.7

In the port, voter and sequencer paths the value passes straight through the unit, and its
input is seen after its output is due before any logic is counted, because the budgets at
both ends assume logic on one side only. The hold bit, for example, is made by the
sequencer from the port's own window request in the same cycle, so it arrives with the
logic-to-logic budget and the W ready leaves with it again. The port's window ready for the
exit count (``port_win_ready_o``) misses from the same hold bit. The replication path takes
13 cells, a selection and a parity tree among them, from a port response to the parity
error. The sequencer also misses into its
own registers, from ``core_seq_exit_i`` to the control-copy error flag (``seq_err_o``),
by -94.1 ps at WC.

At BC the fast-corner library as linked has no timing group for the A-to-Y arc of the XOR2
and XNOR2 cells, so static timing passes that arc by with a warning. Setup and hold at BC
are not checked through it.

The gate-level test runs the synthesized frame netlist of ``make synth`` in the simulator
from unknown values, with the kit's functional cell models and no timing. It runs the
top-level tests ``top_pair_traffic`` and ``top_pair_join_request`` from ``dv/tests/``, with the
check of ``dv/gate/`` bound to the frame. That check fails the run if any AXI valid or ready,
warm reset, halt or interrupt line, safety-manager pin or the APB ready is unknown at any
clock edge from the first one after reset release (``make gatesim``).
