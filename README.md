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
  restore vector, and exit after every member's exit read. A group error judged in or
  before the cycle the exit answer is decided wins over it, read straight from the compare
  entries and the voter. The sequencer registers the cores' EXIT and R handshakes before its
  next-state logic. All sequencer state is held twice, the second copy in complement form,
  and every output is compared against the second copy. The voter and the ports check the
  controls they read against the second copy as well.
- Firewall of 16 regions with 4 KiB granules, keyed by the dual-rail lock indicator, with
  shadow settings committed only when software marks them complete. Region parity travels
  from the register write, and each port's firewall stage holds its control twice.
- Observer timers on every sequencer state and a heartbeat.
- First-error record with a 48-bit cycle stamp, reaction table, isolation and rejoin after
  self-test, and alternating dual-rail integrity, availability, lock and phase pins.
- APB4 register block and a C register header (`sw/include/pdl_regs.h`).

The specification is `doc/interface.rst` and the design-review record is
`doc/design_review.rst`. Other documents: the test plan with its cover points
(`doc/testplan.rst`), the flat layout flow (`doc/layout.rst`), the stuck-at fault simulation (`doc/faultsim.rst`) and the proofs
(`formal/README.rst`).

## Measured results

Each figure names the make target that measured it. The limits are the requirements' own.
Unless a row says otherwise, the figures were measured on the commit that carries this
README. The rows of `make mutants`, `make coverage` and `.ci/run` were measured before the
random race runs and their cover point were added.

| figure | limit | measured | make target |
|---|---|---|---|
| added latency, pair leader requests and responses | 0 cycles | 0 | `make test` |
| added latency, free-core reads | 0 cycles | 0 | `make test` |
| added latency, voted path (member handover to port) | 5 cycles | 5 | `make test` |
| voted read data to member 0 | bypass, 0 cycles | 0 | `make test` |
| detection in a pair, leader diverging in cycle t | t+4 | t+4 (checker first: t+2) | `make test` |
| detection in a triple, each slot | t+5 | t+5 | `make test` |
| leader out of reset after the last join read and the drain | 32 cycles | 18 | `make test` |
| exit of a pair after the last exit read | 8 cycles | 4 | `make test` |
| exit of a triple, full and degraded, after the last exit read | 8 cycles | 8 | `make test` |
| an error judged in or before the exit answer's decision cycle wins over the answer | always | every offset from 8 cycles before the answer to 4 after it, for a pair leader and checker, each slot of a full triple and both members of a degraded one, as the reference model predicts | `make test` |
| unit and top-level tests, directed and random | all pass | 25 unit runs and 224 top-level runs pass; 4 more runs of 2 tests are listed as known to fail (`top_random_race_cst_drain`, `top_random_race_win_base`, design faults); among all of them 44 random runs of about 16,500 cycles each (`top_random_*`) | `make test` |
| planted faults | every one caught, proved equivalent or waived (at most two) | 47 rows: 43 caught, 3 proved equivalent (`make mutants-equiv`), 1 waived | `make mutants` |
| RTL line and branch coverage over the top-level tests | 90 percent | 99.8 percent of lines (502 of 503), 96.7 percent of branches (790 of 817), Verilator, procedural code only, all 209 runs counted, one exclusion with its reason in `dv/coverage_exclusions.txt` | `make coverage` |
| cover points of the test plan | every bin hit | 219 of 219 bins hit, no listed holes | `make coverage` |
| every divergence detected within the bound (proof) | t+4 in a pair | proved by k-induction, depth 5 (pair entries; a triple's disagreement goes through the voter) | `make formal-ci` |
| no voted output without a majority (proof) | never | proved by k-induction, depth 6 | `make formal-ci` |
| no AXI transaction lost or duplicated across a regrouping (port proof) | never | proved by k-induction, depth 2, full environment | `make formal-ci` |
| both sequencer copies and lock rails agree (proof) | always | proved by k-induction, depth 2, with group-table invariants | `make formal-ci` |
| no single faulty input changes a lock indicator (proof) | never, or bounded to 88 cycles | lock rule proved by k-induction, depth 2, and unlock rule by k-induction, depth 3 | `make formal-ci` |
| join and leave protocol, four cores, one faulty requester | no error, no deadlock | 10 model parts pass, every cover reached: join model 1,384,416 states in four parts (one per faulty core), pipeline model 5,857,956 states in six parts (pair and triple, safe-state errors and outvotes, with and without self-test) (`model/README.rst`) | `make model` |
| CI from a clean clone with an empty HOME | passes | passes in 19 minutes on 8 cores (18 minutes 42 seconds, with no other run on the machine), on the RTL, testbench and checks of this commit | `.ci/run` |
| elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| lint | Verilator -Wall and slang clean | clean on the RTL, the top-level testbench and every unit testbench, each waiver in `dv/lint_tb.vlt` named by file or signal with its reason | `make lint` |
| synthesis at 600 MHz, ASAP7 slow corner | no negative setup slack | met: +38.0 ps worst setup slack, 0 ps total negative slack; 128,118 cells (18,996 registers), area 17,303; hold -8.9 ps before repair, reported only (see known issues) | `make synth` |
| flat layout of the frame at 600 MHz, WC and BC | every net routed, no router violation, no negative setup or hold slack | met: 146,482 cells, area 19,200.6 um2 at 50.0 percent utilisation; setup +40.2 ps (WC) and +332.2 ps (BC), hold +19.2 ps (WC) and +9.6 ps (BC), total negative slack 0 at both; 0 router violations; 148,008 of 148,008 nets routed; synthesis 0.5, layout 7.9 and equivalence 1.0 minutes with `NUM_CORES=2` | `make pnr` |
| routed netlist equal to its RTL | proved | proved | `make pnr` |
| synthesized frame netlist from unknown values, a pair and a triple test | pass, every control output known from the first edge after reset | 6 of 6 runs pass (`top_pair_traffic` seeds 1 and 2, `top_triple_join` seeds 1 to 4), known-output check in every run | `make gatesim` |
| activated stuck-at faults detected in time or without effect | 99 percent per unit | met on an earlier commit (see known issues): compare matrix 100 (95 percent interval 99.2 to 100), voter 99.9 (all 1,339 activated faults), sequencer 99.4 (98.3 to 99.8), firewall region sets 100 (99.2 to 100), firewall stages 100 (99.2 to 100), all five pooled 99.9 percent; samples of 500 activated faults per other unit, one workload test per fault, and the voter and sequencer again in two tests per fault with the same figures | `make faultsim FAULTSIM_JOBS=4 FAULTSIM_ARGS="--tests-per-fault 1 --replay-limit voter=4095,compare_matrix=500,sequencer=500,firewall=500,fw_stage=500"` and `FAULTSIM_ARGS="--units voter,sequencer --replay-limit voter=4095,sequencer=500"` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- The fault simulation was not run on this commit. Its figures come from the RTL of an
  earlier commit that carries the voter's two-rail flags and the readers' control checks
  (design review FS-9 to FS-11) but not the exit answer gate, the sequencer's registered
  handshakes or the compare-code timing fix, all of which change the sequencer and the
  error unit's reaction. The compare matrix and both firewall units were replayed in one
  workload test per fault, not the two of the default run, because two did not fit the
  time; the voter and the sequencer were replayed in two as well, with the same figures. Four
  escapes are left: the voter's reset input stuck active (both selection copies stay in
  reset and agree), the platform's warm reset request stuck at the sequencer's input (both
  table copies read it), a core's `voted` control bit stuck on its branch past the
  sequencer's output compare, and a constant window answer bit (design review FS-8). The
  figures of all units but the voter are sample estimates, and the replay into the frame is
  open-loop (`doc/faultsim.rst`).
- The setup margin of `make synth` is thin (+38.0 ps on this commit) and moves with
  unrelated RTL changes (from -20.3 to +36.6 ps between equivalent states of the sequencer's registered handshakes, and
  +9.8 ps before them). The fan-out limit of 8 in the constraints, which the margin rests
  on, is still in place. Synthesis does not time hold; OpenSTA on the synthesized netlist
  with ideal clocks shows -8.9 ps, reported only, and the layout repairs hold and meets it.
- The sequencer registers the cores' EXIT and R handshakes and applies them in the next
  cycle, but the voted path's busy flag and the port status still enter its next state
  unregistered (both are formed from flops in their units), and a core's EXIT read still
  reaches the window answer in the same cycle. The layout meets timing with them.
- The layout takes the 30 percent budget that the specification gives the pass-through
  paths for every synchronous port, because it gives no other figure, and the minimum
  delays come from the kit's flip-flop timing. Ports are timed from the clock pin of one
  leaf register, whose name comes from synthesis; `syn/pnr/results.py` refuses a run in
  which that pin is missing. At BC static timing skips one XOR2 and XNOR2 arc group with a
  warning; a one-off check showed that group equal to a characterised one, but the flow
  does not check it. `make gatesim` runs the netlist of `make synth`, not the laid-out one.
  The requirements allow a block of more than 40,000 cells to be laid out at reduced size
  or unit by unit; the frame is laid out whole instead.
- The triple's exit is measured at exactly its 8-cycle limit, with no margin.
- Around the exit answer: an outvoted member can take the SUCCESS beat (RDATA 0) before its
  isolation holds it in warm reset, although it is never released. The answer hold of the
  error unit clears only when the reaction lands in the group table, so a fault that made
  the two disagree would stall the group's window reads until the exit timer, and only in
  EXIT. The answer hold is formed once, in the error unit, which the fault simulation does
  not count, so a hold stuck at 0 would let a member take SUCCESS after a judged error,
  although the error is still reported within its bound. After a BUSY answer has left, the group reads LOCKED for one cycle even when a retry
  has arrived, and that cycle may restart the heartbeat. The exit race sweep runs with
  RREADY always high. `top_dissolve_open_window` needs the design to release the checker at
  offset -2, where the specification also allows holding it. The group warm reset test
  accepts the members' reset anywhere from 2 to 6 cycles after the sampling edge, because
  the specification gives no exact cycle.
- The sequencer's second copy is the same next-state module with complement storage, so a
  design error common to both copies is not caught by the copy check.
- About 250 sequencer output bits are constants in the unit's netlist (the unused data bits
  of the window answers). A stuck buffer on one of them changes a read, and no compare
  inside the sequencer sees it (design review FS-8). The window answers, the core controls,
  the compare enables and the status the other units read are checked only by the output
  compare inside the sequencer, ahead of the branch to their readers. The window-request
  parity is formed from the port's output net, so a stuck request bit inside the port
  before that net is not caught. The lock rails and the error flags are not in the
  sequencer's output compare (the rails are checked as a complementary pair).
- A compare-entry enable stuck at 1 on an entry not in use is silent, because the entry then
  compares its first core with itself. An enable stuck at 0 on a pair's entry is caught only
  by the idle-entry check, as ERR_CMP_SELFTEST one cycle after the pair bound and with no
  safe state. The registered code of a pair's entry feeds only the voter, so forcing it to
  00 or 11 in a pair raises no error and has no effect at the ports. The idle-entry
  property is proved only to depth 8 (`detect.idle`, `make formal`); its induction did not
  finish.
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
  with the bound checkers turned off for that window. The delay-line parity, rail and voted
  buffer index detectors are driven from their inputs (`top_fault_*_input`), but a free
  core's reaction to delay-line parity and rail errors is tested only by forcing the
  detector's output. The reset and release timers cannot expire from the pins, and their
  tests force the observer's expiry pulse.
- The random test (`top_random_*`) draws the races it used to keep apart through race events,
  and its race runs (`top_random_race_*`) raise their weight: comparator self-test STARTs
  against join requests, joins against the end of a comparator self-test, SAFE_RELEASE against
  a forming group, triggers against exits, warm resets and REQUEST writes, warm resets against
  a core's own pending REQUEST write, the warm reset of an owner outvoted out of its triple, and
  `rst_ni` held for a single edge. That reset is released a little after the edge rather than
  at it, because the bound checkers' `disable iff` reads `rst_ni` in the edge's own time step.
  Where the specification lets the order decide, the reference model accepts each outcome and
  tells them apart from the join call on the MSIP pins, a REQUEST write's answer or a register
  read, so the races are drawn only while no platform MSIP line toggles on its own. Still kept
  apart: a join and a SELFTEST write in flight (the specification does not say in which cycle
  the write ends the untested state), ISO_RELEASE and SELFTEST writes and a join request, and,
  outside the two runs that show them, a START during a join's drain and a WIN_BASE move while
  a triple runs (the design faults below). The interconnect model is still reset with
  `rst_ni`. The seeds of `top_random_fw_copy`, `_fw_stage`, `_no_majority_core` and
  `_exit_error` were chosen for an earlier random stream and are now plain extra seeds. The
  unit testbenches still draw with `$urandom` and run in the simulator only.
- A comparator self-test START during a join's drain is refused when a core of its entry was
  called but not accepted, although the specification refuses only cores in the call mask,
  which reads clear in the drain, or accepted (`top_random_race_cst_drain`, listed as known to
  fail). A START after the drain, before the reset step, is taken.
- A triple's window access is decoded with a WIN_BASE written four cycles after its slot-0
  handover, so a SELFTEST write handed over at the old base leaves the voted port as a normal
  write. The specification decodes accesses by the cycle they are handed over in
  (`top_random_race_win_base`, listed as known to fail).
- The specification leaves these open, and the reference model accepts either outcome: whether
  a REQUEST write whose data arrives in the two cycles before the frame takes its core's warm
  reset request still makes its request; whether JOIN_STATUS returns to idle in the cycle the
  members' warm reset pins rise or the one before; whether a core released by an exit counts
  as free before its group dissolves; and the number of a group whose reset step meets the end
  of a SAFE_RELEASE, and whether a firewall copy then waits for that group's release, which a
  later register read tells.
- The specification does not say in which cycle SAFE_RELEASE ends a group, so a pending
  firewall copy may land a cycle later than a reader expects; the reference model accepts
  either cycle.
- The protocol models leave out the stray window access in the triple parts and platform
  warm resets in the self-test parts, take one event per cycle (so a warm reset request
  never meets a SUCCESS handover in one cycle), and do not model the request hold between
  a SUCCESS code and its beat. The pair part runs 227 s against its 300 s limit.
- The lock proofs read the sequencer's status output (membership, group state and port),
  so they take that status as correct. An isolation request that the error unit should not
  have made still counts for the unlock rule, and EXIT reads count from the moment a port
  locks (`formal/README.rst`).
- Mutant M10 is waived: it widens a select to a port that never leads a group.
- The checkpoint-and-rollback unit and the ECC-protected cluster cache, which the
  requirements name as the next steps, are not started.

## Release 1.0

Release 1.0 is not claimed. The RTL carries every feature of the frame that the
requirements list, each run at the top level, and the known issues hold no data
corruption, no hang in operation without a fault, and no case in which a judged error lets
a group be released instead of reaching its reaction. `.ci/run`, `make synth`, `make pnr`,
`make gatesim`, `make formal`, `make model` and `make mutants-equiv` ran on the RTL of this
commit (`make synth`, `make pnr` and `make gatesim` on a commit with the same RTL and, for `make gatesim`, the same testbench; `make formal` as its CI tasks in `.ci/run` and the bounded idle-entry task on its own). One release condition is not met: `make faultsim` ran on an earlier
commit, before the exit answer gate, the sequencer's registered handshakes and the
compare-code timing fix, and the compare matrix and both firewall units were replayed in
one workload test per fault only. The checkpoint-and-rollback unit and the cluster cache
are later units, not part of this frame. The version register reads 0x0001_0000 and agrees
with the register header and the specification.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, `pdl_frame.f` lists the whole frame |
| `dv/` | top-level testbench, reference model and tests, unit testbenches, bound checkers, mutants, fault-simulation scripts, gate-level check |
| `doc/` | specification, design-review record, test plan, layout flow and fault simulation |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the join and leave protocol (Rumur) |
| `syn/` | timing constraints of the frame, the setup check of `make synth`, its hold report, and the flat layout flow in `syn/pnr/` |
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
mutants-equiv`, `make pnr` (the flat layout of the frame, about ten minutes), `make
gatesim` and `make faultsim` (over an hour with `FAULTSIM_JOBS=4` at the sizes above). The simulator, synthesis,
layout and equivalence tools are called only through `tools/`, whose README gives their
versions and which step each one runs.
