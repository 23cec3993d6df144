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

The specification is `doc/interface.rst` and the design-review record is
`doc/design_review.rst`. Other documents: the test plan with its cover points (`doc/testplan.rst`), the unit layout
flow (`doc/layout.rst`), the stuck-at fault simulation (`doc/faultsim.rst`) and the proofs
(`formal/README.rst`).

## Measured results

Each figure names the make target that measured it. The limits are the requirements' own.
Unless a row says otherwise, the figures were measured on the commit that carries this
README.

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
| unit and top-level tests, directed and random | all pass | 25 unit runs and 131 top-level runs pass, 8 random regrouping runs of about 16,500 cycles among them; none is listed as known to fail | `make test` |
| planted faults | every one caught, proved equivalent or waived (at most two) | 30 rows: 26 caught, 3 proved equivalent (`make mutants-equiv`), 1 waived | `make mutants` |
| RTL line and branch coverage over the top-level tests | 90 percent | 100.0 percent of lines, 96.7 percent of branches (Verilator, procedural code only) | `make coverage` |
| cover points of the test plan | every bin hit | 149 of 155 bins hit; the other 6 are listed holes (see known issues) | `make coverage` |
| every divergence detected within the bound (proof) | t+4 in a pair | proved by k-induction, depth 5 (pair entries; a triple's disagreement goes through the voter) | `make formal-ci` |
| no voted output without a majority (proof) | never | proved by k-induction, depth 6 | `make formal-ci` |
| no AXI transaction lost or duplicated across a regrouping (port proof) | never | proved by k-induction, depth 2, full environment | `make formal-ci` |
| both sequencer copies and lock rails agree (proof) | always | proved by k-induction, depth 2, with group-table invariants | `make formal-ci` |
| no single faulty input changes a lock indicator (proof) | never, or bounded to 88 cycles | lock and unlock rules undecided by PDR; bounded run without failure to step 34 of 88 | `make formal` |
| join and leave protocol, four cores, one faulty requester | no error, no deadlock | 2 models pass (999,799 and 9,483,115 states) | `make model` |
| CI from a clean clone with an empty HOME | passes | passes in 28 minutes on 8 shared cores | `.ci/run` |
| elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| lint | Verilator -Wall and slang clean | clean; the testbench with the rules waived in `dv/lint_tb.vlt` | `make lint` |
| synthesis at 600 MHz, ASAP7 slow corner | no negative setup slack | fails: -36.0 ps worst setup slack, -207.5 ps total, in the synthesis static report; 124,560 cells (18,674 registers), area 16,949; hold before repair -68.9 ps, reported only (see known issues) | `make synth` |
| unit layouts at 600 MHz, WC and BC | every net routed, no router violation, no negative setup or hold slack | 5 of 10 units met; every net routed, no router violation, hold met in every unit, setup missed by 173 to 453 ps in 5 units (best of two attempts, RTL before the last fixes) | `make pnr` |
| routed netlists equal to their RTL | proved for every unit | proved for 10 of 10 (RTL before the last fixes) | `make pnr` |
| synthesized frame netlist from unknown values, pair tests | pass, every control output known from the first edge after reset | 4 of 4 runs pass (RTL before the last fixes) | `make gatesim` |
| activated stuck-at faults detected in time or without effect | 99 percent per unit | compare matrix 88.8, voter 100, sequencer 97.5, firewall region sets 96.2, firewall stages 78.8, all five pooled 92.2 percent (samples of 80 activated faults per unit, RTL before the last fixes) | `make faultsim` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- Stuck-at fault coverage misses its 99 percent target in the compare matrix (88.8), the
  sequencer (97.5), the firewall region sets (96.2) and the firewall stages (78.8); the voter
  reaches 100 (`make faultsim`, one attempt, samples of 80 activated faults per unit). The
  31 escapes are firewall stage payload faults caught by the port's parity check only after
  the request leaves, shadow-set and stage-input faults of the firewall copied with a
  matching parity or read by both decision copies, sequencer window answers and status
  taken from one table copy, and compare-entry faults that deviate while the entry is
  unused and are caught when it is used, later than the bound. No detection has been added
  for them yet. The figures are sample estimates and the replay into the frame is
  open-loop (`doc/faultsim.rst`).
- `make synth` fails on this commit: worst setup slack -36.0 ps, total -207.5 ps, on paths
  from a port's R valid through the cores' R handshakes into the sequencer's registered
  controls. After two attempts the best figure is +31.8 ps, on the RTL before the last
  observer, error and firewall fixes, which touched none of these paths. The margin swings
  by 40 to 75 ps with unrelated RTL changes. Registering the R handshake would close the
  path, but it would add a cycle to a triple's exit, which is at its 8-cycle limit. The
  fan-out limit of 8 in the constraints, which the margin rests on, adds about 22,000
  buffer cells.
- Hold is not timed by synthesis. OpenSTA on the synthesized netlist, with ideal clocks and
  no repair, shows -68.9 ps worst (zero minimum input delay into registers against the 50 ps
  uncertainty). The unit layouts repair hold and meet it in every unit.
- `make pnr` meets timing in five of its ten units (compare matrix, firewall region sets,
  observer, error unit and register block). The port units, the replication unit, the
  voted path and the sequencer miss setup by 173 to 453 ps at WC (best of two attempts),
  each on a path that runs through three or more units in one cycle: the sequencer's port
  hold bit formed from the port's window request and busy state, the window answer, the
  exit strobe made from `frame_core_rsp_o.ar_ready`, the voted path's busy flag, and the
  replication unit's parity and rail errors. Registering them at the unit boundary would
  cost a cycle each and change specified timing. The synchronizers, the lock pins and the
  gates of `pdl_frame` are not laid out and there is no assembly of the units. At BC the
  flow's fast-corner XOR2 and XNOR2 cells have an arc that static timing skips with a
  warning, so hold is not checked through it (`doc/layout.rst`).
- `make pnr`, `make gatesim` and `make faultsim` ran on the RTL before the last fixes of the
  sequencer, voter, error unit, observer and firewall, not on this commit. The gate-level
  test runs the unrouted synthesis netlist with two pair tests only.
- The lock proof is not closed. Its lock and unlock rules ended undecided by PDR, and the
  bounded run found no failure to step 34 of the 88 the requirements ask for
  (`formal/README.rst`). The lock checker also accepts any isolation request and safe
  release, so it says nothing about when those come.
- A pair's SUCCESS exit answer was seen given in the cycle after a mismatch, releasing the
  leader instead of holding it in the safe state (`top_random_exit_error`, seed 22). After
  the other fixes of this release the seed no longer reaches that case, and no directed test
  does, so the fault is still open.
- The specification leaves it open whether a member that takes the EXIT SUCCESS answer
  between the judgment of a divergence and its reaction is released or held. The design
  releases it and reports the error, and the reference model accepts either.
- The triple's exit is measured at exactly its 8-cycle limit, with no margin.
- The sequencer's second copy is the same next-state module with complement storage, so a
  design error common to both copies is not caught by the copy check. The voter's record of
  the group a no-majority names is held once, outside the two-rail check.
- A firewall parity error refuses free writes from the cycle a write is decided, so a write
  decided just before the error can still leave during it.
- Parity, buffer index, rail, firewall and control-copy errors cannot be caused from the
  pins. The top-level tests raise them by forcing one internal net (`dv/tb/pdl_fault_paths.svh`)
  with the bound checkers turned off for that window. For delay-line parity, rail and the
  voted buffer's index the forced net is the detector's output, so the detectors themselves
  are exercised only in the unit testbenches. The reset and release timers cannot expire
  from the pins, and their tests force the observer's expiry pulse.
- Under Verilator, which `make coverage` uses, the 14 random runs (all `top_random_*`
  seeds but seed 1 of `top_random_regroup`) fail, while all pass in the simulator. Debug
  builds traced it to the APB requester of the testbench reading a CST_STATUS value one
  cycle late under Verilator, so the model keeps two cores in a self-test that has ended
  and later refuses a join the frame opens. Sampling the APB response on the falling edge
  did not cure it: the runs still fail in the same cycles, and the race is not yet found.
  `make coverage` counts only the 117 passing runs and prints the 14 it leaves out.
- The random test keeps some races apart (self-test writes against join requests, triggers
  against exits and warm resets, SAFE_RELEASE against a forming group) and does not draw
  halt requests, WIN_BASE moves, illegal window bursts, `rst_ni` in mid-run or platform
  software interrupts.
- Six cover-point bins of the test plan are not hit, each listed with its reason in
  `dv/coverage_holes.txt`: a safety-region AW handshake in the dissolve cycle (the AW is
  presented then, as `top_fw_dissolve_write` checks, but accepted later), a stray EXIT in a
  triple, an invalid compare code, a failing comparator self-test, and the triples {0,1,3}
  and {0,2,3}. Line coverage counts procedural code only.
- `make lint` checks the top-level testbench with whole rules waived (`dv/lint_tb.vlt`); the
  unit testbenches are not linted.
- The Murphi models do not yet include two changes of the exit protocol: a BUSY answer that
  waits at the port keeps the group in EXIT, and a degraded triple of slots 0 and 1 keeps
  one compare entry for a cycle after it dissolves.
- Mutant M10 is waived: it widens a select to a port that never leads a group.
- The checkpoint-and-rollback unit and the ECC-protected cluster cache, which the
  requirements name as the next steps, are not started.

## Release 1.0

Release 1.0 is not claimed. `.ci/run` passes on this commit, but these release conditions
are not met: `make synth` shows negative setup slack, `make pnr` misses setup in five units,
`make faultsim` misses its 99 percent target, the lock proof is not closed, `make pnr`,
`make gatesim` and `make faultsim` have not run on this commit, and an exit answered after
a mismatch is a known, unfixed reaction fault. The version register reads 0x0001_0000 and
agrees with the register header and the specification.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, `pdl_frame.f` lists the whole frame |
| `dv/` | top-level testbench, reference model and tests, unit testbenches, bound checkers, mutants, fault-simulation scripts, gate-level check |
| `doc/` | specification, design-review record, test plan, layout flow and fault simulation |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the join and leave protocol (Rumur) |
| `syn/` | timing constraints of the frame, the setup check of `make synth`, its hold report, and the unit layout flow in `syn/pnr/` |
| `sw/include/` | register header |
| `tools/` | the team's simulation, synthesis and equivalence tool wrappers (see `tools/README.rst`) |

## Running the checks

The test command is `make test`: the unit and top-level tests in the simulator, each
with a summary line "N passed, N failed", and the register header check. `make lint` runs
Verilator -Wall and slang on the RTL and Verilator on the testbench, `make elab` checks the
elaborated design for latches, loops and undriven or multiply driven nets, `make mutants`
runs the planted faults of `dv/mutants/mutants.tsv`, `make coverage` measures line, branch
and cover-point coverage with Verilator, and `make formal-ci` runs the proofs that fit CI's
budget. CI runs these six through `.ci/run`. Outside CI: `make synth`, `make model`,
`make formal` (all proofs, including the lock rules that do not close), `make
mutants-equiv`, `make pnr` (the unit layouts, about half an hour on two cores), `make
gatesim` and `make faultsim` (20 to 30 minutes on two cores). The simulator, synthesis,
layout and equivalence tools are called only through `tools/`, whose README gives their
versions and which step each one runs.
