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
| activated stuck-at faults detected in time or without effect, compare matrix | 99 percent | 88.8 percent of 80 replayed (sample, 95 percent interval 80.0 to 94.0) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, voter | 99 percent | 100 percent of 80 replayed (sample, 95 percent interval 95.4 to 100) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, sequencer | 99 percent | 97.5 percent of 80 replayed (sample, 95 percent interval 91.3 to 99.3) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, firewall region sets | 99 percent | 96.2 percent of 80 replayed (sample, 95 percent interval 89.5 to 98.7) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, firewall stages | 99 percent | 78.8 percent of 80 replayed (sample, 95 percent interval 68.6 to 86.3) | `make faultsim` |
| activated stuck-at faults detected in time or without effect, all five pooled | 99 percent | 92.2 percent of 400 replayed (95 percent interval 89.2 to 94.5) | `make faultsim` |
| synthesis at 600 MHz, ASAP7 slow corner | no failing path | met with 31 ps to spare by the synthesis layout estimate, 102,871 cells (18,262 registers); the unrepaired static report shows -183 ps (see known issues) | `make synth` |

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
- `make pnr` is not built: no layout, no routed-netlist equivalence check and no
  gate-level test from an unknown start state. Only `make synth` has run.
- Synthesis meets 600 MHz only by the synthesis layout estimate (31 ps to spare). Its
  static report before repair shows -183 ps on paths from `plat_frame_reset_req_i` through
  the sequencer's window answers into the port units' local-answer state. The input should
  be registered before it fans out; that changes the warm-reset timing in the
  specification and has not been done.
- Formal proofs are not yet in CI. The port proof in its full environment (3a) ends
  undecided, because its induction starts from unreachable states. The beat-level port
  proof is bounded to 16 cycles and the bounded lock proof to 30, both short of the 88
  cycles the requirements set for a bounded proof. See `formal/README.rst`.
- The triple's exit is measured at exactly its 8-cycle limit, with no margin.
- The sequencer's second copy is the same next-state module with complement storage, so
  a design error common to both copies is not caught by the copy check.
- In a triple's exit tail, member 1's output in the cycle it takes the EXIT answer is
  compared with member 2's only, because the deskew and the replication read the same slot
  control.
- For two cycles after a triple's port owner is released, the voted response buffers can
  still take beats from its now free port. No test reaches that case.
- Parity, buffer index, rail, firewall parity and copy, and control-copy errors are raised
  only in the unit testbenches, with forced faults; the top-level tests cannot cause them
  from the pins. The exit, reset and release timer expiries, same-cycle APB, REQUEST and
  trigger collisions, and FIXED and WRAP bursts have no top-level test.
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
| `doc/` | specification, design-review record and fault simulation |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the join and leave protocol (Rumur) |
| `syn/` | timing constraints |
| `sw/include/` | register header |
| `tools/` | the team's simulation, synthesis and equivalence tool wrappers (see `tools/README.rst`) |

## Running the checks

The test command is `make test` (unit and top-level tests, a summary line
"N passed, N failed" for each). `make lint` runs Verilator and slang, `make elab` checks
the elaborated design for latches, loops and undriven or multiply driven nets, and
`make mutants` runs the planted faults of `dv/mutants/mutants.tsv`, and `make coverage`
measures line and branch coverage with Verilator. CI runs these five through `.ci/run`.
Outside CI: `make synth`, `make model`, `make formal`, `make mutants-equiv` and
`make faultsim` (stuck-at fault simulation of the safety units, 20 to 30 minutes on 2 cores,
see `doc/faultsim.rst`). The simulator, synthesis and equivalence tools
are called only through `tools/`, whose README gives their versions and which step each
one runs.
