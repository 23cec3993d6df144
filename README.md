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
  hierarchy, with an on-demand self-test by walking one. A comparator not in use compares
  one core with itself and is checked in every cycle.
- Majority voting with credit-based flow control, per-member response views, outvote and
  degrade to a voted pair. The voter's push, selection and error flags leave in two rails
  from its two selection copies and are checked where they are used.
- Join with the first N responders in rotating priority, drain, staggered warm reset to a
  restore vector, and exit after every member's exit read. All sequencer state is held
  twice, the second copy in complement form, and every output is compared against the
  second copy. The voter and the ports check the controls they read against the second
  copy as well.
- Firewall of 16 regions with 4 KiB granules, keyed by the dual-rail lock indicator, with
  shadow settings committed only when software marks them complete. Region parity travels
  from the register write, and each port's firewall stage holds its control twice.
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
| unit and top-level tests, directed and random | all pass | 25 unit runs and 157 top-level runs pass, 8 random regrouping runs of about 16,500 cycles among them; 8 runs of four exit race tests are listed as known to fail (see known issues) | `make test` |
| planted faults | every one caught, proved equivalent or waived (at most two) | 42 rows: 38 caught, 3 proved equivalent (`make mutants-equiv`), 1 waived | `make mutants` |
| RTL line and branch coverage over the top-level tests | 90 percent | 100.0 percent of lines, 96.8 percent of branches (Verilator, procedural code only, 137 passing runs) | `make coverage` |
| cover points of the test plan | every bin hit | 155 of 160 bins hit; the other 5 are listed holes (see known issues) | `make coverage` |
| every divergence detected within the bound (proof) | t+4 in a pair | proved by k-induction, depth 5 (pair entries; a triple's disagreement goes through the voter) | `make formal-ci` |
| no voted output without a majority (proof) | never | proved by k-induction, depth 6 | `make formal-ci` |
| no AXI transaction lost or duplicated across a regrouping (port proof) | never | proved by k-induction, depth 2, full environment | `make formal-ci` |
| both sequencer copies and lock rails agree (proof) | always | proved by k-induction, depth 2, with group-table invariants | `make formal-ci` |
| no single faulty input changes a lock indicator (proof) | never, or bounded to 88 cycles | lock rule proved by k-induction, depth 2, and unlock rule by k-induction, depth 3 | `make formal-ci` |
| join and leave protocol, four cores, one faulty requester | no error, no deadlock | 6 model parts pass: join model 1,354,599 states in four parts (one per faulty core), pipeline model 1,880,722 and 4,159,191 states (APB join of 2 and 3) | `make model` |
| CI from a clean clone with an empty HOME | passes | passes in 42 minutes on 8 shared cores, on the RTL, testbench and checks of this commit | `.ci/run` |
| elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| lint | Verilator -Wall and slang clean | clean; the testbench with the rules waived in `dv/lint_tb.vlt` | `make lint` |
| synthesis at 600 MHz, ASAP7 slow corner | no negative setup slack | met: +34.6 ps worst setup slack, 0 ps total negative slack, in the synthesis static report; 126,913 cells (18,737 registers), area 17,055; hold before repair -68.9 ps, reported only (see known issues) | `make synth` |
| unit layouts at 600 MHz, WC and BC | every net routed, no router violation, no negative setup or hold slack | 5 of 10 units met; every net routed, no router violation, hold met in every unit at both corners, setup missed at WC by 209.7 to 452.2 ps in 5 units (see known issues) | `make pnr` |
| routed netlists equal to their RTL | proved for every unit | proved for 10 of 10 | `make pnr` |
| synthesized frame netlist from unknown values, pair tests | pass, every control output known from the first edge after reset | 4 of 4 runs pass | `make gatesim` |
| activated stuck-at faults detected in time or without effect | 99 percent per unit | compare matrix 100 (95 percent interval 99.2 to 100), voter 99.9 (all 1,339 activated faults), sequencer 99.4 (98.3 to 99.8), firewall region sets 100 (99.2 to 100), firewall stages 100 (99.2 to 100), all five pooled 99.9 percent (samples of 500 activated faults per other unit, one workload test per fault; the voter and the sequencer give the same figures in two tests per fault, `doc/faultsim.rst`) | `make faultsim FAULTSIM_JOBS=4 FAULTSIM_ARGS="--tests-per-fault 1 --replay-limit voter=4095,compare_matrix=500,sequencer=500,firewall=500,fw_stage=500"` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- Stuck-at fault coverage meets its 99 percent target in every unit, but four escapes are
  left: the voter's reset input stuck active (both selection copies stay in reset and
  agree), the platform's warm reset request stuck at the sequencer's input (both table
  copies read it), a core's `voted` control bit stuck on its branch past the sequencer's
  output compare, and a constant window answer bit (design review FS-8). The compare
  matrix and both firewall units were replayed in one workload test per fault (the voter
  and the sequencer in two as well, with the same figures and escapes), the figures
  of all units but the voter are sample estimates, and the replay into the frame is
  open-loop (`doc/faultsim.rst`).
- `make synth` meets setup on this commit with 34.6 ps to spare, but the margin is thin and
  moves with unrelated RTL changes: commits of this release ranged from -72.6 ps to
  +34.6 ps on the same path, from a port's R valid through the cores' R handshakes into the
  sequencer's registered controls. Registering the R handshake would close the path, but it
  would add a cycle to a triple's exit, which is at its 8-cycle limit. The fan-out limit of
  8 in the constraints, which the margin rests on, adds about 22,000 buffer cells.
- Hold is not timed by synthesis. OpenSTA on the synthesized netlist, with ideal clocks and
  no repair, shows -68.9 ps worst (zero minimum input delay into registers against the 50 ps
  uncertainty). The unit layouts repair hold.
- `make pnr` meets timing in five of its ten units (compare matrix, firewall region sets,
  observer, error unit and register block). The two port kinds, the replication unit, the
  voter with the voted path and the sequencer miss setup at WC by 256.1, 263.5, 209.7,
  452.2 and 344.7 ps, each on a path that runs through three or more units in one cycle:
  the sequencer's port hold bit to a core's W ready, a port response through the
  replication unit's parity tree, the voter's busy flag, and a core's EXIT read to the
  sequencer's window answer. In the port, voter and sequencer paths the input's budgeted
  arrival already comes after the output's due time, so no change inside the unit can close
  them, and registering them at the unit boundary would cost a cycle each and change
  specified timing. This is the third layout run and the misses are of the same size as
  before. The synchronizers, the lock pins and the gates of `pdl_frame` are not laid out
  and there is no assembly of the units. At BC the flow's fast-corner XOR2 and XNOR2 cells
  have an arc that static timing skips with a warning, so hold is not checked through it
  (`doc/layout.rst`).
- The gate-level test (`make gatesim`) runs the unrouted synthesis netlist with two pair
  tests only, and the tests that force nets inside the units are compiled out of it.
- A group's EXIT SUCCESS answer can still be given in the cycle a mismatch or no majority is
  judged, and up to two cycles after it, so the members are released (or released and then
  held) instead of entering the safe state. The directed tests `top_race_pair_leader`,
  `top_race_pair_checker`, `top_race_no_majority_slots01` and
  `top_race_no_majority_slots12` reproduce it at offsets -5 to -3 (pair) and -6 to -4
  (triple) from the answer, and are listed in `dv/tests/known_issues.txt`; the error itself
  is reported within its bound in every case. The answer is decided a cycle before it
  reaches the core, and the reaction reaches the sequencer two cycles after the judgment, so
  blocking every such answer needs either a later answer (a pair has the margin, a triple's
  exit has none) or the judgment inside the answer's decision cycle, which the timing of the
  answer path does not allow. Not fixed. The specification also reads two ways here: the
  contention table lets the error win over an exit answer of the same cycle, while the exit
  tail lets a member that takes its answer between judgment and reaction be released or
  held. The tests take the first reading. In those runs the pair leader's latency target
  also reads 5 or 6 cycles, a knock-on of the released leader.
- A core whose EXIT waits at its port when its group dissolves was tested on five routes
  (`top_dissolve_*`: mismatch and exit timer of a pair with the EXIT pending or answered
  BUSY, isolation of a waiting triple member and owner) with no effect at the ports. Not
  tried: a new group in group 1, the waiting core rejoining as a triple member, and a core
  released in the open window then rejoining.
- The triple's exit is measured at exactly its 8-cycle limit, with no margin.
- The sequencer's second copy is the same next-state module with complement storage, so a
  design error common to both copies is not caught by the copy check.
- About 250 sequencer output bits are constants in the unit's netlist (the unused data bits
  of the window answers). A stuck buffer on one of them changes a read, and no compare
  inside the sequencer sees it (design review FS-8). The constant STATUS bits are now
  checked by the ports' control parity. The window answers, the core controls, the compare
  enables and the status the other units read are checked only by the output compare inside
  the sequencer, ahead of the branch to their readers, so a fault on that branch shows only
  through its effect.
  The window-request parity is formed from the port's output net, so a stuck request bit
  inside the port before that net is not caught. The lock rails and the error flags are not
  in the sequencer's output compare (the rails are checked as a complementary pair).
- A compare-entry enable stuck at 1 on an entry not in use is silent, because the entry then
  compares its first core with itself. An enable stuck at 0 on a pair's entry is caught only
  by the idle-entry check, as ERR_CMP_SELFTEST one cycle after the pair bound and with no
  safe state. A parity fault of the deskewed bundle of an unused entry's first core shows as
  ERR_CMP_SELFTEST, naming the comparator. The idle-entry property is proved only to depth 8
  (`detect.idle`, `make formal`); its induction did not finish.
- Inputs that both control copies of a firewall stage share (its output ready, input valid,
  flush and reset) are caught only by the port's count of AWs in the stage, so an output
  ready stuck low with AWs queued is flagged only after duplicate AWs have left. A parity
  error of the active set at one stage is reported but does not refuse writes. The window
  bit's pair is checked at the stage's registers, not at its output pins, and the port's
  window decode is not duplicated.
- A firewall parity error refuses free writes from the cycle a write is decided, so a write
  decided just before the error can still leave during it.
- Parity, buffer index, rail, firewall and control-copy errors cannot be caused from the
  pins. The top-level tests raise them by forcing one internal net (`dv/tb/pdl_fault_paths.svh`)
  with the bound checkers turned off for that window. For delay-line parity, rail and the
  voted buffer's index the forced net is the detector's output, so the detectors themselves
  are exercised only in the unit testbenches. The reset and release timers cannot expire
  from the pins, and their tests force the observer's expiry pulse.
- Under Verilator, which `make coverage` uses, the 14 random runs (all `top_random_*`
  seeds but seed 1 of `top_random_regroup`) fail, while all pass in the simulator, so
  `make coverage` counts only the 137 passing runs and prints the ones it leaves out. The
  causes found so far are in the testbench and are listed in the next item; a third
  difference, somewhere in the first 120 cycles of the core, memory or reset models, is
  not yet found.
- The testbench sets no time unit, so the simulator runs it in whole nanoseconds: the
  1.666 ns clock runs at 2 ns, and the 0.2 ns offsets of the reset, interrupt and trigger
  edges fall on clock edges, where Verilator places them inside the cycle. `randomize()` and
  `$urandom` draw different numbers in the two simulators, and the interrupt model reseeds
  its generator at time 0 after the test has seeded it, so in the simulator every seed
  draws the same interrupt stream. A trial with a picosecond precision and draws from the
  testbench's own generator made two random runs fail in the simulator. One was the port
  checker reading the active set after a copy, now fixed. The other is the open case below.
  The trial is not part of this commit.
- The specification does not say whether the platform warm reset request of a port owner
  that has been isolated out of its triple starts a group warm reset. The design ignores it
  (the owner is no longer a member), so nothing from the platform can warm-reset such a
  degraded triple, while the reference model expects the group warm reset.
- Three cases are open in the specification, found by the protocol models and not
  simulated: a full triple in its exit tail whose last unreleased member is outvoted after
  the other two left (the models isolate it and dissolve the group), an EXIT retry in the
  cycle after a BUSY answer's handshake (the wording of the arrival clear would drop it, the
  design counts it), and a comparator self-test started in the cycle a degraded triple's
  held compare entry is still in use (accepted by the refusal rules).
- The random test keeps some races apart (self-test writes against join requests, triggers
  against exits and warm resets, SAFE_RELEASE against a forming group) and does not draw
  halt requests, WIN_BASE moves, illegal window bursts, `rst_ni` in mid-run or platform
  software interrupts.
- Five cover-point bins of the test plan are not hit, each listed with its reason in
  `dv/coverage_holes.txt`: a safety-region AW handshake in the dissolve cycle (the AW is
  presented then, as `top_fw_dissolve_write` checks, but accepted later), a stray EXIT in a
  triple, an invalid compare code, and the triples {0,1,3} and {0,2,3}. Line coverage
  counts procedural code only.
- `make lint` checks the top-level testbench with whole rules waived (`dv/lint_tb.vlt`); the
  unit testbenches are not linted.
- The lock proofs read the sequencer's status output (membership, group state and port),
  so they take that status as correct. An isolation request that the error unit should not
  have made still counts for the unlock rule, and EXIT reads count from the moment a port
  locks (`formal/README.rst`).
- Mutant M10 is waived: it widens a select to a port that never leads a group.
- The checkpoint-and-rollback unit and the ECC-protected cluster cache, which the
  requirements name as the next steps, are not started.

## Release 1.0

Release 1.0 is not claimed. `.ci/run` passes on this commit, but these release conditions
are not met: `make pnr` misses setup in five units, an EXIT answer can still be given
after a mismatch is judged (the four race tests listed as known failures), and the random
runs fail under Verilator. The version register
reads 0x0001_0000 and agrees with the register header and the specification.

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
Verilator -Wall and slang on the RTL and Verilator on every testbench, `make elab` checks the
elaborated design for latches, loops and undriven or multiply driven nets, `make mutants`
runs the planted faults of `dv/mutants/mutants.tsv`, `make coverage` measures line, branch
and cover-point coverage with Verilator, and `make formal-ci` runs the proofs that fit CI's
budget. CI runs these six through `.ci/run`. Outside CI: `make synth`, `make model`,
`make formal` (all proofs, adding the bounded idle-entry proof to the CI set), `make
mutants-equiv`, `make pnr` (the unit layouts, about half an hour on two cores), `make
gatesim` and `make faultsim` (about 20 minutes with `FAULTSIM_JOBS=6`). The simulator, synthesis,
layout and equivalence tools are called only through `tools/`, whose README gives their
versions and which step each one runs.
