================
Fault simulation
================

The frame's own safety logic has to catch its own faults. The requirements ask that at least
99 percent of the activated stuck-at faults in the comparators, the voter, the sequencer and
the firewall are detected within the bound, or have no effect at the ports. ``make faultsim``
measures this on the synthesized netlists of those units under lock-mode traffic, and
classifies every fault as the fault-injection experiments of "A Reconfigurable Generic
Dual-Core Architecture" (section V, with the classes of its table I) do. The error unit's
answer gate, which holds an exit's answer back after a judged error, is simulated as a unit
of its own as well, under the same target. It runs outside CI.

How a run works
===============

Netlists
--------

Each unit is synthesized on its own with the ASAP7 slow-corner libraries and the frame's
clock period of 1,667 ps, and written as one flat netlist (``tools/faultsim_synth.sh``).
Kept modules, such as the sequencer's two table copies, the two decision copies of the
firewall stage and the answer gate's complement form, keep their path in the cell names, so
a fault can be told apart by copy.

.. list-table:: Fault-simulated units
   :header-rows: 1
   :widths: 22 30 12 36

   * - Unit
     - Netlist top
     - Instances
     - Contains
   * - compare matrix
     - ``pdl_compare_matrix``
     - 1
     - six comparators, phase and self-test routing
   * - voter
     - ``pdl_voter``
     - 1
     - both selection copies, their rail check and the complement flags
   * - sequencer
     - ``pdl_sequencer``
     - 1
     - both table copies and the copy check
   * - firewall sets
     - ``pdl_firewall``
     - 1
     - active region set, its parity and the commit
   * - firewall stage
     - ``pdl_fw_stage``
     - 4, one per port
     - the three-register stage and both decision copies (``pdl_port_fw_decision``)
   * - answer gate
     - ``pdl_error_gate``
     - 1
     - both forms of the ports' answer hold and of the isolation hold to the sequencer
       (the complement form is ``pdl_error_gate_comp``)

Kyupy reads the netlists. It knows no ASAP7 cell, so ``dv/faultsim/liberty_cells.py`` reads
the logic function of each cell used from the Liberty files of the flow scripts at run time
and writes it as Kyupy primitives. A flop becomes a Kyupy flop whose state is a
pseudo-primary input and output. Its asynchronous set and reset act at the next clock edge,
as in Kyupy's own libraries, and every cycle in which ``rst_ni`` is low is evaluated twice, so
that the outputs of that cycle already show the reset state as they do in the RTL.

Workload
--------

The stimulus comes from these top-level tests, run once in the simulator with a recorder
(``dv/faultsim/pdl_fs_probe.sv``) bound into every faulted unit and onto the frame's ports
from the file list ``dv/faultsim/record.f``. The normal tests do not read that list.

Every port of a faulted unit but its clock is listed once, in declaration order, in
``dv/faultsim/units.txt``. ``dv/faultsim/gen_sv.py`` writes the unit recorders
(``pdl_fs_bind.sv``) and the replay's forces (``pdl_fs_replay_units.svh``) from that list,
and both files are committed with it. A run stops before any simulation if a netlist's ports
differ from the list or if the written files are not what the list gives, so a port added to
a unit must be added to ``units.txt`` and the generator run again.

.. list-table:: Workload
   :header-rows: 1
   :widths: 40 10 20 30

   * - Test
     - Seed
     - Group
     - Bound (cycles)
   * - ``top_pair_traffic``
     - 1
     - pair
     - 4
   * - ``top_triple_join``
     - 1
     - triple
     - 5
   * - ``top_pair_diverge_payload_leader``
     - 1
     - pair
     - 4
   * - ``top_pair_diverge_valid_checker``
     - 1
     - pair
     - 4
   * - ``top_triple_outvote_slot1``
     - 1
     - triple
     - 5
   * - ``top_fw_refuse``
     - 1
     - pair and two free cores
     - 4
   * - ``top_triple_join``
     - 3
     - triple
     - 5

The workload runs ``top_triple_join`` in two seeds, so the runner keys every record, good
port record and null replay by test and seed.

The recorder writes one line per rising clock edge with the unit's inputs and outputs as the
unit's flops see them at that edge. Cycle k in this document is the period that ends at
edge k. Before any fault is simulated, the fault-free netlist must reproduce every recorded
RTL output in every cycle from the first reset on, in every test, or the run fails.

Faults
------

A fault is a stuck-at-0 or stuck-at-1 on a net (at its driving pin or port) or on a reading
cell pin. Kyupy places these on its lines: it builds one line per net stem and, with branch
forks, one per reading pin. Kyupy has no fault collapsing of its own, so we collapse only
what its line model makes equal: a net that has exactly one reader has the same two faults at
its driver and at that reader, and they are counted once. Clock pins and nets are left out,
because the simulation has no clock, and so are nets that reach no unit output (the unused
carry outputs of full adders and the unread input bits).

Activation
----------

Kyupy's ``LogicSim`` simulates the combinational core, and we iterate the cycles ourselves,
copying the flop inputs back to the flop outputs after each. ``LogicSim`` injects one fault
line per propagation, so ``dv/faultsim/kernel.py`` keeps its schedule and value arrays and
replaces the propagation with one that puts a different fault into each of up to 4,095
parallel slots, slot 0 staying fault-free. A fault is activated in a test when a unit output
differs from the recorded good output in some cycle out of reset, and the first such cycle
is its first deviation. Cycles with ``rst_ni`` low do not count, because the pins show
nothing during reset. A fault that changes no unit output in any test is not activated.

Effect at the ports
-------------------

An activated fault is carried to the ports by a replay. The netlist's faulty outputs, from the
first deviation to the end of the recorded test, are written to a file and the test is run
again in the simulator with ``dv/faultsim/replay.f``, whose module forces the unit's outputs
to those values from the first deviation on and never releases them. The run ends after the
last recorded cycle. Faults whose faulty output streams in a test are identical share one
replay.

The force is one assignment to the concatenation of all the unit's outputs, in the
recorder's order, so no bit position is written down anywhere. The replay file gives the
output width, and the replay stops with an error if it differs from the width of that
concatenation.

Before any fault is replayed, every unit instance is replayed in every test with its own
good outputs, from the first cycle out of reset (a null replay). The frame's port record must
then equal the good run's in every cycle, and so must the unit's inputs, or the run fails and
prints the first differing cycle and port. This catches a force on the wrong bits or in the
wrong cycle. It cannot show that a force reaches the ports at all. That was tried by hand,
outside ``make faultsim``, with a single bit changed in a null replay file: the copy error
output of port 0's firewall stage and one lock rail of port 0 from the sequencer each showed
on the pins of port 0.

A fault is replayed in the first test of the workload that activates it and in one more
activating test drawn at random, where there is one. Each test is classified on its own, from
that test's first deviation, and the fault takes the worse of the two classes. From worst to
best the order is: not detected with effect, detected during or after effect, not detected
without effect, detected before effect, detected without effect. An effect at the ports thus
ranks above a latent fault. The report gives, per unit, how many faults ran in two tests, how
many got different classes in them, and how many escaped only in the second.

The replay is open-loop. The forced outputs are computed from the good run's unit inputs,
so they are exact only until the frame's reaction reaches the unit's own inputs. The replay
records the unit's inputs, and the report gives how many replays saw them change and how
soon.

Classes
-------

The frame's ports are compared cycle by cycle with the good run from the first deviation on.

- Effect: an AXI request to a port or a response to a core differs, a lock pair differs, or
  an integrity or availability error shown in the good run is missing. The run of the
  testbench stopping early counts as an effect as well.
- Detection: an integrity or availability pair of any port shows an error (a value other
  than the phase pair) in a cycle where the good run's pair shows none, or a lock pair shows
  00 or 11 (neither free nor locked) where the good run's does not. The lock rails come from
  the two table copies, so the safety manager decodes such a pair as an error. Detection
  counts only within the bound after the first deviation, 4 cycles in a pair and 5 in a
  triple.

A fault detected in time is detected without effect, before its effect, or during or after
its effect. Any other fault is not detected, with or without effect. The figure is the
share of activated faults that are detected in time or have no effect.

Sampling
--------

A unit with more than 4,095 collapsed faults has a random sample of 4,095 simulated. Of the
activated faults of each unit, 250 are drawn at random and replayed, all of them where fewer
are activated. Both draws use Python's ``random`` seeded with ``2026:<unit>``, and the second
test of each fault is drawn with the seed ``2026:<unit>:tests``. Where a figure comes from a
sample, it is an estimate and its 95 percent Wilson interval is given.

The size of the replay sample is set by the run time. A replay is a full simulator run of its
test, and most of its cost is building the frame, so every replay costs about the same
whatever the length of the test. Kyupy's cost goes with the cycles of the workload and the
size of the netlist, and only weakly with the number of faults in a pass. The replays
therefore take most of a run. We aim at about 40 minutes on 6 jobs of an otherwise idle
machine, which we expect to hold about 2,500 replays, and spend them on 250 faults per unit in
up to two tests rather than on 500 faults in one. With 250 faults and no escape, the interval
of a unit starts at 98.5 percent, and one escape gives 97.8 to 99.9. A larger sample narrows
this slowly, while a second test finds escapes that a one-test replay misses at any sample
size. The 4,095 simulated faults are kept. Every unit has several hundred activated faults
among them, and a draw from a random sample is still a random sample of the unit's faults.

The run under `Results`_ is larger than the defaults. It replays every activated fault of the
voter and 500 of each other unit, in the first test that activates each fault, with the
options ``--tests-per-fault 1`` and
``--replay-limit voter=4095,compare_matrix=500,sequencer=500,firewall=500,fw_stage=500``. We
sized it from the null replays of a stopped trial run, which cost
about 10 s of one job each under the load of the shared machine. The same sample in two
tests per fault would have needed about twice the replays and did not fit the time we had,
so the voter and the sequencer were run again in two tests per fault on their own (see
`Two tests per fault`_).

.. list-table:: Steps of a run
   :header-rows: 1
   :widths: 34 40 26

   * - Step
     - Cost grows with
     - Runs in parallel by
   * - synthesis of the six units
     - cells
     - unit, one after another
   * - recording of the seven tests
     - tests
     - test
   * - null replays
     - unit instances and tests (63 runs)
     - unit and test
   * - good-machine check and activation
     - cycles of the test and lines of the netlist
     - unit and test
   * - replay files
     - cycles of the test, and the width of the unit's outputs
     - unit and test
   * - replays
     - replayed faults and their tests
     - fault and test

``make faultsim FAULTSIM_JOBS=6`` runs up to six simulations or Kyupy processes at a time,
two by default. The good-machine check, activation and replay files run in one process per
unit and test, the larger units first, and replays start as soon as a unit's files are
written. Replays of every fault's first test go ahead of any second test. Each replay's class
is added to ``replays.jsonl`` in the build folder as it ends, and escapes are printed at
once, so a run that is stopped can still be read. The run ends by printing the time spent in
each step, so the sample can be sized again from the last run with ``FAULTSIM_ARGS``, for
example ``FAULTSIM_ARGS="--replay-limit compare_matrix=400 --tests-per-fault 1"``.
The simulator keeps its build of the frame in the build folder between runs, which cuts a
replay to about a third of a full run (``tools/README.rst``).

Three more options serve diagnosis. ``--null-replay-only`` stops after the null replays.
``--skip-tests`` leaves named workload tests out, and the run prints them and lists them in
``report.json``. ``--sites`` simulates only the faults whose printed description matches an
expression, for example ``--units sequencer --tests-per-fault 7 --sites 'seq_stat_o\[16\]'``
replays every activated fault on that output bit in every test that activates it. Figures
from such a run are not the unit's figures.

The run fails if a netlist's ports differ from ``units.txt``, if the good machine differs
from the RTL, if a null replay does not reproduce the good run, if a recording or replay run
does not complete, or if the figure of any unit, or the pooled figure, is under 99 percent.
It writes every replayed fault's class to ``report.json`` in its build folder.

Results
=======

The figures below are from one run of this command on commit ``ed6d405``, whose RTL
carries every detection listed under `Escapes`_, the voter's two-rail flags, push and
controls and the ports' control parity among them (design review FS-9 to FS-11)::

    make faultsim FAULTSIM_JOBS=4 FAULTSIM_ARGS="--tests-per-fault 1 --replay-limit voter=4095,compare_matrix=500,sequencer=500,firewall=500,fw_stage=500"

Each replayed fault ran only in the first test that activates it. The run took 78 minutes on
4 jobs of a shared machine under a load average of 50 to 80, of which Kyupy took the first
35, and 1,795 distinct replays averaged 5.7 s. Every unit meets the target.

All 56 null replays reproduced the good run's ports and unit inputs in every cycle.

The answer gate became a unit, and the sequencer gained its complement table output and
its check of the isolation hold rails, after this run, so the figures below are of the
earlier RTL and the answer gate has no figure yet. On the RTL with the gate,
``make faultsim FAULTSIM_ARGS="--null-replay-only"`` synthesized all six units (the answer
gate has 549 cells, 43 of them registers) and all 63 null replays reproduced the good run's
ports and unit inputs. A small sample of the gate alone,
``make faultsim FAULTSIM_ARGS="--units error_gate --replay-limit error_gate=60 --tests-per-fault 1"``,
activated 1,280 of its 4,095 simulated faults and replayed 60 of them. All 60 were detected
in time (49 before an effect, 11 without one), an interval of 94.0 to 100 percent that is
too wide to stand for the unit's figure.

Run on the RTL with the answer gate
-----------------------------------

The RTL with both holds formed twice and the sequencer's rail check was run at a reduced
size, because the release size did not fit the time we had::

    make faultsim FAULTSIM_JOBS=6 FAULTSIM_ARGS="--tests-per-fault 1 --replay-limit voter=150,compare_matrix=150,sequencer=150,firewall=150,fw_stage=150,error_gate=150"

All 63 null replays reproduced the good run. Kyupy was done after 1,520 s, and the run took
40 minutes on 6 jobs of a loaded machine. No replayed fault escaped.

.. list-table:: Reduced run on the RTL with the answer gate (``make faultsim``)
   :header-rows: 1
   :widths: 22 10 14 14 14 26

   * - Unit
     - Cells
     - Activated
     - Replayed
     - In time or no effect
     - 95 percent interval
   * - compare matrix
     - 13,293
     - 2,897 of 4,095
     - 150
     - 150
     - 97.5 to 100
   * - voter
     - 549
     - 1,339 of 3,650
     - 150
     - 150
     - 97.5 to 100
   * - sequencer
     - 6,938
     - 1,944 of 4,095
     - 150
     - 150
     - 97.5 to 100
   * - firewall region sets
     - 3,525
     - 1,284 of 4,095
     - 150
     - 150
     - 97.5 to 100
   * - firewall stages
     - 3,997
     - 816 of 4,095
     - 150
     - 150
     - 97.5 to 100
   * - answer gate
     - 549
     - 1,280 of 4,095
     - 150
     - 150
     - 97.5 to 100

The pooled figure is 900 of 900 (99.6 to 100 percent). The tables below are of the earlier,
larger run.

.. list-table:: Faults per unit (``make faultsim``)
   :header-rows: 1
   :widths: 22 12 14 14 12 14 12

   * - Unit
     - Cells
     - Faults
     - Collapsed
     - Left out
     - Simulated
     - Activated
   * - compare matrix
     - 13,293
     - 135,422
     - 120,664
     - 2,355 sites
     - 4,095
     - 2,899
   * - voter
     - 549
     - 4,488
     - 3,650
     - 71 sites
     - 3,650
     - 1,339
   * - sequencer
     - 6,743
     - 60,348
     - 51,270
     - 1,817 sites
     - 4,095
     - 1,872
   * - firewall sets
     - 3,525
     - 35,452
     - 27,248
     - 1,514 sites
     - 4,095
     - 1,284
   * - firewall stages
     - 4 x 3,997
     - 183,120
     - 155,328
     - 3,060 sites
     - 4,095
     - 810

.. list-table:: Classes of the replayed activated faults (``make faultsim``, one test per fault)
   :header-rows: 1
   :widths: 18 9 10 10 10 10 10 9 14

   * - Unit
     - Replayed
     - Detected, no effect
     - Detected before effect
     - Detected during or after
     - Not detected, no effect
     - Not detected, effect
     - Figure
     - 95 percent interval
   * - compare matrix
     - 500
     - 400
     - 95
     - 0
     - 5
     - 0
     - 100 %
     - 99.2 to 100
   * - voter
     - 1,339 (all)
     - 182
     - 1,122
     - 23
     - 11
     - 1
     - 99.9 %
     - 99.6 to 100
   * - sequencer
     - 500
     - 318
     - 82
     - 88
     - 9
     - 3
     - 99.4 %
     - 98.3 to 99.8
   * - firewall sets
     - 500
     - 47
     - 453
     - 0
     - 0
     - 0
     - 100 %
     - 99.2 to 100
   * - firewall stages
     - 500
     - 247
     - 47
     - 206
     - 0
     - 0
     - 100 %
     - 99.2 to 100

The voter's figure covers every activated fault of its simulated faults, which are all of its
collapsed faults, so it is not a sample estimate of the workload's faults. Its interval is
given for comparison with the other units, and because the workload itself is a sample of
what the voter meets. Pooled over the five units, 3,335 of 3,339 replayed faults (99.9
percent, interval 99.7 to 100) are detected in time or have no effect. The pooled figure is
not weighted by the size of each unit. The unit's inputs changed after the first deviation in
1,801 of the 3,339 replays (voter 1,146, sequencer 427, firewall stages 128, compare matrix
95, firewall sets 5), in the sequencer and the firewall stages as early as the first deviation
itself, so for those the replay is exact only up to that cycle.

Compared with the run before the voter's two-rail flags, the voter rose from 96.4 percent
(93.3 to 98.1, 250 faults) to 99.9 percent, and the sequencer's interval narrowed from 97.1
to 99.8 to 98.3 to 99.8. Every activated voter fault was replayed, so none of the voter's ten
escapes of that run (its flags, its push gate and its control inputs) is left in this
workload. The netlists differ between the runs, so the sequencer's sample is a new draw. It
holds nine faults on the output nets or output pins of the port controls and STATUS words,
and all nine are detected in time or have no effect. Among them are port 3's hold bit stuck
at 0 on its output pin (``seq_port_ctrl_o[17]``), the site of one of the two escapes of the
earlier run, and five buffers of reserved STATUS bits, which the ports' control parity now
sees.

Two tests per fault
-------------------

The voter and the sequencer, the two units whose figures were under 100 percent, were run
again on the same commit with the default of two tests per fault and the same samples::

    make faultsim BUILD=build/fs2 FAULTSIM_JOBS=4 FAULTSIM_ARGS="--units voter,sequencer --replay-limit voter=4095,sequencer=500"

The same seeds draw the same faults and the same first tests, and each fault adds one more
activating test drawn at random. The run took 37 minutes on 4 jobs, and 1,630 distinct
replays averaged 4.5 s.

.. list-table:: Classes in two tests per fault (``make faultsim``)
   :header-rows: 1
   :widths: 18 9 10 10 10 10 10 9 14

   * - Unit
     - Replayed in two tests
     - Detected, no effect
     - Detected before effect
     - Detected during or after
     - Not detected, no effect
     - Not detected, effect
     - Figure
     - 95 percent interval
   * - voter
     - 1,248 of 1,339
     - 162
     - 1,142
     - 23
     - 11
     - 1
     - 99.9 %
     - 99.6 to 100
   * - sequencer
     - 493 of 500
     - 309
     - 88
     - 91
     - 9
     - 3
     - 99.4 %
     - 98.3 to 99.8

The faults not in two tests are activated by one workload test only. The second test
changed the class of 27 voter faults and 19 sequencer faults, in every case between the
classes that count as caught, and no fault escaped only in its second test. The four escapes
are the same as in the main run, and each escaped in both of its tests.

Escapes
=======

``make faultsim`` prints every replayed fault that is not detected but has an effect, with
its unit, cell and pin, polarity, first deviation, first effect and the port it reached.
The four of this run are listed below. The causes are read from the fault sites, the
netlists and the port records of the replays. They have not been confirmed by a directed
test.

.. list-table:: Escapes by cause (``make faultsim``)
   :header-rows: 1
   :widths: 18 8 44 30

   * - Unit
     - Faults
     - What happens
     - Probable cause
   * - voter
     - 1
     - The voter's reset input stuck at 0 (``rst_ni``) in ``top_triple_join``. The voter
       stays in reset, so it never pushes once the triple votes (first deviation at cycle
       165), and port 0 misses the triple's first voted request at cycle 185, with no error.
     - Both selection copies and the voter's own registers share the reset input. Held in
       reset, both copies stay in their reset state and agree, so the rail check sees
       nothing, and no unit compares the voter's judged group with the sequencer's.
   * - sequencer
     - 1
     - The platform's warm reset request of core 1 stuck at 1 at the sequencer's input, in
       ``top_pair_traffic``. Core 1 is held in warm reset from cycle 6, and port 1 and core 1
       differ from cycle 15, with no error.
     - Both table copies read the same registered request, so a stuck bit looks like a
       request the platform made. The request carries no parity or second rail into the
       sequencer.
   * - sequencer
     - 1
     - The ``voted`` bit of core 2's datapath controls (``seq_core_ctrl_o[2].voted``) stuck at 1 on
       the branch from the output's last gate to the port. Core 2 gets its responses from the
       voted path's view instead of its port from cycle 15, with no error.
     - As for the port controls before FS-11, the output compare reads the net ahead of that
       branch. The core controls are not checked where the replication unit and the deskew
       read them.
   * - sequencer
     - 1
     - Bit 35 of port 0's window answer data stuck at 1 at the buffer that drives the constant
       bit out of the unit. A window read of core 0 at cycle 4,261 returns the bit set, with
       no error.
     - One of the constant answer bits of design review FS-8. Synthesis ties it low and
       drives it through a buffer, and no compare can see a constant.

What this run does not show
===========================

- The figures of the compare matrix, the sequencer and both firewall units come from
  samples: 4,095 collapsed faults per unit and 500 replayed activated faults. They are
  estimates, and a rare escape can be missed. The voter's figure counts all of its faults
  that the seven workload tests activate.
- The replay is open-loop once the unit's inputs change. In the main run a fault was
  replayed only in the first test that activates it, and only the voter and the sequencer
  were run again in two tests. A fault that is harmless in its first test can still have an
  undetected effect in another.
- The simulation starts from the reset state. A reset or set pin stuck inactive shows only
  if the test resets the frame again, and a fault that only affects the first reset is not
  seen.
- Clock faults are not simulated, and neither are faults in the units around these (ports,
  deskew, the error unit outside its answer gate, voted path). The checks this run relies on
  at the readers of the voter's and the sequencer's outputs, and the ports' check of the two
  answer hold rails, sit in those units, so their own faults are not counted.
- Detection is read on the pins of any port, not only those of the ports the effect reached,
  and an error of the good run that the faulty run also shows does not count.
- The bound is counted from the first deviation at the unit's outputs, also where that
  output is not read at the time (an entry that is not enabled, an idle firewall stage). A
  fault that deviates early and is caught as soon as its value is used is then counted as
  an escape. The escapes above give the detection cycle, so such cases can be told apart.
- A lock pair of 00 or 11 counts as a detection, because the safety manager decodes it as an
  error (interface specification, Safety-manager pins). Earlier runs did not count it.
- The netlists are built for this run. They use the same libraries, cell limits and period
  as ``make synth``, but are not the frame's netlist, whose optimization crosses unit
  borders.
