# Yola-SMT engine

Yola-SMT is the rename, schedule and replay engine of a four-thread RV64
out-of-order core, written in SystemVerilog. It renames four micro-ops per cycle
onto 256 integer and 192 FP physical registers, holds them in a 256-entry
reorder buffer shared by the four threads, and issues them from four issue
queues to seven ports. The front end, register file, execution units and LSU
are outside the engine and are modelled by the testbench. The target is ASAP7
with one clock at 320 MHz.

```
 front end (4 thread channels)                 APB --> ysmt_regs --> status_o
     |
 [thread choice] -> R1 -> R2 / dispatch ------> reorder buffer (64 rows x 4)
                     |        |                     ^            |
                 map tables  IQ0 IQ1 MQ FQ          |       commit (C), recovery
                 free lists    |  select (S)        |            |
                 checkpoints   v                    |      retire port (C+2)
                        issue registers (S+1)       |
                               |                    |
        ALU0 ALU/BR ALU1 MDU LD STA FP --------> completions (9 ports)
```

## Release 1.0

This is release 1.0 of the engine: `VERSION` reads 0x00000100, and
`sw/ysmt_regs.h` gives the same value. Every feature below is on main, and CI
runs lint, elaboration, coverage of every unit and top-level test, the formal
proofs and the mutant table (Build and test). The results table gives each
figure with the make target and test that measured it. The release checks
outside CI are met in part, and each miss is in the known issues with its best
figure: three units are laid out and pass, the others are not laid out (Known issues), the gate-level test ran on nine units of the netlist in
place of their RTL, not on the whole netlist, and the engine's timing has not
been measured since the age guard began to choose the oldest aged thread. No
known issue is a data corruption or a hang.

## Features on main

- Top level `ysmt_engine` with its final ports (doc/interface.rst).
- Two-stage rename of one thread per cycle, up to four micro-ops, with
  dependences and repeated destinations resolved inside the group, thread
  choice by fewest micro-ops in flight, and admission of the longest prefix
  that fits exact registered allowances.
- An age guard in the thread choice: a thread under its ROB minimum that was
  passed over for `RENAME_AGE` choices in a row (16 after reset, any value
  from 0 to 255, 0 turns the guard off) is aged, and aged threads are chosen
  first, the one that has waited longest first. A thread below its minimums
  is passed over at most `RENAME_AGE` + 3 times in a row in both modes.
- Free lists with a candidate buffer that gives four registers per cycle
  wherever the free registers lie, allocation masks per checkpoint, busy tables
  with same-cycle bypass.
- 24 checkpoints (at most eight per thread) with one-read restore, walk-back at
  four entries per cycle with one round-robin walker, exceptions, interrupts,
  refetch, kill, park, wake and start, per-thread flush broadcast with a
  sequence boundary, redirect log of four correct targets.
- Reorder buffer of 64 rows with per-thread row rings, commit of up to four per
  cycle with the passed-over override and per-thread commit limits, retire
  port two cycles after commit following the commit-stage checker interface of
  the χRVFormal README.
- Four issue queues with age matrices and oldest-first select with a rotating
  thread tie-break per port, wakeup buses at the fixed latencies, separate late
  completion ports for divides and load refills, per-thread divider gating.
- Speculative load wakeup for a four-cycle hit with three rotating poison bits,
  and selective replay: a miss or bank conflict cancels only the load's
  dependence cone, a conflicting load is selected again and a missed load
  completes on the refill port. Per-thread replayed counters and a replay
  throttle from the `REPLAY_THRESHOLD` and `REPLAY_DECAY` registers.
- Per-thread minimums and caps on the reorder buffer, the four issue queues and
  both register pools (`SHARE` registers), with the minimums of parked threads
  lent out, a miss throttle that holds a thread whose head load missed to its
  minimums, and a static mode with a quarter of every pool per thread and
  round-robin choices.
- Store-queue credits in program order, so a finite LSU store queue never
  overflows.
- APB registers (identity `ID` and `VERSION`, mode, replay threshold and
  decay, rename age limit, shares, per-thread control, state and counters) and
  the C header `sw/ysmt_regs.h`. The LSU has no software-visible registers, so
  it has no header.

## Build and test

| Command | What it does | Runs in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the two-thread build with eight spare registers, on the LSU (`rtl/lsu/ysmt_lsu.f`), and docutils on every chapter, the LSU's in `doc/lsu` included | yes |
| `make elab` | Yosys reads the whole engine and the LSU through slang and checks each for latches, combinational loops, undriven and multiply driven nets | yes |
| `make test` | Unit testbenches (free list, rename cluster with the age guard's rule check, reorder buffer, issue queue, APB registers) from `scripts/unit.sh`, the top-level tests against the Spike commit logs, and the LSU tests from `dv/lsu/run.sh` (`make test-lsu`) | through `make coverage` |
| `make coverage` | The same tests built with line, branch and cover-point coverage (`make coverage-unit`, `make coverage-top`, `make coverage-lsu`), then the report (`make coverage-report`), which checks the engine and the LSU each against its own targets and cover points | yes |
| `make formal` | SymbiYosys proofs and cover runs of `formal/*.sby` on the two-thread build with eight spare registers; a bounded proof needs a cover run of its depth, and `formal/known_failures.list` names the runs that fail for a known reason | yes |
| `make mutants` | Deliberate one-line RTL faults of `dv/mutants/mutants.tsv`: every test that a row names run on the design, then every row run against its test in a copy of the tree, and the eqy proof of the row marked equivalent | yes |
| `make model` | Murphi models of the load replay protocol and pipeline with rumur | no |
| `make synth` | Synthesis and timing of single units (`make synth-<unit>`), of the whole engine (`make synth-engine`) and of the LSU (`make synth-lsu`) on ASAP7, pre-placement estimates, from `syn/synth.sh` | no |
| `PNR_UNIT=<unit> make pnr` | Layout of one unit with the OpenROAD flow on ASAP7, at the slow and fast corners, with input and output budgets from the engine run (`make unit-budgets`), or the flat budgets for a unit of the LSU (`ysmt_lsu_<unit>`, none laid out yet); `PNR_RETIME=1` times a finished layout again with the current budgets (its first run had not ended when this was written) | no |
| `make gate-sim`, `make gate-x` | Units of a synthesized netlist in place of their RTL in one four-thread top-level test, and the netlist in Icarus from unknown values with idle inputs, every output bit named and checked against its valid (`GATE_SYNTH` names the synthesis folder) | no |

`make pnr` lays out units under 40,000 cells of the engine run at full size.
The larger ones are laid out with fewer entries and the same ports: the reorder
buffer with 2 rows per bank (8 entries of 256) and IQ0 with 8 of its 24
entries (doc/synthesis.rst, Layout).

The test command is `make lint elab coverage formal mutants`. The coverage
runs are the test runs, so the suites do not run twice: their verdicts are
those of `make test`, with the same known failures. `.ci/run` installs its
packages and then runs these targets side by side: `make coverage-top`, beside
`make lint`, `make elab` and `make formal` one after the other, and
`make coverage-unit` followed by `make mutants`. The other targets run at a
lower priority on the cores that the top-level tests leave idle, and
`make mutants` runs even when a unit test fails, because it runs its own tests
on the design first.
`make coverage-report` then merges the data of both suites and checks the
targets. The machine must provide Verilator 5.052, Yosys with slang, slang,
SymbiYosys with yices, bitwuzla and boolector, and Python 3.8 to 3.12 with
venv. `.ci/run` installs the RISC-V cross tools, the device-tree compiler,
docutils and ccache from Debian and the ISA reference.

Every script builds and runs with as many jobs as `nproc` gives, or
`YSMT_JOBS`. When ccache is installed, the Verilator builds compile through it
with the cache in `build/ccache`, which the mutant copies share. The unit
testbenches are compiled at `-O1` (`YSMT_UNIT_OPT`) into many small files, so
that a mutant recompiles only the files its change touches. `make mutants`
runs `YSMT_JOBS` rows at a time with one build job each (doc/verification.rst,
Mutants).

The last `.ci/run` before the changes below took 3,734 s on the eight cores
of an idle machine: `make lint` 64 s, `make elab` 234 s, `make formal` 492 s,
`make coverage-top` 473 s, `make coverage-unit` 1,208 s, `make coverage-report`
5 s and `make mutants` 2,458 s, where single mutant rows took up to 28 minutes.
The aims are half an hour on eight cores and 75 minutes on two, well inside the
CI limit of 120 minutes. The unit tests and the mutants were then made shorter
(doc/verification.rst, Rename cluster and issue queue unit tests, and Mutants):
the rename cluster testbench builds in 11 s of Verilator time instead of 112 s,
the unit models are compiled at `-O1`, the rename and issue queue tests stop at
their first error, the rename tests are shorter, and each mutant row runs the
test that fails it soonest on a compiler cache that the design run has filled.

The targets below were measured after these changes with the make targets
themselves, not with `.ci/run`, each on an empty `build` folder and compiler
cache as in a fresh clone: on eight cores (`YSMT_JOBS=8`) and on two
(`YSMT_JOBS=2` under `taskset -c 0,1`). Other builds shared the machine, and
the load average at the start of each run is given.
Every run below was measured under load, with a load average between 13 and
30, so none of them is a measure of the aims. The two-core run of
`make mutants` ran beside the eight-core runs and had not ended when this was
written, and the other targets were not timed after the changes.

| Target | Cores | Time | CPU time | Load average at start, end | Result |
|---|---|---|---|---|---|
| `make coverage-unit` | 8 | 1,114 s | 1,228 s | 20.8, 13.2 | 20 of 20 parts passed |
| `make mutants` | 8 | 872 s (design run 332 s) | 2,709 s | 13.2, 17.0 | 39 killed, m30 equivalent and proved, none waived |
| `make mutants` | 2 | not ended after 1,780 s: design run 962 s, then 23 of the 40 rows | not measured | 28.2 at start | the 23 rows run were killed |
| `make coverage-unit` | 2 | not run | | | |
| LSU rows of `make mutants` alone (`bash scripts/mutants.sh m45 ... m60`) | 4 | 518 s (design run 16 s, rows 17 s to 234 s) | 1,404 s | 20.7, 13.4 | 16 killed, none waived |
| `make lint`, `make elab`, `make formal`, `make coverage-top`, `make coverage-report` | 8 and 2 | not timed after these changes | | | |

The CPU times give a lower bound for two cores: `make coverage-unit` and
`make mutants` need at least 614 s and 1,355 s there.

Spike is not packaged for Debian, so the reference commit logs come from the
Spike executable shipped in the PyPI package spike 0.0.5.dev20 (Python bindings
of Spike), which `dv/scripts/install_spike.sh` installs into `build/tb/venv` and
which needs Debian's device-tree-compiler.

The documents are in doc/: the interface (ports, timing and the outcome of
requests that meet), the architecture and its unit chapters, synthesis and
layout, the replay model, the verification plan and the design review table.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Rename bandwidth, four threads of independent micro-ops (half ALU, a quarter loads, an eighth stores, an eighth multiplies), loads hitting, 10,000 cycles | at least 3.5 per cycle | 4.000 per cycle | `make test` (`mt_rename_bandwidth`) |
| Fairness, four identical threads, 20,000 cycles | every thread within 5% of the mean | largest deviation 0.59% | `make test` (`mt_fairness_identical`) |
| Progress, oldest ready micro-op of every thread | issued within 32 cycles | met in every test that ran to its end (longest wait 16 cycles, in `mt4_replay_random_s93`) | `make test` (reference model) |
| Progress of the other threads while one thread has every load missing or conflicting | issued within 32 cycles | longest wait 3 cycles in 9,850 samples | `make test` (`replay_storm_progress`) |
| Fairness, one thread whose dependent loads all miss at 300 cycles, against the same thread parked | others keep 85% | 100.1% dynamic, 99.4% static | `make test` (`fairness_missing_dynamic`, `fairness_missing_static`) |
| Replayed issues, four threads of random programs (generator's default mix, 16.4% of micro-ops load-dependent), 20% of loads missing, reset throttle values | below 10% | 0.15% (14 of 9,290 issues) | `make test` (`replay_rate_four_threads`) |
| Replayed issues, four threads of the load-dependent mix (66.7% of loads read within the next four micro-ops, 27.2% of micro-ops load-dependent), 20% of loads missing, reset throttle values | below 10% | 2.36% (316 of 13,376 issues) | `make test` (`replay_rate_dense`) |
| Retired micro-ops per cycle of threads 0 to 3 on the load-dependent mix, reset throttle values and throttle off (`REPLAY_THRESHOLD` at 65535) | none | 0.516, 0.520, 0.487, 0.554 in both runs (no thread reached the threshold) | `make test` (`replay_rate_dense`, `replay_rate_dense_unthrottled`) |
| Passes of a thread under its ROB minimum before it is chosen, reset age limit | at most `RENAME_AGE` + 3 (19) | longest run 16, in `fairness_missing_dynamic`; longest wait in `mt_double_flush_last_reg_s22` 9 cycles (344 before the age guard) | `make test` (share block) |
| Line and branch coverage of `rtl/`, every unit test and top-level test | 90% of lines and 90% of branches | 99.7% of lines (2,402 of 2,409), 99.5% of branches (2,723 of 2,737), no unit below 90% | `make coverage` |
| Cover points of the verification chapter's test plan, each by its named test | every point reached | 34 of 35 reached by their named tests; `share_static_aged` is reached only by `age_guard_static_switch_shares`, and its named test `age_guard_static_switch` is a listed known failure | `make coverage` |
| Formal proofs and cover runs on the two-thread build with eight spare registers | every run passes, every bounded proof reaches its events within its depth | 11 of 12 runs pass: free list (2, k-induction), schedule cone, issue queue conservation and progress, share caps and minimums (5, k-induction), retire order (bounded, depth 10, with its cover run reaching two retire groups of each thread in step 9), the register partition's cover runs (a commit release, a restore and a kill in step 5, a walk-back step in step 8); the register partition proof stops at depth 4 and is a listed known failure (`NOCOVER`) | `make formal` |
| Mutants, one-line RTL faults of `dv/mutants/mutants.tsv` | every row killed or proved equivalent, at most two waived | 56 rows. Engine, 40 rows: 39 killed, 1 (m30) survives its test and is proved equivalent by eqy (`scripts/mutants_prove.sh m30`, which `make mutants` runs), none waived. LSU, 16 rows (m45 to m60): 16 killed, none waived | `make mutants` (the LSU rows with `bash scripts/mutants.sh m45 ... m60`) |
| Outputs of the engine netlist (run F, 640,768 cells) from unknown values in Icarus, idle inputs | control outputs known within the cycle after reset ends, every data bit qualified by a known valid, every status bit and register read known | control outputs known from the first cycle of reset; 1,391 data bits unknown after 200 cycles, each qualified by its element's valid (known low); all 59 register reads known | `make gate-x` |
| Engine netlist (run F) in a four-thread top-level test against Spike, Verilator | passes | the whole netlist did not fit the machine's memory; nine units of it (recovery, retire, commit, registers, dispatch, checkpoint with its 11 macros, issue stage, replay, wakeup; 41,225 cells) in place of their RTL pass `mt4_random` (2,065 cycles, 2,914 retire slots) | `make gate-sim` with `GATE_UNITS` |
| Wakeup and select loop of IQ0, before placement | 3.125 ns | 1439 ps, slack 1651 ps | `make synth` |
| Worst slack of the synthesized units, before placement | 0 ps or more | 115 ps (`ysmt_rob_commit`, 1,925 cells, its last run); the other units were last run on an earlier design | `make synth-ysmt_rob_commit` |
| Worst slack of the whole engine before placement, 640,768 cells (run F, before the age guard chose the oldest aged thread) | 0 ps or more | 34 ps (`fe_group_i` to the thread choice), 119 ps register to register (`MODE` register through the partition to the thread choice), no failing path | `make synth-engine` (run F) |
| Layout of `ysmt_rob_commit` at full size (2,985 cells, 451 um^2) with budgets from engine run E | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | pass: setup 389 ps WC and 467 ps BC, hold 98 ps WC and 38 ps BC, 0 DRC, 40 min | `PNR_UNIT=ysmt_rob_commit make pnr` |
| Layout of `ysmt_wakeup` at full size (1,736 cells, 231 um^2) with budgets from engine run F | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | pass: setup 307 ps WC and 307 ps BC, hold 59 ps WC and 26 ps BC, 0 DRC, 42 min | `PNR_UNIT=ysmt_wakeup make pnr` |
| Layout of `ysmt_replay` at full size (5,141 cells, 670 um^2) with budgets from engine run F | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | pass: setup 357 ps WC and 618 ps BC, hold 60 ps WC and 25 ps BC, 0 DRC, 86 min | `PNR_UNIT=ysmt_replay make pnr` |
| Flow check of the layout with flat 625 ps budgets, `ysmt_wakeup` (1,736 cells) and `ysmt_rob_commit` | routed, no DRC, no negative slack at WC and BC | both pass; worst setup 88 ps (WC, `ysmt_rob_commit`), worst hold 8 ps (BC, `ysmt_wakeup`) | `make pnr` with `PNR_BUDGET_SDC` |
| Replay protocol model | runs to completion | 90,716 states, 19 s | `make model` |
| Replay pipeline model | runs to completion | 388,965 states, 146 s | `make model` |

`make lint` is clean on both builds and `make elab` reports no problem. The
unit and top-level test counts are printed by `make test`, whose known failures
are listed in `dv/tests/known_failures.list` and below.

## Known issues

- The design is laid out in part only. Three units pass `make pnr`: `ysmt_wakeup` (1,736
  cells) and `ysmt_replay` (5,141 cells) with budgets from engine run F, and
  `ysmt_rob_commit` (2,985 cells) with those of run E. The partition unit and
  `ysmt_dispatch` were stopped in detailed routing by the kernel for lack of
  memory (the partition three times, at up to 5.3 GB), the reorder buffer (2
  rows per bank) once in detailed routing for memory and once in placement for
  time, IQ0 (8 entries) in placement for time, and the recovery unit, placed
  with flat budgets, in detailed routing for memory. `ysmt_retire` and
  `ysmt_checkpoint` were still in detailed routing when these results were
  written. The registers, the issue stage, rename and the busy table were
  synthesized by the flow only, and the map table, the free lists, IQ1, MQ and
  FQ were not started. The runs shared the machine with a CI run and other
  builds. See doc/synthesis.rst,
  Layout.
- Timing at 320 MHz is met by the whole engine before placement only
  (`make synth-engine`, run F in doc/synthesis.rst): ideal clock, no wires,
  the slow corner only, hold not checked. Its worst path, 34 ps, runs from
  `fe_group_i` to the thread choice. The age guard that chooses the oldest
  aged thread came after run F, and the engine run of it was stopped before
  it finished, so the engine's timing with it has not been measured. In unit
  synthesis with flat budgets (`make synth-ysmt_dispatch`) the change cut the
  slack of the dispatch unit's worst input path to the rotating pointer from
  920 ps to 788 ps. A loss of that size on run F's 34 ps input path would
  fail 3.125 ns before placement.
- The age guard's choice of the oldest aged thread came after run F, so the
  unit budgets of the layouts and the netlist of the gate-level checks are
  those of the guard that chose the first aged thread at the pointer and
  refused a limit of 2.
- `make gate-sim` has not run on the whole engine netlist. Yosys was stopped
  for lack of memory at 5.7 GB while reading it, and scaled from the commit
  and recovery cluster the engine needs about 14 GB to flatten and at least
  18 GB to build in Verilator. Nine units of the run F netlist (41,225 cells,
  among them the checkpoint with its 11 `fakeregfile_32x46` macros) pass
  `mt4_random` in place of their RTL. The commit and recovery cluster
  (184,278 cells) was stopped at its 6 GB memory limit, so the reorder buffer
  and the `fakeregfile_64x64` model have not run at gate level. Gate-level
  builds leave out the cover points and the checkers bound into the engine.
- `make gate-x` checks idle inputs only. An unknown value that reaches an
  output later, under traffic, is not looked for.
- `regs_partition`, the proof that every physical register is in exactly one
  place, is bounded at depth 4 on a two-row reorder buffer. That depth ends
  before the first group reaches the reorder buffer, so `make formal` reports
  `regs_partition:prove` as `NOCOVER`, and it is listed in
  `formal/known_failures.list`. Its cover runs reach a commit release, a
  restore and a kill in step 5 and a walk-back step in step 8, but step 4 of a
  deeper bounded run stayed undecided for 15 minutes with yices and 9 minutes
  with abc, and a k-induction run without helper invariants did not finish.
  The partition under commits, restores, walk-backs and kills is checked by
  its twin `RegisterPartition` in every top-level test, not by a proof.
  `retire_order` is bounded at depth 10.
- A write of `MODE` that turns static mode on in mid-traffic frees nothing:
  until the threads holding more than a quarter of a pool have freed it,
  another thread can be refused part of its static minimum of that pool.
  `age_guard_static_switch_shares` stops on the property `MinimumAllowed`
  after such a switch, and is a listed known failure. The interface chapter
  states this and advises switching with the threads parked or drained.
- `age_guard_static_switch` does not reach its cover point `static_aged`
  under a limit of 4: no switch fell while a thread was still passed over.
  The share block times the writes from its own runs of passes, which are a
  lower bound of the engine's ages, so the case is reached by chance.
- After a write that turns static mode on, the share block's minimum check
  allows three more passes until every thread has been renamed or
  ineligible, because ages are kept across the write.
- `age_guard_mispredict_hog` fails its cover point `aged_chosen` under the
  reset age limit of 16: its three mispredicting threads are often all in
  recovery at once, so the waiting thread is renamed as the only eligible one
  before 16 passes (longest run 10). `age_guard_mispredict_hog_a4` reaches the
  point with a limit of 4.
- The rename cluster test checks eligibility one way only in its static age
  cases, because a choice reordered by the guard can fill a thread's quarter,
  and the test does not model the allowances.
- The check of the age guard's rule in the rename unit test (an exhaustive
  search and an sby proof by induction) has the formal time limit of 1,200 s.
  On a machine loaded far beyond its cores the proof reached that limit and
  the unit test failed; on a quiet machine the proof takes about 100 s.
- CI time on a quiet machine is not known for this tree. Its make targets
  were timed under a load average of 13 to 30 from other builds (Build and
  test), `.ci/run` itself was not run, and `make lint`, `make elab`,
  `make formal`, `make coverage-top` and `make coverage-report` were not timed
  after these changes, on either core count.
- `make coverage-unit` builds its four large testbenches (rename in both
  configurations, issue queue and schedule) with one job each beside the small
  ones, so on eight cores it used 1,228 CPU seconds in 1,114 s, and its end is
  set by those builds and by the age guard's proof.
- The mutant rows were not moved after the age guard changed the dispatch and
  partition units, and the runner finds each row by its text.
- The schedule testbench calls its tasks from many places, so its model is
  45 MB of C++, and a mutant that changes the model's class header (m37, m42,
  m44) compiles it all again, which made those rows the longest (about 190 s
  under load).
- The scripts are 2,759 lines, against an aim of under 2,500.
- `walk_moved_three` fails its cover point `walker_pick_cancelled`: with three
  threads no restore fell in the cycle in which the walker picked a waiting
  thread. `walker_pick_cancelled_waiting` and its short variant reach a
  cancelled pick with a third thread waiting, and `walk_moved_restore` with
  the walker idle. The reference model reads the cycle after a restore is
  decided as one in which the walker no longer serves the restored thread,
  which the commit chapter implies but does not state.
- `share_double_flush_last_reg` and `share_double_flush_last_reg_s24` fail
  their cover point because of their stimulus timing, not a state the engine
  can no longer reach. In each of their three cycles with two flushes a third
  thread takes a group, but the integer registers in flight are 6 to 70 below
  the pool, not within four. `share_double_flush_refetch` and
  `share_double_flush_refetch_gaps` reach the corner on the same engine.
- A full flush cannot come before the retire slot of a store committed before
  it, because by the recovery timing it comes three cycles after the commit
  at the earliest. `store_flush_close` reaches that earliest case 40 times
  (design review case 13).
- Moved walk-backs are checked exactly for their walker delay D where the
  model can decide every cycle, and their register counts only against a
  range. D of a window in which the model cannot decide a branch's checkpoint
  is only bounded.
- The replay throttle never engaged on the load-dependent mix, so its runs
  with the reset values and with the throttle off are identical and measure
  no cost.
- Static mode does not partition select bandwidth. Threads that share a port
  take turns at its select, so a thread's micro-ops can wait longer in its own
  queue quarter while other threads are busy. No test measures this.
- A thread whose group an allowance cut short waits up to three cycles for the
  rest to fit, which costs a lone thread rename cycles at a cap.
- The share checker counts ROB rows from sequence numbers. It knows them two
  cycles late, because the retire port shows a commit two cycles after it, and
  during a walk-back it counts the killed entries that `rob_count` still holds.
  Its age check sees only threads that qualify for its minimum check, so a
  thread under its ROB minimum but over another minimum is not checked.
- The replayed counters can be checked only within bounds at the ports,
  because a dropped issue is never presented.
- The miss throttle is checked in one direction: a missed head load must set
  it, but the 16-cycle hold after the load completes is not checked.
- The mutant table's run times were measured on a shared machine, and the
  engine, RAM, rename-cluster and schedule-cluster files have no row
  (`ysmt_commit_recovery` has no line the draw can mutate).
- The drain's round-robin order is checked only in `l9_drain_round_robin`
  (`+check_round_robin=1`), and the check allows one write more than
  round-robin order does.
- Interrupts have no Spike reference, and the testbench cannot run in Icarus
  because its models use queues of structs.
