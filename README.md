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
| divergence detection in a pair entry (proof) | detected in t+4 | proved by induction | `make formal` |
| no voted output without a majority (proof) | never | proved by induction | `make formal` |
| port accounting and stalled beats across mode changes (proof) | nothing lost or duplicated | proved by induction; beat-level W routing bounded to 16 cycles; full environment undecided | `make formal` |
| elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| lint | Verilator -Wall and slang clean | clean | `make lint` |
| synthesis at 600 MHz, ASAP7 slow corner | no failing path | not met: static report before repair shows worst setup slack -67.4 ps, total negative slack -1,031.9 ps, all in the sequencer; 123,690 cells (18,397 registers), area 16,808; hold from OpenSTA with ideal clocks, before repair: worst -68.9 ps (see known issues) | `make synth` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- The fault simulation of the synthesized netlist under lock-mode traffic is not built, so
  the requirement of 99 percent of activated stuck-at faults detected in the comparator,
  voter, sequencer and firewall is not measured (design-review case DR-10).
- `make pnr` is not built: no layout, no routed-netlist equivalence check and no
  gate-level test from an unknown start state. Only `make synth` has run.
- Setup at 600 MHz is not met in the static report of `make synth`: worst slack -67.4 ps,
  total -1,031.9 ps. Every failing path runs from a port's R response through the cores' R
  handshakes into the sequencer's registered controls, about 25 gates deep. The result
  swings by tens of picoseconds with small changes of unrelated RTL files, because it rests
  on the fan-out limit of 8 in the constraints and on the order in which synthesis meets the
  gates (with a limit of 10 or 16, or none, builds of nearly the same RTL showed between -2
  and -170 ps).
- The fan-out limit adds about 22,000 cells, mostly buffers, to the about 102,800 that
  `make synth` gives for the same RTL without it.
- Hold is not timed by synthesis. OpenSTA on the synthesized netlist, with ideal clocks and
  no hold repair, shows a worst hold slack of -68.9 ps (inputs with a zero minimum delay
  straight into registers, against the 50 ps clock uncertainty) and -96,700 ps in total.
  Hold is left to the layout's repair, which is not built.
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
  assignments are not counted, and the test plan has no covergroup cover points yet.
- Verilator -Wall reports style warnings on the testbench; `make lint` checks the RTL only.
- Mutant M10 is waived: it widens a select to a port that never leads a group.
- The checkpoint-and-rollback unit and the ECC-protected cluster cache, which the
  requirements name as the next steps, are not started.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, `pdl_frame.f` lists the whole frame |
| `dv/` | top-level testbench, reference model and tests, unit testbenches, bound checkers, mutants |
| `doc/` | specification and design-review record |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the join and leave protocol (Rumur) |
| `syn/` | timing constraints, the setup check of `make synth` and its hold report |
| `sw/include/` | register header |
| `tools/` | the team's simulation, synthesis and equivalence tool wrappers (see `tools/README.rst`) |

## Running the checks

The test command is `make test` (unit and top-level tests, a summary line
"N passed, N failed" for each). `make lint` runs Verilator and slang, `make elab` checks
the elaborated design for latches, loops and undriven or multiply driven nets, and
`make mutants` runs the planted faults of `dv/mutants/mutants.tsv`, and `make coverage`
measures line and branch coverage with Verilator. CI runs these five through `.ci/run`.
Outside CI: `make synth`, `make model`, `make formal` and `make mutants-equiv`. `make synth`
fails when the synthesis report shows negative setup slack or lacks its timing summary.
The simulator, synthesis and equivalence tools are called only through `tools/`, whose
README gives their versions and which step each one runs.
