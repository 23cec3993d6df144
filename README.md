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
| synthesis at 600 MHz, ASAP7 slow corner | no failing path | met with 31 ps to spare by the synthesis layout estimate, 102,871 cells (18,262 registers); the unrepaired static report shows -183 ps (see known issues) | `make synth` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- The fault simulation of the synthesized netlist under lock-mode traffic is not built, so
  the requirement of 99 percent of activated stuck-at faults detected in the comparator,
  voter, sequencer and firewall is not measured (design-review case DR-10).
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
- In a degraded triple of slots 0 and 1 (slot 2 outvoted), the members' outputs in the
  cycles they take the EXIT answer are not compared, because the group dissolves at the
  slot-1 member's release, the cycle those outputs reach the compare. The full triple and
  the degraded triple of slots 1 and 2 compare them; a divergence there was seen detected
  only by a simulation probe, and no top-level test injects one.
- A divergence that an exit-tail compare finds after the members concerned are released is
  reported as ERR_MISMATCH, while the specification reports triple disagreements only as
  ERR_OUTVOTE or ERR_NO_MAJORITY.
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
| `doc/` | specification and design-review record |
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
Outside CI: `make synth`, `make model`, `make formal` and `make mutants-equiv`. The simulator, synthesis and equivalence tools
are called only through `tools/`, whose README gives their versions and which step each
one runs.
