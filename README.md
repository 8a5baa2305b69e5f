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
figure. Engine run I of the current design meets 3.125 ns before placement
at the slow and the fast corner, with minimum delays on every port and the
reset's recovery and removal timed. Nine units are laid out and pass with the
budgets of run I and the current constraints, and the others are not laid out
yet. The run I netlist leaves reset with every control output known in Icarus,
and every unit of it ran at gate level in one of five groups, each group in
place of its RTL in a four-thread test against Spike, but the whole netlist
never ran in one build. No known issue is a data corruption or a hang.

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
- 24 checkpoints (at most eight per thread, six in static mode) with one-read restore, walk-back at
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
  decay, rename age limit, shares, per-thread control, state and counters),
  whose port holds `apb_pready_o` low in reset, and the C header
  `sw/ysmt_regs.h`. The LSU has no software-visible registers, so
  it has no header.

## Build and test

| Command | What it does | Runs in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the two-thread build with eight spare registers, on the LSU (`rtl/lsu/ysmt_lsu.f`), and docutils on every chapter, the LSU's in `doc/lsu` included | yes |
| `make elab` | Yosys reads the whole engine and the LSU through slang and checks each for latches, combinational loops, undriven and multiply driven nets | yes |
| `make test` | Unit testbenches (free list, rename cluster with the exhaustive search of the age guard's rule, reorder buffer, issue queue, APB registers) from `scripts/unit.sh`, the top-level tests against the Spike commit logs, and the LSU tests from `dv/lsu/run.sh` (`make test-lsu`), every test from random initial state on a seed of its own; `dv/tests/known_failures.list` names the tests that fail for a known reason with the failure line each must give | through `make coverage` |
| `make coverage` | The same tests built with line, branch and cover-point coverage (`make coverage-unit`, `make coverage-top`, `make coverage-lsu`), then the report (`make coverage-report`), which checks the engine and the LSU each against its own targets and cover points | yes |
| `make formal` | SymbiYosys proofs and cover runs of `formal/*.sby` on the two-thread build with eight spare registers, and the proof of the age guard's rule on its model; a bounded proof needs a cover run of its depth, and `formal/known_failures.list` names the runs that fail for a known reason with the verdict each must give | yes |
| `make mutants` | Deliberate one-line RTL faults of `dv/mutants/mutants.tsv`: every test that a row names run on the design, then every row run against its test in a copy of the tree, and the eqy proof of the row marked equivalent | yes |
| `make model` | Murphi models of the load replay protocol and pipeline with rumur | no |
| `make synth` | Synthesis and timing of single units (`make synth-<unit>`), of the whole engine (`make synth-engine`) and of the LSU (`make synth-lsu`) on ASAP7, pre-placement estimates at the slow and fast corners with setup, hold, recovery and removal checks and a minimum delay on every port, from `syn/synth.sh`; `SYNTH_RETIME=1` times the netlist of an earlier run again without synthesis | no |
| `PNR_UNIT=<unit> make pnr` | Layout of one unit with the OpenROAD flow on ASAP7, with setup, hold, recovery and removal checked at the slow and fast corners, with input and output budgets from the engine run (`make unit-budgets`, maximums at the slow corner and minimums at the fast corner), or the flat budgets for a unit of the LSU (`ysmt_lsu_<unit>`, none laid out yet); `PNR_RETIME=1` times a finished layout again with the current budgets (its first run had not ended when this was written) | no |
| `make gate-sim`, `make gate-groups`, `make gate-x` | Units of a synthesized netlist in place of their RTL in one four-thread top-level test (`GATE_UNITS` names units by module or instance path), every group of `dv/gate/groups.txt` in turn, and the netlist in Icarus from unknown values with idle inputs, every output bit named and checked against its valid (`GATE_SYNTH` names the synthesis folder) | no |

`make pnr` lays out units under 40,000 cells of the engine run at full size.
The larger ones are laid out at a reduced size set in `syn/pnr/config.mk`: the
reorder buffer with 2 rows per bank (8 entries of 256), IQ0 with 8 of its 24
entries, MQ with 16 of 32, both free lists with 128 registers and the map
table with the maps of two threads held (doc/synthesis.rst, Layout). IQ0, MQ
and the map table keep every port width. The index, sequence and count ports
of the reduced reorder buffer and `free_o` of the reduced free lists are
narrower than in the engine, and the reduced free lists (about 38,700 cells)
are over the aim of 25,000 cells. The budgets of engine run I are kept in
`syn/budgets`, with `rst_ni` timed like every other input.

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

`.ci/run` on two cores was measured once, on main before the changes of the
next paragraph, from a clean clone with an empty HOME, pinned to two cores
(`taskset -c 0,1`, so `nproc` gave 2) while other work, an engine synthesis
among it, used the other six cores. It did not pass. `make formal` failed,
because two proofs that pass on eight cores (`age_guard_rule:prove` and
`free_list_fp`) were stopped by the wall-clock limit of 1,200 s, starved by
the test builds at a higher priority. The run was stopped after 122 minutes,
in `make mutants` at row m47 of 56:

| Target | Time, two cores | Result |
|---|---|---|
| `make lint` | 380 s | clean |
| `make elab` | 1,156 s | no problem |
| `make formal` | 4,504 s | failed, two time-outs |
| `make coverage-top` | 2,569 s | every test passed but the listed known failures |
| `make coverage-lsu` | 935 s | 44 of 44 passed |
| `make coverage-unit` | 3,572 s | 20 of 20 parts passed |
| `make mutants` | stopped after about 3,600 s | every row that had ended (m01 to m45) killed, m30 proved equivalent |
| Whole run | stopped after about 7,300 s | over the CI limit of 120 minutes |

Since then a formal run is limited by the CPU time of its processes (1,200 s)
instead of its wall-clock time, the LSU testbench is compiled at `-O1` in
small files (its build took most of the 935 s of `make coverage-lsu` and again
of the LSU design run of `make mutants`), and `.ci/run` prints the CPU seconds
of every target. The run on two cores has not been measured again. An
eight-core run on the tree before this README's changes used 16,707 CPU
seconds, 10,677 of them in `make mutants`, and the run below 6,225. The two
runs were made on machines of the same kind but not on the same day, and the
cause of the difference, most of it in `make mutants`, has not been looked
into.

The last `.ci/run` from a clean clone with an empty HOME ran on the eight
cores of an otherwise idle machine, on the code of this README (only the
README and the documents changed after it). It passed in 903 s. The CPU
seconds are those of each target's processes, which `.ci/run` prints, and
their sum over the targets, 6,225 s, divided by two, is a lower bound of the
run on two cores (52 minutes), which was not measured on this tree:

| Target | Time, eight cores | CPU seconds | Result |
|---|---|---|---|
| `make lint` | 19 s | 24 | clean |
| `make elab` | 75 s | 33 | no problem |
| `make formal` | 267 s | 669 | 19 runs pass, `regs_partition:prove` a listed known failure with its verdict `NOCOVER` |
| `make coverage-top` | 241 s | 753 | 128 passed, the 5 listed known failures failed with their listed verdicts |
| `make coverage-lsu` | 57 s | 260 | 53 of 53 passed |
| `make coverage-unit` | 247 s | 663 | 20 of 20 parts passed |
| `make mutants` | 644 s | 3,820 | 56 rows: 55 killed, m30 equivalent and proved |
| `make coverage-report` | 3 s | 3 | both blocks meet their targets |
| Whole run | 903 s | | passed |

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
| Cover points of the verification chapter's test plan, each by its named test | every point reached | 34 of 35 reached by their named tests; `share_static_aged` is reached only by `age_guard_static_switch_shares`, and its named test `age_guard_static_switch` is a listed known failure; the point `static_drained_switch` came after that run and is reached by its test in a plain run | `make coverage` |
| Formal proofs and cover runs on the two-thread build with eight spare registers | every run passes, every bounded proof reaches its events within its depth | 13 of 14 runs pass: free list (2, k-induction), schedule cone, issue queue conservation and progress, share caps and minimums (5, k-induction), retire order (bounded, depth 10, with its cover run reaching two retire groups of each thread in step 9), the age guard's rule (k-induction, with its cover run), the register partition's cover runs on the narrowed front end (a commit release, a restore and a kill in step 5, a walk-back step in step 8); the register partition proof stops at depth 5 and is a listed known failure (`NOCOVER`); the age guard, register partition and retire order runs were last run with `bash scripts/formal.sh` naming them, the others in the last whole `make formal` | `make formal` |
| Mutants, one-line RTL faults of `dv/mutants/mutants.tsv` | every row killed or proved equivalent, at most two waived | 56 rows. Engine, 40 rows: 39 killed, 1 (m30) survives its test and is proved equivalent by eqy (`scripts/mutants_prove.sh m30`, which `make mutants` runs), none waived. LSU, 16 rows (m45 to m60): 16 killed, none waived | `make mutants` (the LSU rows with `bash scripts/mutants.sh m45 ... m60`) |
| Outputs of the engine netlist (run I, 642,983 cells) from unknown values in Icarus, idle inputs | control outputs known within the cycle after reset ends, every data bit qualified by a known valid, every status bit and register read known | control outputs known from the first cycle of reset; 1,391 data bits unknown after 200 cycles, each qualified by its element's valid (known low); all 59 register reads known | `make gate-x` |
| Engine netlist (run I, 642,983 cells) in a four-thread top-level test against Spike, Verilator | passes | every unit instance, in one of five groups of 79,123 to 166,729 cells in place of its RTL, passes `mt4_random` (2,065 cycles and 2,914 retire slots, as the RTL); the largest build took 8,793 MiB; the four cells of `u_rename_dispatch` itself belong to no unit (run H); the whole netlist was not built in one test | `make gate-groups` (dv/gate/groups.txt) |
| Wakeup and select loop of IQ0, before placement | 3.125 ns | 1439 ps, slack 1651 ps | `make synth` |
| Worst slack of the synthesized units, before placement | 0 ps or more | 115 ps (`ysmt_rob_commit`, 1,925 cells, its last run); `ysmt_dispatch` 856 ps on the current design; the other units were last run on an earlier design | `make synth-ysmt_rob_commit`, `make synth-ysmt_dispatch` |
| Worst slack of the whole engine before placement, 642,983 cells (run I, the current design), slow (SS) and fast (FF) corners, minimum delays on every port | 0 ps or more for setup, hold, recovery and removal | setup 3 ps at SS (`fe_group_i` through the thread choice to its rotating pointer `rotate_q`), 216 ps register to register; hold 13 ps at SS and 3 ps at FF; recovery 2,512 ps at SS and 2,507 ps at FF; removal 6 ps at FF (removal at SS, -11 ps, is not judged before placement, doc/synthesis.rst); no failing endpoint | `make synth-engine` (run I, timed by `SYNTH_RETIME=1 make synth-engine`) |
| Worst slack of the whole engine before placement, 641,259 cells (run H, before the thread-control, APB and static checkpoint changes), slow corner only | 0 ps or more | 97 ps (`fe_group_i` through the thread choice to its thread register `sel_thread_q`), 226 ps register to register (`MODE` register to the same register), no failing endpoint | `make synth-engine` (run H) |
| Worst slack of the whole engine before placement, 642,358 cells (run G, before the thread choice took the admitted length only as a select) | 0 ps or more | -16 ps on one input path (`fe_group_i` through the thread choice and the partition's allowances to the rotating pointer), 163 ps register to register | `make synth-engine` (run G) |
| Layouts of `ysmt_partition` (18,909 cells), `ysmt_recovery` (12,713), `ysmt_regs` (8,304), `ysmt_retire` (5,441), `ysmt_replay` (5,141), `ysmt_checkpoint` (4,366, 11 macros), `ysmt_issue_stage` (3,880), `ysmt_rob_commit` (2,985) and `ysmt_wakeup` (1,736) at full size with budgets from engine run I (maximums at SS, minimums at FF) and the reset timed | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | all nine pass: worst setup 10 ps WC (partition, `r1_queue_i` to `queue_room_o`), worst hold 8 ps BC (recovery), worst recovery 1,660 ps WC (recovery), worst removal 17 ps WC (registers), 0 DRC, 5 to 23 minutes each | `PNR_UNIT=<unit> make pnr` |
| Flow check of the layout with flat 625 ps budgets, `ysmt_wakeup` (1,736 cells) and `ysmt_rob_commit` | routed, no DRC, no negative slack at WC and BC | both pass; worst setup 88 ps (WC, `ysmt_rob_commit`), worst hold 8 ps (BC, `ysmt_wakeup`) | `make pnr` with `PNR_BUDGET_SDC` |
| Replay protocol model | runs to completion | 90,716 states, 19 s | `make model` |
| Replay pipeline model | runs to completion | 388,965 states, 146 s | `make model` |

`make lint` is clean on both builds and `make elab` reports no problem. The
unit and top-level test counts are printed by `make test`, whose known failures
are listed in `dv/tests/known_failures.list` and below.

## Known issues

- The design is laid out in part only. Nine units pass `make pnr` with
  budgets from engine run I and the current constraints: the partition,
  recovery, checkpoint, register, retire, replay and wakeup units, the issue
  stage and `ysmt_rob_commit`. The partition unit keeps only 10 ps of setup
  slack at WC, on its part of the input path through the thread choice.
  `ysmt_dispatch` was
  stopped in its first iteration of detailed routing with run H budgets
  (1,189 violations at 70 %) to leave the machine to a CI run. The reorder
  buffer, IQ0, IQ1, MQ, FQ, rename, the map table, both free lists and both
  busy tables are not laid out yet. The reduced reorder buffer and free lists
  have narrower ports than in the engine, and the reduced free lists are over
  the aim of 25,000 cells. See doc/synthesis.rst, Layout.
- Engine run I (`make synth-engine`, doc/synthesis.rst) meets 3.125 ns before
  placement with only 3 ps of setup slack at SS, on the input path from
  `fe_group_i` through the thread choice to its rotating pointer. Run H had
  97 ps on the same kind of path, and no unit on it changed since, so the
  figure moves by tens of picoseconds with the mapping alone. Every engine
  figure is before placement: ideal clock, no wires. Removal at SS (-11 ps at
  the `SETN` pin of a flop that resets to one) is reported but not judged
  before placement, because no reset tree exists yet.
- The minimum delays are the fast-corner figures of the neighbouring flops
  and are used at both corners, so the output hold checks at the slow corner,
  where a flop holds for up to 74 ps, are not the worst case (doc/synthesis.rst,
  Constraints).
- `make gate-sim` has not run on the whole engine netlist in one build, which
  needs more memory than the machine's 24 GB. Every unit of run I ran at gate
  level in one of five groups (`dv/gate/groups.txt`, at most 8,793 MiB each)
  in `mt4_random` only, on one seed, with no load misses, so the replay unit
  replayed nothing, and with no share, mode or `RENAME_AGE` writes. Units met
  other gate-level units only inside their own group. The checkers inside a
  gate-level unit and the cover points and checkers bound into the engine are
  left out, and with the partition unit at gate level the share model counts
  every pool as covered.
- `make gate-x` checks idle inputs only. An unknown value that reaches an
  output later, under traffic, is not looked for.
- `regs_partition`, the proof that every physical register is in exactly one
  place, is bounded at depth 5 on a two-row reorder buffer, with a front end
  narrowed to x0 to x3 and f0 to f3 and no sources. That depth holds the first
  group in the reorder buffer but ends before the first commit release,
  restore and kill, so `make formal` reports `regs_partition:prove` as
  `NOCOVER`, and it is listed in `formal/known_failures.list`. Its cover runs
  reach a commit release, a restore and a kill in step 5 and a walk-back step
  in step 8, but step 5 of a deeper bounded run stayed undecided after 11
  minutes with yices, for both classes and for the integer class alone, and a
  k-induction run without helper invariants did not finish (verification
  chapter, Rename and commit clusters). The partition under commits,
  restores, walk-backs and kills is checked by its twin `RegisterPartition` in
  every top-level test, not by a proof.
  `retire_order` is bounded at depth 10.
- A write of `MODE` that turns static mode on in mid-traffic frees nothing:
  until the threads holding more than a quarter of a pool have freed it,
  another thread can be refused part of its static minimum of that pool. The
  interface chapter gives the rule, under which the minimums hold while every
  pool covers them, and the property `MinimumAllowed` and the share block
  check them whenever that is the case. `age_guard_static_switch_drained`
  turns static mode on with every thread parked and drained and checks the
  minimums from the first choice.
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
- `.ci/run` has not been measured on two cores since main was stopped there
  after 122 minutes with a formal failure. The CPU seconds of the last
  eight-core run give a lower bound of 52 minutes on two cores (Build and
  test), most of it in `make mutants`.
- `make coverage-unit` builds its four large testbenches (rename in both
  configurations, issue queue and schedule) with one job each beside the small
  ones, so on eight cores it used 1,228 CPU seconds in 1,114 s, and its end is
  set by those builds.
- Most engine mutant rows no longer sit on the line number of the table after
  later changes of their units, and the runner finds each by its text, which
  is unique in its file.
- The schedule testbench calls its tasks from many places, so its model is
  45 MB of C++, and a mutant that changes the model's class header (m37, m42,
  m44) compiles it all again, which made those rows the longest (about 190 s
  under load).
- The scripts are 3,078 lines (`wc -l` of `scripts/`, `dv/scripts/`, `dv/lsu/run.sh`,
  `dv/gate/*.sh`, `syn/*.sh`, `.ci/run` and `model/run.sh`), against an aim of
  under 2,500. The two-corner timing, the reset checks of the layouts, the
  verdict matching of the known failures and the random initial state added
  193 lines to the 2,885 before them.
- A mutant row whose test is a listed known failure would count as killed when
  the test fails with its listed verdict. No row names such a test today.
- The thread-control tests read the walk steps from `walk_o` of the recovery
  unit through the hierarchy, because the walk-back is not seen at the top
  ports, so they do not run on a gate-level recovery unit. They take the kill's
  flush in the fifth cycle after the access phase also for a thread that is
  already stopped, and they do not check when `RedirectResume` comes relative
  to the end of the kill's walk-back.
- The reference model checks a mispredict's restore or walk-back only when it
  can tell whether the branch holds a checkpoint and its killed entries leave
  on their own, so mispredicts whose entries leave with a later flush, with no
  younger entry dispatched, or whose branch it cannot classify, are not
  checked. The rename cluster test takes the checkpoint decision from the
  design and does not check the per-thread limit.
- The late branch completions of the execution model (`+late_branch_mask`) take
  the ALU/BR completion port ahead of the ordinary completion of that cycle,
  which then comes a cycle later, and their queue has no bound. Only
  `static_checkpoint_isolation` uses them.
- The bound on the replayed issues of a thread under misses and the commit
  bounds of the passed-over rule in the interface chapter were worked out from
  the RTL and are not checked by a test at the ports.
- The formal runs use a reorder buffer of two rows, so they cannot reach a
  full window. The walk-back of all 256 entries is checked by
  `full_window_interrupt` and `full_window_kill` only.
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
- The drain's round-robin order is checked only in `drain_round_robin`
  (`+check_round_robin=1`), and the check allows one write more than
  round-robin order does.
- Interrupts have no Spike reference, and the testbench cannot run in Icarus
  because its models use queues of structs.

## Load-store unit

The load-store unit (`ysmt_lsu`) is a second block, usable alone, that
executes the loads, stores and fences of the same four-thread RV64 core out of
order and keeps each thread's accesses within the RVWMO memory model. Its RTL
is in `rtl/lsu` with its own package and file list (`rtl/lsu/ysmt_lsu.f`), its
testbench in `dv/lsu`, its models in `model/lsu` and its chapters in `doc/lsu`:
the interface (ports, timing, requests that meet, reset, errors), the
architecture, memory ordering, the ordering models and verification. Its plan
was reviewed (doc/design_review.rst, Load-store unit). It is not part of
release 1.0 of the engine, and it is not laid out yet.

```
 core: dispatch, commit, flush                        data cache
   |                                                      ^   |
   v                                                      |   | fill, invalidate
 [allocate] -> load queues (4 x 16)  <-- snoop ---------+ |   v
               store queues (4 x 16)                     | |
   load port --> A: address --> M: cache read, store search --> W: data, status, completion
   store port -> A: address --> M: load-queue search --> W: store completion (refetch)
                 committed stores --> drain: cache write --> performed, release
```

### Features on main

- Per-thread load and store queues of 16 entries each, allocated at the core's
  indices, with credits returned to the core in program order, so the block
  never refuses a dispatch. A flush frees a thread's killed entries in one
  cycle and keeps its committed stores.
- One load and one store accepted per cycle, with the status and a hit's data
  two cycles after the load is presented (A+2), store-to-load forwarding
  included.
- Forwarding from the youngest older unperformed store of the thread that
  covers every byte of the load. Stores of other threads are never forwarded.
- Ordering checks for RVWMO: a store that finds a younger load of its thread
  that read a stale value, and a load that finds a younger load of its thread
  on a line that another thread or the cache has changed, complete with
  refetch. Fences are taken as `fence rw,rw`.
- Careful mode after a refetch, so that a refetched thread always completes
  its program.
- Parked loads for misses, busy cache, partial overlaps, fences and careful
  mode, executed again in free load cycles, with a slot request that takes at
  most one load cycle in eight.
- A drain of committed stores, one write per cycle across threads in
  round-robin order, merging the contiguous run of a thread's committed
  stores to one 8-byte word into one write.
- Precise exceptions for misaligned addresses and addresses outside the
  memory range, load access faults on read errors, and a per-thread error
  output for write errors after commit.
- No software-visible registers, so the block has no register header.

### Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Loads and stores accepted per cycle, all hits | 1 each | 1.000 each | `make test-lsu` (`target_load_store_rate`) |
| Writes drained per cycle, sequential 8-byte stores | 1 | 1.000 | `make test-lsu` (`l8_drain_sequential`) |
| Stores drained per cycle, byte stores into one word | 1 | 1.000 (0.5 writes per cycle) | `make test-lsu` (`l8_drain_subword`) |
| Status and hit or forwarded data | A+2 | A+2 for every load of every test | `make test-lsu` (reference model) |
| Load-port slots taken by parked loads | at most 1 in 8 | 1 in 17 | `make test-lsu` (`l7_isolation_parked_loads`) |
| Conflict answers caused for another thread | none | none | `make test-lsu` (`l7_isolation_parked_loads`) |
| Oldest ready parked load executed again | within 40 cycles | 31 cycles after a fill at the ports (`target_progress`); 34 cycles at most over every test and park reason (`ParkedLoadProgress`) | `make test-lsu` |
| A thread refetched again and again | completes its program | 600 micro-ops with 71 refetches | `make test-lsu` (`target_refetch_progress`) |
| Litmus tests (MP, SB, LB, CoRR, CoWR, CoWW, 2+2W, with and without fences, 300 iterations each) | no outcome that RVWMO forbids | none; the relaxed outcomes occur without fences | `make test-lsu` |
| Tests of `dv/lsu/tests.list` | all pass | 53 of 53, the eight directed tests of the models' counterexamples (`lsu_order_*`) among them | `make test-lsu` |
| Line and branch coverage of `rtl/lsu` | 90% each | 99.8% of lines (813 of 815), 99.6% of branches (275 of 276), every unit over 97%; 53 of 53 cover points of `dv/lsu/cover_points.txt` reached by their named tests | `make coverage` |
| Formal proofs of allocation and release, the drain and the slot request (k-induction, reduced sizes, each with a cover run) | pass | 6 of 6 runs pass | `make formal` |
| Ordering models | pass within five minutes each | protocol model 3,892,200 states in 215 s, pipeline model 458,368 states in 32 s | `make model` |
| Timing before placement, 3.125 ns, ASAP7 slow (SS) and fast (FF) corners, minimum delays on every port, 175,775 cells | 0 ps or more for setup, hold, recovery and removal | setup 90 ps at SS (`dc_read_i` to the completions), 327 ps register to register; hold 13 ps at SS and 3 ps at FF; recovery 2,203 ps at SS; removal 15 ps at FF (4 ps at SS, not judged before placement) | `make synth-lsu` (run 4) |
| Mutants of the LSU rows of `dv/mutants/mutants.tsv` | every row killed or proved equivalent | 16 rows (m45 to m60, 8 in control logic) across the six LSU units: 16 killed, none waived; m48, m49 and m58 survived their tests of the draw and are killed by other tests, m55 by the new test `drain_round_robin` | `make mutants` |

### Known issues

- The LSU is not laid out (`make pnr` can lay out its units with flat
  budgets, but no run was made), and its netlist has not been simulated at
  gate level or from unknown values.
- Its timing margins before placement are thin and carry no wire delay: 90 ps
  from `dc_read_i` to the completions and 105 ps from `dc_write_i` into the
  store-queue entries. The pick of a parked load with the read of its entry
  in A, and the drain's choice with the snoop compare of 64 loads, are one
  cycle each, as the interface chapter asks.
- The budgets of `make synth-lsu` (syn/lsu/constraints.sdc) are assumed, not
  taken from a core that uses the block.
- The ordering models are cut to run within five minutes (doc/lsu/models.rst):
  the protocol model runs one or two accesses per thread, one external write
  and whole-word accesses, without busy, conflict, error, eviction or
  mispredicts, and the pipeline model runs one thread of up to three
  micro-ops on one word. The fence passing and back-to-back writes to
  different words of the RTL are later or wider than the models' and are not
  model-checked in that form. The directed tests of the models chapter
  (`lsu_order_*`) place each counterexample at its cycle once, on one seed
  and fixed addresses. The faults the models found were not planted into a
  copy of the RTL to show that these tests catch them.
- The assertion `ParkedLoadProgress` checks in every LSU test that the
  oldest ready parked load of a thread enters A within 40 cycles of becoming
  that load (34 cycles at most in the list). A load that becomes ready behind
  an older ready load of its thread waits for that load's turn as well, so
  counted from its own first ready cycle it can wait longer (356 cycles in
  `target_progress`). This follows from the oldest-first pick and is not
  bounded. An earlier testbench alarm of this kind (`random_mix`, cycle 238)
  was a load that had entered A twice more and parked again on a conflict and
  a miss, which the ports do not show. The check reads the woken flag of a
  missed, busy or overlapping load from the RTL, and it runs in simulation
  only.
- The formal proofs run at reduced sizes (two threads and two entries per
  queue for allocation, four store-queue entries for the drain) and assume
  the store queue's age and same-word matrices, which only the simulation
  twins check. The queues as a whole, the pipelines, forwarding, the ordering
  checks and the 40-cycle bound are not proved.
- The 40-cycle figure of `target_progress` is measured at the ports for loads
  parked on cache misses only (`ParkedLoadProgress` covers every reason inside
  the block), and the slot request is checked for its spacing, not for the exact
  cycle in which it fires. Parked loads that execute again get no status, so
  only loads on the port have their status checked exactly. The suite runs
  the default memory range only.
- The checks that a load or store is committed only after a completion
  without refetch find the entry by its sequence number, so they rely on the
  span rule, which is checked as well. Of the core's guarantees, the span and
  fence-commit checks were shown to fire on a faulty core in a throwaway
  testbench, and the two commit checks were not.
- The testbench flags no refetch that was not needed. A missing refetch shows
  only through the value and read-coherence checks of committed loads.
- The slot-request check takes the readiness of parked loads from the RTL, so
  it checks the count and not whether a load is ready.
- Joined with the engine, the engine would need four changes that the
  interface chapter states: fences counted in its store index, refetch on its
  REFILL port, the slot request masking its LD select, and load-queue credits
  with release counts instead of one store release per cycle.
