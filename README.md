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
  the C header `sw/ysmt_regs.h`.

## Build and test

| Command | What it does | Runs in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the two-thread build with eight spare registers, and docutils on every chapter | yes |
| `make elab` | Yosys reads the whole design through slang and checks for latches, combinational loops, undriven and multiply driven nets | yes |
| `make test` | Unit testbenches (free list, rename cluster with the age guard's rule check, reorder buffer, issue queue, APB registers) from `scripts/unit.sh`, and the top-level tests against the Spike commit logs | through `make coverage` |
| `make coverage` | The same tests built with line, branch and cover-point coverage (`make coverage-unit`, `make coverage-top`), then the report (`make coverage-report`) | yes |
| `make formal` | SymbiYosys proofs and cover runs of `formal/*.sby` on the two-thread build with eight spare registers; a bounded proof needs a cover run of its depth, and `formal/known_failures.list` names the runs that fail for a known reason | yes |
| `make mutants` | Deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, every row run against its test in a copy of the tree | yes |
| `make model` | Murphi models of the load replay protocol and pipeline with rumur | no |
| `make synth` | Synthesis and timing of single units (`make synth-<unit>`) and of the whole engine (`make synth-engine`) on ASAP7, pre-placement estimates, from `syn/synth.sh` | no |
| `PNR_UNIT=<unit> make pnr` | Layout of one unit with the OpenROAD flow on ASAP7, at the slow and fast corners, with input and output budgets from the engine run (`make unit-budgets`); `PNR_RETIME=1` times a finished layout again with the current budgets | no |
| `make gate-sim`, `make gate-x` | Units of a synthesized netlist in place of their RTL in one four-thread top-level test, and the netlist in Icarus from unknown values with idle inputs, every output bit named and checked against its valid (`GATE_SYNTH` names the synthesis folder) | no |

`make pnr` lays out units under 40,000 cells of the engine run at full size.
The larger ones are laid out with fewer entries and the same ports: the reorder
buffer with 2 rows per bank (8 entries of 256) and IQ0 with 8 of its 24
entries (doc/synthesis.rst, Layout).

The test command is `make lint elab coverage formal mutants`. The coverage
runs are the test runs, so the suites do not run twice: their verdicts are
those of `make test`, with the same known failures. `.ci/run` installs its
packages and then runs these targets side by side: `make coverage-top`, the
longest chain, beside `make lint`, `make elab` and `make formal` one after the
other, and `make coverage-unit` followed by `make mutants`. The other targets
run at a lower priority on the cores that the top-level tests leave idle.
`make coverage-report` then merges the data of both suites and checks the
targets. The machine must provide Verilator 5.052, Yosys with slang, slang,
SymbiYosys with yices, bitwuzla and boolector, and Python 3.8 to 3.12 with
venv. `.ci/run` installs the RISC-V cross tools, the device-tree compiler,
docutils and ccache from Debian and the ISA reference.

Every script builds and runs with as many jobs as `nproc` gives, or
`YSMT_JOBS`. When ccache is installed, the Verilator builds compile through it
with the cache in `build/ccache`, which the mutant copies share. The unit
testbenches are compiled without optimization (`YSMT_UNIT_OPT`, `-O0` by
default) into many small files, so that a mutant recompiles only the files its
change touches.

The last full run of `.ci/run` from a clean clone, with an empty HOME, had six
cores (`taskset -c 2-7`, so `nproc` gave 6) of an eight-core machine that a
layout run, an engine synthesis and the two-core run below shared (load
average about 20). It took 2,644 s, about 44 minutes, against the half hour
that CI aims at. Every target passed except `make coverage-report`, which
found no cover point in the data, because a merge had dropped the cover module
from the top-level testbench. That was mended, and `make coverage-top` and
`make coverage-report` were run again on the mended tree (last rows).

| CI step | Started after | Time |
|---|---|---|
| Packages and Spike | 0 s | 25 s |
| `make coverage-top` | 25 s | 462 s, 110 passed and the 4 known failures |
| `make lint` (low priority) | 25 s | 125 s |
| `make elab` (low priority) | 150 s | 247 s |
| `make formal` (low priority) | 397 s | 639 s, 9 proofs passed (the two cluster proofs were run again after their harness began to drive the age limit, and passed) |
| `make coverage-unit` (low priority) | 25 s | 1,060 s, 5 testbenches passed |
| `make mutants` (low priority) | 1,085 s | 1,554 s, 40 rows, 39 killed, 1 proved equivalent, none waived |
| `make coverage-report` | 2,639 s | 5 s, failed (no cover point in the data) |
| Whole run | | 2,644 s |
| `make coverage-top` again, mended tree | | 592 s, 110 passed and the 4 known failures |
| `make coverage-report` again | | 5 s, passed (lines 99.7%, branches 99.5%, all 33 cover points reached) |

A run with two cores (`taskset -c 0,1` with `YSMT_JOBS=2`, the other work of
the machine kept off those cores) was made of an earlier commit, with every
target of the table above but before the last test additions,
the depth and time limit of the formal proofs and the cover-point fixes. It
took 4,742 s, about 79 minutes: above the 75 minutes it aims at, and under the
120 minutes that CI allows. Its parts took 303 s (`make lint`), 467 s
(`make elab`), 1,120 s (`make formal`, in which five proofs reached the
former limit of 300 s, so a run with the limit of 1,200 s takes longer),
1,113 s (`make coverage-top`), 1,983 s (`make coverage-unit`), 2,618 s
(`make mutants`, after the unit tests) and 4 s (`make coverage-report`,
which failed on a cover point whose named test was changed after that
commit). The unit tests followed by the mutants are the longest chain on two
cores.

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
| Line and branch coverage of `rtl/`, every unit test and top-level test | 90% of lines and 90% of branches | 99.7% of lines (2,394 of 2,401), 99.5% of branches (2,715 of 2,729), no unit below 90% | `make coverage` |
| Cover points of the verification chapter's test plan, each by its named test | every point reached | all 33 reached by their named tests | `make coverage` |
| Formal proofs and cover runs on the two-thread build with eight spare registers | every run passes, every bounded proof reaches its events within its depth | 11 of 12 runs pass: free list (2, k-induction), schedule cone, issue queue conservation and progress, share caps and minimums (5, k-induction), retire order (bounded, depth 10, with its cover run reaching two retire groups of each thread in step 9), the register partition's cover runs (a commit release, a restore and a kill in step 5, a walk-back step in step 8); the register partition proof stops at depth 4 and is a listed known failure (`NOCOVER`) | `make formal` |
| Mutants, one-line RTL faults of `dv/mutants/mutants.tsv` | every row killed or proved equivalent, at most two waived | 40 rows: 39 killed, 1 (m30) survives its test and was proved equivalent by eqy (`scripts/mutants_prove.sh m30`, which `make mutants` does not run), none waived | `make mutants` |
| Outputs of the engine netlist (run F, 640,768 cells) from unknown values in Icarus, idle inputs | control outputs known within the cycle after reset ends, every data bit qualified by a known valid, every status bit and register read known | control outputs known from the first cycle of reset; 1,391 data bits unknown after 200 cycles, each qualified by its element's valid (known low); all 59 register reads known | `make gate-x` |
| Engine netlist (run F) in a four-thread top-level test against Spike, Verilator | passes | the whole netlist did not fit the machine's memory; nine units of it (recovery, retire, commit, registers, dispatch, checkpoint with its 11 macros, issue stage, replay, wakeup; 41,225 cells) in place of their RTL pass `mt4_random` (2,065 cycles, 2,914 retire slots) | `make gate-sim` with `GATE_UNITS` |
| Wakeup and select loop of IQ0, before placement | 3.125 ns | 1439 ps, slack 1651 ps | `make synth` |
| Worst slack of the synthesized units, before placement | 0 ps or more | 115 ps (`ysmt_rob_commit`, 1,925 cells, its last run); the other units were last run on an earlier design | `make synth-ysmt_rob_commit` |
| Worst slack of the whole engine before placement, 640,768 cells (run F, before the age guard chose the oldest aged thread) | 0 ps or more | 34 ps (`fe_group_i` to the thread choice), 119 ps register to register (`MODE` register through the partition to the thread choice), no failing path | `make synth-engine` (run F) |
| Layout of `ysmt_rob_commit` at full size (2,985 cells, 451 um^2) with budgets from engine run E | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | pass: setup 389 ps WC and 467 ps BC, hold 98 ps WC and 38 ps BC, 0 DRC, 40 min | `PNR_UNIT=ysmt_rob_commit make pnr` |
| Flow check of the layout with flat 625 ps budgets, `ysmt_wakeup` (1,736 cells) and `ysmt_rob_commit` | routed, no DRC, no negative slack at WC and BC | both pass; worst setup 88 ps (WC, `ysmt_rob_commit`), worst hold 8 ps (BC, `ysmt_wakeup`) | `make pnr` with `PNR_BUDGET_SDC` |
| Replay protocol model | runs to completion | 90,716 states, 19 s | `make model` |
| Replay pipeline model | runs to completion | 388,965 states, 146 s | `make model` |

`make lint` is clean on both builds and `make elab` reports no problem. The
unit and top-level test counts are printed by `make test`, whose known failures
are listed in `dv/tests/known_failures.list` and below.

## Known issues

- The design is laid out in part only. With budgets from engine run E, only
  `ysmt_rob_commit` has been laid out (`make pnr`, pass). The engine
  synthesis that the budgets come from finished late, after a first run ran
  out of memory on a shared machine, so the other units were not laid out:
  the partition run was still in the flow, and the reorder buffer (2 rows per
  bank), IQ0 (8 entries), recovery, replay, checkpoint, registers, retire,
  issue stage, wakeup, dispatch, map table, free lists, busy tables, rename,
  IQ1, MQ and FQ were not started. With flat budgets the flow passed on
  `ysmt_wakeup` and `ysmt_rob_commit`, and `ysmt_checkpoint` stopped in the
  hold repair at the write data of its snapshot macros (48 ps left, RSZ-0060).
  See doc/synthesis.rst, Layout.
- Timing at 320 MHz is met by the whole engine before placement only
  (`make synth-engine`, run E in doc/synthesis.rst): ideal clock, no wires,
  the slow corner only, hold not checked. Its worst path, 97 ps, runs from the
  `MODE` register through the partition unit to the thread choice. Run E was
  made before the `RENAME_AGE` register began to refuse a limit of 2.
- CI misses its time aims: the last full run took about 44 minutes on six
  cores of a shared machine (half an hour is the aim on eight), and a run on
  two cores took about 79 minutes (75 is the aim), both measured with the
  machine busy with other work. The unit tests followed by the mutants are
  the longest chain.
- `make gate-sim` has not run on an engine netlist, only with the checkpoint
  unit's netlist (2,842 cells with its 11 register-file macros) in place of
  its RTL, which passes `mt4_random` from random initial values. A Verilator
  build of the 641,285-cell engine netlist was not tried (estimated at about
  600 MB of C++). The `fakeregfile_64x64` model of the reorder buffer's trace
  RAMs has not run. `make gate-x` passed on the engine netlist, but it
  checks the control outputs only: 1,391 bits of the data and status outputs
  were still unknown 200 idle cycles after reset, and which bits they are has
  not been examined. That netlist (`make synth-engine` with the age guard) was
  made before the `RENAME_AGE` register began to refuse a limit of 2.
- `regs_partition`, the proof that every physical register is in exactly one
  place, is bounded at depth 4, because deeper runs do not finish. It covers
  reset and the first groups in R1 and R2 only, before any entry reaches the
  reorder buffer. The partition under commits, restores and walk-backs is
  checked by its twin `RegisterPartition` in every top-level test, not by a
  proof. `retire_order` is bounded at depth 10. Both leave out the issue
  queues, wakeups, load status, replay and share writes (doc/verification.rst,
  Formal checks).
- `age_guard_mispredict_hog` fails its cover point `aged_chosen` under the
  reset age limit of 16: its three mispredicting threads are often all in
  recovery at once, so the waiting thread is renamed as the only eligible one
  before 16 passes (longest run 10). `age_guard_mispredict_hog_a4` reaches the
  point with a limit of 4. No top-level test writes `RENAME_AGE` in mid-traffic
  or switches the mode while a thread is aged (design review case 23).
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
- Interrupts have no Spike reference, and the testbench cannot run in Icarus
  because its models use queues of structs.
