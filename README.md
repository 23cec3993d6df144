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
  entries and the voter. The answer hold and the isolation hold are formed twice, the second
  in complement form from independent inputs, and checked in two rails where they are read. The sequencer registers the cores' EXIT and R handshakes before its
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

## Checkpoint-and-rollback unit

The first companion block, `pdl_rollback`, sits on one AXI4 port between a lockstep checker
and the interconnect. On a free port it passes every channel through with no added cycle.
While the port is locked it holds the group's writes in an 8 KiB epoch buffer until software
commits a checkpoint, merges buffered bytes into the group's reads, and discards the epoch on
the checker's error event, so that a pair can go back to its last checkpoint without a frame
reset. Its specification is `doc/rollback.rst`.

- Request sorting on a locked port: modifiable writes buffered and answered by the unit,
  modifiable reads passed and merged, device and exclusive accesses drained ahead and held
  until confirmed, and a window with COMMIT and STATUS, ordered by the local-answer rule.
- Epoch buffer of 512 lines of 16 bytes, 4-way, in 16 ASAP7 register-file macros with
  per-byte SECDED, tags, byte masks and line states in flops with parity, and clean copies
  kept for reads issued before a drain write (drain generations).
- Commit, forced and unlock drains, one line per cycle, with the bus-error record.
- Epoch controller with confirmation delay, arm settle, rollback count and limit, and arm
  and empty pairs for the frame, held twice with the second copy in complement form.
- Control copies of the front, merge and drain in kept modules, compared every cycle;
  byte parity from entry to exit; alternating dual-rail integrity and phase pins.
- APB4 register block and a C register header (`sw/include/pdl_rb_regs.h`).

The frame's side of the recovery (arm, empty and error-event pins, the recovery reaction)
and the cluster top `pdl_cluster` are not built yet.

## Measured results

Each figure names the make target that measured it. The limits are the requirements' own.
Unless a row says otherwise, the figures were measured on the RTL and testbench of the
commit that carries this README.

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
| an error judged in or before the exit answer's decision cycle wins over the answer | always | every offset from 8 cycles before the answer to 4 after it, for a pair leader and checker, each slot of a full triple and both members of a degraded one, as the reference model predicts, with the members' RREADY high, low on random cycles, and holding the SUCCESS beat for 3 or 5 cycles | `make test` |
| unit and top-level tests, directed and random | all pass | 25 unit runs and 296 top-level runs pass, among them 44 random runs of about 16,500 cycles each (`top_random_*`); none is listed as known to fail | `make test` |
| planted faults | every one caught, proved equivalent or waived (at most two) | 48 rows of the frame: 44 caught, 3 proved equivalent (`make mutants-equiv`), 1 waived; with the rollback unit's 15 rows, 63 rows and 2 waivers in all | `make mutants` |
| RTL line and branch coverage over the top-level tests | 90 percent | 100.0 percent of lines (553 of 553) and 98.2 percent of branches (821 of 836), Verilator, 295 passing runs counted; `top_cst_status_first_read` fails under Verilator and is left out (see known issues) | `make coverage` |
| cover points of the test plan | every bin hit | 230 of 230 bins hit, none listed as a hole | `make coverage` |
| every divergence detected within the bound (proof) | t+4 in a pair, t+5 in a triple | pairs proved by k-induction, depth 5; triples proved by k-induction, depth 6 (`triple.prove`), also while the voted path is flushed, with a bounded check to depth 10 of a path flushed in every cycle (`triple.flushed`); idle entries never report, proved by k-induction, depth 2 (`detect.idle`) | `make formal-ci`, `make formal` for `triple.flushed` |
| no voted output without a majority (proof) | never | proved by k-induction, depth 6 | `make formal-ci` |
| no AXI transaction lost or duplicated across a regrouping (port proof) | never | proved by k-induction, depth 2, full environment | `make formal-ci` |
| both sequencer copies and lock rails agree (proof) | always | proved by k-induction, depth 2, with group-table invariants | `make formal-ci` |
| no single faulty input changes a lock indicator (proof) | never, or bounded to 88 cycles | lock rule proved by k-induction, depth 2, and unlock rule by k-induction, depth 3 | `make formal-ci` |
| join and leave protocol, four cores, one faulty requester | no error, no deadlock | 10 model parts pass, every cover reached: join model 1,384,416 states in four parts (one per faulty core), pipeline model 5,857,956 states in six parts (pair and triple, safe-state errors and outvotes, with and without self-test) (`model/README.rst`) | `make model` |
| CI from a clean clone with an empty HOME | passes | passed in 49 minutes 50 seconds on this commit's code on a shared machine: lint, elaboration, `make formal-ci` (14 tasks and the simulator runs of their properties, longest task `vote.prove` 333 s), `make coverage` (the rollback unit in four Verilator builds), `make test` (505 runs) and all 63 mutants | `.ci/run` |
| elaboration | no latch, loop, undriven or multiply driven net | clean | `make elab` |
| lint | Verilator -Wall and slang clean | clean on the RTL, the top-level testbench and every unit testbench, each waiver in `dv/lint_tb.vlt` named by file or signal with its reason | `make lint` |
| synthesis at 600 MHz, ASAP7 slow corner | no negative setup slack | met: +3.6 ps worst setup slack, 0 ps total negative slack; 129,166 cells (19,226 registers), area 17,504; hold -8.9 ps before repair, reported only (see known issues); excerpt in `tools/logs/synth_excerpt.txt` | `make synth` |
| flat layout of the frame at 600 MHz, WC and BC | every net routed, no router violation, no negative setup or hold slack | met: 147,876 cells, area 19,281.9 um2 at 49.8 percent utilisation; setup +63.1 ps (WC) and +339.9 ps (BC), hold +28.8 ps (WC) and +9.4 ps (BC), total negative slack 0 at both; 0 router violations; 148,675 of 148,675 nets routed; synthesis 0.3, layout 5.6 and equivalence 0.9 minutes with `PNR_THREADS=4` (`doc/layout.rst`) | `make pnr` |
| routed netlist equal to its RTL | proved | proved | `make pnr` |
| synthesized frame netlist from unknown values, a pair and a triple test | pass, every control output known from the first edge after reset | 6 of 6 runs pass (`top_pair_traffic` seeds 1 and 2, `top_triple_join` seeds 1 to 4), known-output check in every run | `make gatesim` |
| activated stuck-at faults detected in time or without effect | 99 percent per unit | met as a sample estimate on this commit, not shown at the release size (see known issues): 150 activated faults replayed per unit in one workload test each; sequencer 99.3 percent (95 percent interval 96.3 to 99.9, one escape); compare matrix, voter, firewall region sets, firewall stages and the answer gate 100 percent each (97.5 to 100); all six pooled 99.9 percent of 900 (99.4 to 100); 9 minutes on 3 jobs. A sample of the same size on the commit before the pair checker's tail hold gave the sequencer 97.3 percent (93.3 to 99.0, four escapes) | `make faultsim FAULTSIM_JOBS=3 FAULTSIM_ARGS="--tests-per-fault 1 --replay-limit voter=150,compare_matrix=150,sequencer=150,firewall=150,fw_stage=150,error_gate=150"` |

### Checkpoint-and-rollback unit

Measured on the unit alone, in its own testbench (`dv/rollback/`), on the RTL of this commit.

| figure | limit | measured | make target |
|---|---|---|---|
| added cycles on a free port, every channel | 0 | 0 on AW, W, AR, R and B | `make test` |
| added cycles on a locked port, requests | at most 1 | 1 | `make test` |
| added cycles on a locked port, read data per beat, merged or not | at most 3 | 3 | `make test` |
| buffered write's B after its last W beat | within 4 cycles | 4 | `make test` |
| throughput on a locked port | one beat per cycle on W and R | no W stall and no R gap in a burst | `make test` |
| COMMIT answered after its handshake, L buffered lines, interconnect always ready | CONFIRM_CYCLES + L + 16 (21 + L at the default 5, 31 + L at 15) | at most 13 + L at CONFIRM_CYCLES 5, at most 23 + L at 15 | `make test` |
| tests of the unit alone, directed and random | all pass | 184 runs pass: 89 at the defaults (512 lines in 4 ways, CONFIRM_CYCLES 5), 88 at 256 lines in one way with CONFIRM_CYCLES 15 (`_256x1_15`) and the 7 runs of the COMMIT confirmation and revoked-write drain tests at CONFIRM_CYCLES 1 (`_512x4_1`), among them `unit_rb_random` on fourteen seeds at each of the first two with backpressure on every channel; none is listed as known to fail | `make test` |
| containment, exactly-once answers and the merge rule (proofs) | proved | not on this commit: bounded proofs were written and are not merged yet | `make formal` |
| epoch protocol (Rumur) | no error, no deadlock | 4 model parts pass, every cover reached, 14,079,740 states in all (`model/README.rst`) | `make model` |
| planted faults of the unit | every one caught, proved equivalent or waived | 15 rows: 13 caught, 1 proved equivalent (`make mutants-equiv`), 1 waived | `make mutants` |
| RTL line and branch coverage of the unit | 90 percent | 99.1 percent of lines (214 of 216), 98.5 percent of branches (401 of 407), Verilator, procedural code only, over the three builds, 184 passing runs counted, none left out | `make coverage` |
| cover points of the unit's test plan | every bin hit or listed | 69 of 93 bins hit; the other 24 are epoch state and event pairs that cannot occur, listed with their reasons in `dv/rollback/coverage_holes.txt` | `make coverage` |
| lint and elaboration | clean | Verilator -Wall and slang clean, no latch, loop, undriven or multiply driven net, the register-file macro a black box, each at the defaults and at CONFIRM_CYCLES 15, BUFFER_LINES 256, BUFFER_WAYS 1 | `make lint`, `make elab` |

## Known issues

Each line is a test, target or feature that is not met or not built, with its reason.

- The sequencer's fault coverage is not shown to meet 99 percent. On this commit a sample of
  150 activated faults gave 99.3 percent (95 percent interval 96.3 to 99.9), and a sample of
  the same size on an earlier commit, whose sequencer differs only by the pair checker's
  tail hold, gave 97.3 percent (93.3 to 99.0). The two runs printed five escapes, none
  mended: a window answer bit (`seq_port_win_o[12]`) stuck at 1, a bit of the error unit's
  flags into the sequencer (`err_seq_i[19]`) stuck at 1, a bit of the port status output
  (`seq_port_status_o[9]`) stuck at 0 on its branch past the output compare, a net of copy B
  stuck at 0 that changes a port request in cycle 15 and is flagged only in cycle 166, and a
  gate input stuck at 1 whose effect reaches a core's AXI answer some 3,900 cycles after it
  first deviates. Both runs used the reduced size of 150 activated faults per unit in one
  workload test each, because the release size (every activated fault of the voter and at
  least 500 per other unit, two workload tests per fault, several hours) did not fit the
  time of the run, as on the earlier commit. The figures are sample estimates, and the
  replay into the frame is open-loop. The other five units showed no escape in either run.
- The answer gate's two forms share their clock, reset and the stems of their sources (the
  unit flag nets, the compare-pair outputs and copy A's table net before its branches). The
  port's own rail check and the OR in front of R valid are single and not fault-simulated,
  and neither is the rest of the error unit. The complement table that the gate reads from
  the sequencer (`seq_err_table_n_o`) is not in the sequencer's output compare, so a stuck
  bit there shows only when it changes a hold, and then it holds and is flagged.
- The setup margin of `make synth` is thin (+3.6 ps on this commit, +21.8 ps on the commit
  before the EXIT arrivals took the base of the group's slot-0 handover, whose worst paths
  do not pass through that change, and +38.0 ps before the repairs of the exit release, the
  flushed triple and the window decode)
  and moves with unrelated RTL changes (intermediate states of these repairs gave -9.7 to
  +24.1 ps, and equivalent states of the sequencer's registered handshakes earlier gave
  -20.3 to +36.6 ps). The fan-out limit of 8 in the constraints, which the margin rests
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
  EXIT. `top_dissolve_open_window` needs
  the design to release the checker at offset -2, where the specification also allows
  holding it. The group warm reset test accepts the members' reset anywhere from 2 to 6
  cycles after the sampling edge, because the specification gives no exact cycle.
- A pair checker that misses the EXIT answer sees no valid and no request ready from the
  cycle after its due cycle until it is held, through a tail-hold control that the
  sequencer drives from a flop per core. Like the other core controls it is checked only by
  the sequencer's output compare, so a stuck-at-1 on its branch into the replication unit
  silences a core's valids and readys with no check that names it.
- `top_cst_status_first_read` passes in the simulator but fails under Verilator in `make
  coverage`, which leaves failing runs out of its counts: there its APB write and read do not
  land in the planned cycles, so the first CST_STATUS read returns 0. The queueing of APB
  transfers behind the test's hold is scheduled differently by the two simulators; this was
  not mended.
- The vote proof holds WIN_BASE constant, so a base move between the handovers of a
  triple's copies is checked in simulation only (`top_triple_win_base_status`,
  `top_exit_base_triple`, `top_random_race_win_base`). The frame checker's assertion on the
  members' EXIT arrivals chooses the base by slot as the design does, so an error in that
  rule common to both is caught only by the reference model in the tests that move WIN_BASE
  during an exit (`top_exit_base_pair`, `top_exit_base_triple`).
- The compare and registered-flag errors light the ports of the group's member mask, which
  leaves out an isolated member that does not own the port, where the specification's
  Errors section includes isolated members; the pin is already lit in every case tested, so
  no test shows the difference. The triple proof checks that the right ports light but not
  that the port of a member released before the judgment stays dark; `unit_error` and
  `top_tail_outvote_released` check that. The test of a group warm reset against a leader
  offered a STATUS answer (`top_reset_quiet_group`) passed also on the RTL before the gate on
  the warm reset pins, so no test was seen to fail on that case.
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
  00 or 11 in a pair raises no error and has no effect at the ports.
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
  outside the runs that show them (`top_random_race_cst_drain`, `top_random_race_win_base`),
  a START during a join's drain and a WIN_BASE move while a triple runs. The interconnect model is still reset with
  `rst_ni`. The seeds of `top_random_fw_copy`, `_fw_stage`, `_no_majority_core` and
  `_exit_error` were chosen for an earlier random stream and are now plain extra seeds. The
  unit testbenches still draw with `$urandom` and run in the simulator only.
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
- The frame's coverage build under Verilator (`make coverage`) took 4 minutes 35 seconds with
  two compile jobs on a shared machine, and its largest generated file is about 7 MB.
  Verilator copies a task's body into every call, so a test group whose tests share one task
  picks the arguments in its case and calls the task once after it. New test groups should do
  the same, or the build grows with every test that calls a large task.
- The ECC-protected cluster cache, which the requirements name as the second companion
  block, is not started.

### Checkpoint-and-rollback unit

- Random seeds beyond the listed ones were run once from a scratch test list on this
  commit's RTL and testbench: seeds 11 to 200 of `unit_rb_random` pass at the defaults, and
  at 256 lines in one way with CONFIRM_CYCLES 15 all but seed 57 pass. Seed 57 there fails
  with "irrevocable AR presented before its forced drain ended", also on the commit before
  the COMMIT confirmation repair. Its cause was not looked for.
- An irrevocable write is held until every older write has handed over its W beats and they
  are stored and drained, so an irrevocable read that waits beside such a write is held
  until that write's forced drain ends as well. A read sorted in FIXED with no dirty line
  may be presented while a forced drain that a later access started runs, or wait for it,
  and the reference model accepts both from its estimate of when FORCE was entered, which
  runs a cycle ahead of the unit.
- The reference model checks STATUS fields within four cycles and the arm and empty pairs
  within three, estimates when clean copies retire, and infers when the forced and unlock
  drains start, so a timing fault smaller than that slack is not seen.
- After an uncorrectable byte has stopped a forced drain, a waiting irrevocable access is
  never released in UNLOCK, so the port does not return to free until reset.
- The control copies of the front, merge and drain share their next-state logic, so a design
  error common to both copies is not caught by the compare. The drain checks the ID only of
  B responses it takes.
- Mutant M57 is waived: it drops the discard that follows an unlock drain when an event
  comes during it. Every output of the unit was traced with and without it over 112 runs and
  none differed, and eqy cannot prove it equivalent because the state bit itself differs, so
  that logic may be redundant.
- The macro's Liberty file does not give the polarity of its enables and mask; the
  simulation model and the wrapper take them as active high (`doc/rollback.rst`).
- Drain writes carry the unit's own AxPROT (`CTRL.DRAIN_PROT`), not the stores' own. A reset
  of the unit alone while its port is locked loses the buffered epoch.
- The unit has no synthesis, layout, gate-level or fault-simulation target yet. A trial
  synthesis outside the project met the clock in the synthesis tool's layout estimate, while
  the ideal-clock static report showed a high-fanout strobe net in the buffer's store stage
  about 1.4 ns short, which buffering must close. `pdl_rb_front.sv` is at the size at which
  the house style splits a module.
- The protocol model of the epochs (`model/rb_epoch.m`) runs one set with one way, two
  addresses, one ID and single beats, with two stores and two reads per part; parts with
  three stores were stopped at the five-minute limit (`model/README.rst`).
- Tests, lint and elaboration build the unit at two geometries, the defaults and 256 lines
  in one way with CONFIRM_CYCLES 15, and only the seven COMMIT confirmation and
  revoked-write drain tests run a third build with CONFIRM_CYCLES 1. Legal parameters that
  give the RTL another shape are not tested: 2 ways (a find-first tree of one level), 3, 5,
  6 or 7 ways (a padded find-first tree), 512 sets or more (a block index of two bits or
  more), the rest of the list at CONFIRM_CYCLES 1 (slot ages that never count) and
  CONFIRM_CYCLES 2, 6 or 14 (a final slot age of all ones). Scratch runs of Verilator -Wall, slang and the elaboration check on 21 geometries,
  outside `make`, all passed. At 1, 3, 5 and 6 ways the elaboration check warns twice of a
  read past the last way, which the RTL masks (`tools/README.rst`).
- A scratch run of the whole test list at CONFIRM_CYCLES 1 and at 2, with `unit_rb_random`
  on 30 more seeds at 1, failed 11 of 236 runs, each the same before the COMMIT
  confirmation repair. Eight are an unlock drain pass that starts after an event in UNLOCK
  has discarded the lines, so the empty pair shows not empty for the pass's two cycles
  where the reference model has empty (`unit_rb_event_in_unlock`,
  `unit_rb_model_unlock_irrevocable`, `unit_rb_unlock_trickle`). The specification does
  not say whether such a pass may start. Two are `unit_rb_random` seed 5, where the unit
  discards on an event just after an irrevocable read moved the epoch to FORCE while the
  model takes the forced drain as started. One is `unit_rb_commit_timing` at 1, which
  answers one cycle later than the test's commit table scaled down to that bound, a table
  that the specification gives at the default bound only.
- A commit entered from FIXED is not armed between its COMMIT's confirmation and the start
  of its drain, which a store still on its way or waiting for a clean copy can delay, as
  the arming rule says. An error event in that gap lets the commit finish and counts, so
  STATUS.count reads 1 after the discard although the frame saw the unit disarmed.
- A COMMIT that waits behind a forced drain is answered SLVERR when an error event
  discards that drain's epoch, also when the event came after the COMMIT's own
  confirmation, as the FORCE rows of the event table say. The Window offsets table does
  not list that case among the reasons for SLVERR. The same holds for an event in the one
  FIXED cycle between the forced drain's end and the waiting COMMIT's start.
- The specification gives no bound on the COMMIT's answer when its drain waits for a
  store held behind a clean copy. The COMMIT confirmation tests bound it by the slow read's
  return plus CONFIRM_CYCLES + 17 cycles, and require the empty pair to show not empty from
  five cycles after the COMMIT's handshake, both allowances of the tests.
- CONFIRM_CYCLES outside 1 to 15 is accepted with no message. At 16 the epoch controller's
  four-bit confirm count wraps to 0, so a write counts as confirmed at once. Only the
  testbench's bound checker refuses such a value.
- Verilator -Wall and slang do not report part of a packed two-dimensional array left
  undriven (mutant M63, the drain pick's padding bits). Only `make elab` does, at the
  second geometry. Verilator's simulation starts such bits at 0, so the coverage runs do not
  show it either, while the simulator's four-state runs show unknown values at the ports.
- The drain-order tests check the order of sets only, because the ports do not show the way
  a line was stored in.
- The buffer's and the front's own testbenches in `dv/rollback/unit/` are not run or linted
  by any make target. A scratch run of the buffer's testbench at 384 lines in 3 ways passed
  and caught M63's fault; at one way it does not build.

## Release 1.0

Release 1.0 of the frame is claimed on this commit. Every feature of the frame is built, and
no data corruption or hang is known. The RTL passes `make test` with no test listed as known
to fail, `make lint`, `make elab`, every proof task of `make formal` (the CI set in
`.ci/run` and `triple.flushed` on its own), `make mutants` and `make coverage` (see the
results table). The layout meets timing at both corners with every net routed and no router
violation, the routed netlist is proved equal to the RTL (`make pnr`), and the synthesized
netlist passes its six gate-level runs from unknown values (`make gatesim`). One target is
not shown and is listed under known issues: the sequencer's fault coverage, 99.3 percent of
a reduced sample on this commit and 97.3 percent of one on an earlier commit, against 99
percent. The version register reads 0x0001_0000 and agrees with the register header and the
specification.

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, `pdl_frame.f` lists the whole frame and `pdl_rollback.f` the rollback unit |
| `dv/` | top-level testbench, reference model and tests, unit testbenches, bound checkers, mutants, fault-simulation scripts, gate-level check; the rollback unit's testbench in `dv/rollback/` and the register-file macro's simulation model in `dv/macros/` |
| `doc/` | specifications of the frame (`interface.rst`) and the rollback unit (`rollback.rst`), design-review record, test plan, layout flow and fault simulation |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the join and leave protocol and of the rollback unit's epochs (Rumur) |
| `syn/` | timing constraints of the frame, the setup check of `make synth`, its hold report, and the flat layout flow in `syn/pnr/` |
| `sw/include/` | register headers of the frame and the rollback unit |
| `tools/` | the team's simulation, synthesis and equivalence tool wrappers (see `tools/README.rst`) |

## Running the checks

The test command is `make test`: the unit and top-level tests of the frame and the tests of
the rollback unit in the simulator, each with a summary line "N passed, N failed", and the
register header checks. Lint, elaboration, coverage and mutants cover both blocks. `make lint` runs
Verilator -Wall and slang on the RTL and Verilator on every testbench, `make elab` checks the
elaborated design for latches, loops and undriven or multiply driven nets and that each core's
warm reset leaves the frame from a flop, `make mutants`
runs the planted faults of `dv/mutants/mutants.tsv`, `make coverage` measures line, branch
and cover-point coverage with Verilator, and `make formal-ci` runs the proofs that fit CI's
budget. CI runs these six through `.ci/run`. Outside CI: `make synth`, `make model`,
`make formal` (all proofs of the frame, adding the flushed-triple check to the CI set), `make
mutants-equiv`, `make pnr` (the flat layout of the frame, ten to thirty minutes), `make
gatesim` and `make faultsim` (9 minutes with `FAULTSIM_JOBS=3` at the reduced sample above, and several hours at the release size). The simulator, synthesis,
layout and equivalence tools are called only through `tools/`, whose README gives their
versions and which step each one runs.
