# Porpoise-DCLS

Porpoise-DCLS is a run-time reconfigurable lockstep frame for a cluster of four 64-bit
RISC-V application cores. It sits between each black-box core and its AXI4 port to the SoC
interconnect and runs the cores as four free cores, as two lockstep pairs, or as a
two-out-of-three voted triple beside a free core. Groups form and dissolve while the cluster
runs, on request from a core, from APB or from an external trigger.

```
      core 0      core 1      core 2      core 3           platform  APB  safety manager
        |  ^        |  ^        |  ^        |  ^               |      |         ^
   +----v--|--------v--|--------v--|--------v--|---------------v------v---------|----+
   |  deskew, parity      input replication (0/1/2 cycles, parity, dual rail)        |
   |     |                       ^                                                  |
   |  compare matrix (6 two-rail comparators) --> error reaction, alternating pins   |
   |     |                                                                          |
   |  voter --> voted path (ports 0 and 1)      group sequencer   observer          |
   |                                            register block    firewall regions  |
   |  port unit 0    port unit 1    port unit 2    port unit 3                       |
   +-----|--------------|--------------|--------------|------------------------------+
       port 0         port 1         port 2         port 3       AXI4 to the interconnect
```

## Features

- Four AXI4 manager ports (128-bit data, 40-bit address, 6-bit ID) with a zero-cycle
  pass-through for free cores and pair leaders.
- Pairs with the checker two cycles behind its leader, triples with members zero, one and
  two cycles behind. Replicated inputs carry byte parity, single-bit inputs travel dual-rail.
- A two-stage totally self-checking two-rail comparator per core pair (six in all), in kept
  hierarchy, with an on-demand self-test by walking one.
- Majority voting with credit-based flow control, per-member response views, outvote and
  degrade to a voted pair.
- Join with the first N responders in rotating priority, drain, staggered warm reset to a
  restore vector, and exit after every member's exit read. All sequencer state is held
  twice, the second copy in complement form.
- Firewall of 16 regions with 4 KiB granules, keyed by the dual-rail lock indicator, with
  shadow settings committed only when software marks them complete.
- Observer timers on every sequencer state and a heartbeat.
- First-error record with a 48-bit cycle stamp, reaction table, isolation and rejoin after
  self-test, and alternating dual-rail integrity, availability, lock and phase pins.
- APB4 register block and a C register header (`sw/include/pdl_regs.h`).

The specification is `doc/interface.rst`; the design-review record is
`doc/design_review.rst`.

## Measured results

All figures below were measured on the current main branch; the limits are the
requirements' own.

| figure | limit | measured | make target |
|---|---|---|---|
| added latency, pair leader requests and responses | 0 cycles | 0 | `make test` |
| added latency, free-core reads | 0 cycles | 0 | `make test` |
| added latency, voted path (member handover to port) | 5 cycles | 5 | `make test` |
| voted read data to member 0 | bypass, 0 cycles | 0 | `make test` |
| detection in a pair, leader diverging in cycle t | t+4 | t+4 | `make test` |
| detection in a triple, each slot | t+5 | t+5 | `make test` |
| leader out of reset after the last join read and the drain | 32 cycles | 18 | `make test` |
| exit of a pair after the last exit read | 8 cycles | 4 | `make test` |
| exit of a triple after the last exit read | 8 cycles | 8 | `make test` |
| unit and top-level tests | all pass | 25 unit runs and 86 top-level runs pass | `make test` |
| planted faults | every one caught, proved equivalent or waived | 26 caught, 3 proved equivalent, 1 waived of 30 | `make mutants` |
| RTL line and branch coverage over the top-level tests | 90 percent | 99.1 percent of lines, 94.6 percent of branches | `make coverage` |
| cover points of the test plan | every bin hit | 127 of 155 bins hit; the other 28 are known holes (see known issues) | `make coverage` |
| divergence detection in a pair entry (proof) | detected in t+4 | proved by induction | `make formal` |
| no voted output without a majority (proof) | never | proved by induction | `make formal` |
| port accounting and stalled beats across mode changes (proof) | nothing lost or duplicated | proved by induction; beat-level W routing bounded to 16 cycles; full environment undecided | `make formal` |
| elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| lint | Verilator -Wall and slang clean | clean, the testbench with the rules waived in `dv/lint_tb.vlt` | `make lint` |
| synthesis at 600 MHz, ASAP7 slow corner | no failing path | static report before repair: worst setup slack 11.7 ps, total negative slack 0; 124,987 cells (18,272 registers), area 16,769; hold from OpenSTA with ideal clocks, before repair: worst -68.9 ps (see known issues) | `make synth` |
| activated stuck-at faults detected in time or without effect, compare matrix | 99 percent | 88.8 percent of 80 replayed (sample, 95 percent interval 80.0 to 94.0) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, voter | 99 percent | 100 percent of 80 replayed (sample, 95 percent interval 95.4 to 100) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, sequencer | 99 percent | 97.5 percent of 80 replayed (sample, 95 percent interval 91.3 to 99.3) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, firewall region sets | 99 percent | 96.2 percent of 80 replayed (sample, 95 percent interval 89.5 to 98.7) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, firewall stages | 99 percent | 78.8 percent of 80 replayed (sample, 95 percent interval 68.6 to 86.3) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, all five pooled | 99 percent | 92.2 percent of 400 replayed (95 percent interval 89.2 to 94.5) | `make faultsim` |
| unit layouts at 600 MHz, WC and BC | every net routed, no router violation, no negative setup or hold slack | 5 of 10 units met; every net routed, no router violation, hold met in every unit, setup missed by up to 455 ps in 5 units (see known issues) | `make pnr` |
| routed netlists equal to their RTL | proved for every unit | proved for 10 of 10 | `make pnr` |
| synthesized frame netlist from unknown values, pair tests | pass, every control output known from the first edge after reset | 4 of 4 runs pass (`top_pair_traffic` and `top_pair_join_request`, 2 seeds each) | `make gatesim` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- Stuck-at fault coverage misses its 99 percent target in the compare matrix, the
  sequencer and the firewall (design-review case DR-10). `make faultsim` found 31 escapes
  among 400 sampled activated faults: firewall stage payload faults caught by the port's
  parity check only after the request leaves, shadow-set and stage-input faults of the
  firewall copied with a matching parity or read by both decision copies, sequencer window
  answers and status from one table copy, and compare-entry faults that deviate while the
  entry is unused and are caught when it is used, later than the bound. The figures are
  sample estimates and the replay into the frame is open-loop. See `doc/faultsim.rst`.
- `make pnr` meets timing in five of its ten units (compare matrix, firewall, observer,
  error unit and register block). The port units, the replication unit, the voted path and
  the sequencer miss setup by 187 to 455 ps, every one on a path that runs through three
  or more units in one cycle. Every unit is fully routed with no router violation, and
  every routed netlist is proved equal to its RTL. The paths are these:
  - The sequencer makes the hold bit of each port control (`pair_exit`, `drain_idle`)
    from the port's window request and busy state in the same cycle, and the port gates
    its core response with it, which the replication unit passes on to
    `frame_core_rsp_o`. The path runs port, sequencer, port, replication.
  - The sequencer's window answers (`seq_port_win_o`) take about 800 ps from the port's
    window request, which itself leaves the port through logic.
  - `core_seq_exit_i` is made in `pdl_frame` from `frame_core_rsp_o.ar_ready`, so a port
    response ready runs through the port, the replication unit and the frame's own gates
    into both sequencer copies.
  - The voted path's busy flag to the sequencer is made from the port status and the
    deskew outputs in the same cycle.
  - The replication unit checks parity and rails of the port responses in the same cycle
    and hands the result to the error unit.
  Registering the hold bit, the window answer, the exit strobe, the busy flag and the
  replication errors at their unit boundary should close these paths at the cost of a
  cycle each, which changes timing in the specification. The synchronizers, the lock
  pins and the gates of `pdl_frame` are not laid out.
- In the layout's fast corner, the ASAP7 fast-corner library of the flow scripts has an
  A-to-Y arc on the XOR2 and XNOR2 cells that the slow-corner cells lack, and static
  timing passes it by with a warning, so hold at BC is not checked through that arc.
- Setup at 600 MHz is met in the static report of `make synth` with only 11.7 ps to spare.
  The margin rests on the fan-out limit of 8 in the constraints (with a limit of 10 or 16,
  or none, builds of nearly the same RTL showed between -2 and -170 ps) and on the order in
  which synthesis meets the gates, so a small change of any RTL file can bring negative slack back, and
  `make synth` then fails. The closest paths run from the sequencer's state registers
  through its next-state logic and table decode, about 30 gates deep, and from the cores'
  R handshakes through the exit tail into the sequencer's controls.
- The fan-out limit adds about 22,000 cells, mostly buffers, to the about 102,800 that
  `make synth` gives for the same RTL without it.
- Hold is not timed by synthesis. OpenSTA on the synthesized netlist, with ideal clocks and
  no hold repair, shows a worst hold slack of -68.9 ps (inputs with a zero minimum delay
  straight into registers, against the 50 ps clock uncertainty) and -87,514 ps in total.
  The unit layouts repair hold, and meet it in every unit.
- Formal proofs are not yet in CI. The port proof in its full environment (3a) ends
  undecided, because its induction starts from unreachable states. The beat-level port
  proof is bounded to 16 cycles and the bounded lock proof to 30, both short of the 88
  cycles the requirements set for a bounded proof. See `formal/README.rst`.
- The triple's exit is measured at exactly its 8-cycle limit, with no margin.
- The sequencer's second copy is the same next-state module with complement storage, so
  a design error common to both copies is not caught by the copy check.
- A triple degraded to slots 0 and 1 misses a divergence in the cycle its members take the
  EXIT SUCCESS answer (`top_tail_degraded_slots01`). The group dissolves at the slot-1
  member's release, the cycle those outputs reach the compare, and the compare entries are
  off in that cycle. Full triples, triples degraded to slots 1 and 2, and pairs report every
  output driven up to the answer cycle, with the error code the specification gives.
- The specification does not say whether a member that takes the EXIT SUCCESS answer
  between the detection of a divergence and the latest cycle of its reaction is released or
  held by the safe state or isolation, nor which ports light when the named core has already
  been released. The design releases such members and reports the error only, and the
  reference model accepts either outcome.
- Parity, buffer index, rail, firewall parity and copy, and control-copy errors cannot be
  caused from the pins. The top-level tests raise them by forcing one internal net for a few
  cycles (the nets are named in `dv/tb/pdl_fault_paths.svh`). For delay-line parity, rail and
  the voted buffer's index the forced net is the detector's output, so these tests do not
  exercise the detectors themselves. The voted buffer's parity is also raised by pushing AR
  entries with wrong parity, which the buffer's own check finds.
- The reset and release steps end well inside the minimum timer limit of 32 cycles, so their
  timers cannot expire from the pins; their tests force the observer's expiry pulse.
- `top_r3_timer_exit` fails: a pair whose EXIT reads wait behind a slow read stays LOCKED after
  both EXIT handshakes, and its exit timer never expires.
- Coverage is measured by Verilator, which counts procedural code only; continuous
  assignments are not counted.
- 28 of the 155 cover-point bins of the test plan (`doc/testplan.rst`) are hit by no
  test, and `make coverage` passes because each is listed with its reason in
  `dv/coverage_holes.txt`. They are the internal integrity errors that cannot be caused
  from the pins, the reset, release and exit timer expiries, a failing comparator
  self-test, the triples {0,1,3} and {0,2,3}, a triple opened by the trigger, FIXED and
  WRAP bursts, more JOIN reads than the size in the deciding cycle, a stray EXIT in a
  triple, and a safety-region write in the exact cycle of a member's exit release or of
  the group's dissolution (the behavioral core writes one cycle later).
- `make lint` checks the top-level testbench with whole rules waived for the testbench
  folders (`dv/lint_tb.vlt`), so it finds only the rules not waived there. The unit
  testbenches are not linted.
- Mutant M10 is waived: it widens a select to a port that never leads a group.
- The checkpoint-and-rollback unit and the ECC-protected cluster cache, which the
  requirements name as the next steps, are not started.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, `pdl_frame.f` lists the whole frame |
| `dv/` | top-level testbench, reference model and tests, unit testbenches, bound checkers, mutants |
| `doc/` | specification, design-review record, test plan and fault simulation |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the join and leave protocol (Rumur) |
| `syn/` | timing constraints of the frame, the setup check of `make synth`, its hold report, and the unit layout flow in `syn/pnr/` |
| `sw/include/` | register header |
| `tools/` | the team's simulation, synthesis and equivalence tool wrappers (see `tools/README.rst`) |

## Running the checks

The test command is `make test` (unit and top-level tests, a summary line
"N passed, N failed" for each). `make lint` runs Verilator and slang, `make elab` checks
the elaborated design for latches, loops and undriven or multiply driven nets, and
`make mutants` runs the planted faults of `dv/mutants/mutants.tsv`, and `make coverage`
measures line and branch coverage with Verilator. CI runs these five through `.ci/run`.
Outside CI: `make synth`, `make model`, `make formal`, `make mutants-equiv`, `make pnr`
(the unit layouts, about half an hour on two cores) `make gatesim` and `make faultsim`
(stuck-at fault simulation of the safety units, 20 to 30 minutes on 2 cores). `make synth`
fails when the synthesis report shows negative setup slack or lacks its timing summary.
The simulator, synthesis and equivalence tools are called only through `tools/`, whose
README gives their versions and which step each one runs.
