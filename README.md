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
- APB registers (identity, mode, replay threshold and decay, shares,
  per-thread control, state and counters) and the C header `sw/ysmt_regs.h`.

## Build and test

| Command | What it does | Runs in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the two-thread build with eight spare registers | yes |
| `make elab` | Yosys reads the whole design through slang and checks for latches, combinational loops, undriven and multiply driven nets | yes |
| `make test` | Unit testbenches (free list, rename cluster, reorder buffer, issue queue, APB registers) and the top-level tests against the Spike commit logs | yes |
| `make mutants` | Deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its test in a copy of the tree | yes |
| `make model` | Murphi models of the load replay protocol and pipeline with rumur | no |
| `make synth` | Synthesis and timing of single units and of the whole engine (`make synth-engine`) on ASAP7, pre-placement estimates | no |
| `PNR_UNIT=<unit> make pnr` | Layout of one unit with the OpenROAD flow on ASAP7, at the slow and fast corners, with input and output budgets from the engine run (`make unit-budgets`) | no |

`make pnr` lays out units under 40,000 cells of the engine run at full size.
The larger ones are laid out with fewer entries and the same ports: the reorder
buffer with 2 rows per bank (8 entries of 256) and IQ0 with 8 of its 24
entries (doc/synthesis.rst, Layout).

The test command is `make lint elab test` followed by `make mutants`.
`.ci/run` installs its packages and then runs these targets side by side, with
`make test` as its two parts: `make test-top` beside `make lint`, `make elab`,
`make test-unit` and `make mutants`. The top-level tests are the longest
chain, so the other targets run at a lower priority on the cores it leaves
idle, and the mutants start once the unit tests have passed. The machine must provide Verilator 5.052, Yosys
with slang, slang and Python 3.8 to 3.12 with venv. `.ci/run` installs the
RISC-V cross tools, the device-tree compiler and ccache from Debian and the
ISA reference.

Every script builds and runs with as many jobs as `nproc` gives, or
`YSMT_JOBS`. When ccache is installed, the Verilator builds compile through it
with the cache in `build/ccache`, which the mutant copies share. The unit
testbenches are compiled without optimization (`YSMT_UNIT_OPT`, `-O0` by
default). On the reorder buffer test this builds the largest file four times
faster than `-Os`, while its runs take three times longer.

The last full run of `.ci/run` from a clean clone, with an empty HOME, ran on
eight cores while two engine syntheses used two more (load about 4). It passed
in 1189 s, about 20 minutes, twice the ten minutes CI aims at.

| CI step | Started after | Time |
|---|---|---|
| Packages and Spike | 0 s | 19 s |
| `make lint` (low priority) | 19 s | 61 s |
| `make elab` (low priority) | 80 s | 227 s |
| `make test-top` | 19 s | 270 s, 101 passed and the 2 known failures |
| `make test-unit` (low priority) | 19 s | 593 s, 5 testbenches passed |
| `make mutants MUTANTS_SET=ci` (low priority) | 612 s | 577 s, 15 rows, all killed |
| Whole run | | 1189 s |

Spike is not packaged for Debian, so the reference commit logs come from the
Spike executable shipped in the PyPI package spike 0.0.5.dev20 (Python bindings
of Spike), which `dv/scripts/install_spike.sh` installs into `build/tb/venv` and
which needs Debian's device-tree-compiler.

The documents are in doc/: the interface (ports, timing and the outcome of
requests that meet), the architecture and its unit chapters, the replay model,
the verification plan and the design review table.

## Measured results

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Rename bandwidth, four threads of independent micro-ops (half ALU, a quarter loads, an eighth stores, an eighth multiplies), loads hitting, 10,000 cycles | at least 3.5 per cycle | 4.000 per cycle | `make test` (`mt_rename_bandwidth`) |
| Fairness, four identical threads, 20,000 cycles | every thread within 5% of the mean | largest deviation 0.37% | `make test` (`mt_fairness_identical`) |
| Progress, oldest ready micro-op of every thread | issued within 32 cycles | met in every test that ran to its end (longest wait 16 cycles, in `mt4_replay_random_s93`) | `make test` (reference model) |
| Progress of the other threads while one thread has every load missing or conflicting | issued within 32 cycles | longest wait 3 cycles in 9,850 samples | `make test` (`replay_storm_progress`) |
| Fairness, one thread whose dependent loads all miss at 300 cycles, against the same thread parked | others keep 85% | 101.0% dynamic, 99.4% static | `make test` (`fairness_missing_dynamic`, `fairness_missing_static`) |
| Replayed issues, four threads of random programs, 20% of loads missing, reset throttle values | below 10% | 0.15% (14 of 9,290 issues) | `make test` (`replay_rate_four_threads`) |
| Wakeup and select loop of IQ0, before placement | 3.125 ns | 1439 ps, slack 1651 ps | `make synth` |
| Worst slack of the synthesized units, before placement | 0 ps or more | 4 ps (``ysmt_rob_commit``) | `make synth` |
| Worst slack of the whole engine, before placement, 639,755 cells | 0 ps or more | 22 ps (`fe_group_i` to the thread choice), 283 ps register to register, no failing path | `make synth-engine` |
| Replay protocol model | runs to completion | 90,716 states, 19 s | `make model` |
| Replay pipeline model | runs to completion | 388,965 states, 146 s | `make model` |

`make lint` is clean on both builds and `make elab` reports no problem. The
unit and top-level test counts are printed by `make test`, whose known failures
are listed in `dv/tests/known_failures.list` and below.

## Known issues

- Timing at 320 MHz is met by the whole engine before placement only
  (`make synth-engine`, run D in doc/synthesis.rst): ideal clock, no wires,
  the slow corner only, hold not checked. Its worst path, 22 ps, starts at the
  front-end group input under the assumed 625 ps input budget. No unit has
  been laid out with budgets from an engine run yet (`make pnr`,
  doc/synthesis.rst, Layout).
- CI takes about 20 minutes (README table above), twice the ten minutes it aims
  at. The unit testbenches, built without optimization, and the mutants after
  them are the longest chain.
- The coverage and formal targets do not exist yet.
- Mutants: the table `dv/mutants/mutants.tsv` holds 40 rows (26 of the first
  draw, four of the second, and ten of a third draw for the partition, replay,
  map table, busy table, checkpoint, wakeup and issue stage units). `make
  mutants` runs every row against the test in its row, one configuration or
  run of its unit test. In the last round of runs 38 rows were killed, m30
  survived and is proved equivalent by eqy, and m35 survived. m35 (the
  partition's tail room ignores the group in R2) was then killed by the
  reorder buffer tail test added to the rename cluster test, so no row is
  waived. m41 (a busy-table entry cancelled by any poison bit) is
  killed by the load status test added to the rename cluster test, whose load
  status was tied to zero before. The engine, RAM, rename cluster and schedule
  cluster files have no row. See `doc/verification.rst`.
- Static mode does not partition select bandwidth. Threads that share a port
  take turns at its select, so a thread's micro-ops can wait longer in its own
  queue quarter while other threads are busy. No test measures this.
- The corner case of two threads flushing in one cycle while a third takes the
  last free register is reached by `share_double_flush_refetch` and
  `share_double_flush_refetch_gaps` (in 4 and 5 cycles of their runs,
  `make test`). Only one mispredict is resolved and only one head event is
  decided per cycle, so two flushes in one cycle need a mispredict and a full
  flush together. These tests pair a thread of refetched loads with a thread
  of mispredicted forward branches, under integer caps that add up to the
  pool. The older tests
  `share_double_flush_last_reg` and `share_double_flush_last_reg_s24`, whose
  only full flushes are 75 environment calls, still fail their cover point and
  stay in `dv/tests/known_failures.list`.
- A thread whose group an allowance cut short waits up to three cycles for the
  rest to fit, which costs a lone thread rename cycles at a cap.
- The share checker counts ROB rows from sequence numbers. It knows them two
  cycles late, because the retire port shows a commit two cycles after it, and
  during a walk-back it counts the killed entries that `rob_count` still holds.
- The replayed counters can be checked only within bounds at the ports,
  because a dropped issue is never presented.
- A thread below its minimums must be renamed within four cycles (interface
  chapter), but in dynamic mode a cycle in which a thread with no more
  micro-ops in flight is renamed is not counted. The specification therefore
  gives no absolute bound in dynamic mode: a thread waits as long as the others
  keep fewer micro-ops in flight than it holds (longest wait 344 cycles, in
  `mt_double_flush_last_reg_s22`, `make test`). The checker cannot see which
  thread was chosen in a cycle in which none is renamed, so it excuses such a cycle when a thread with no more micro-ops in
  flight flushed, mispredicted or had taken its whole group in the cycle
  before. It checks that a missed head load sets the miss throttle but not the
  16-cycle hold after the load completes.
- The reference model checks every count of the status port in every cycle
  of every top-level test with the timing of the interface chapter. Among the
  first 100 top-level tests no thread waits for the walker, so the walker
  delay D was zero in all 201 walk-backs. In `mt4_walker_shared` every
  flush either restored a checkpoint or killed no dispatched entry, so it has
  no walk-back at all. `mt4_traps_walker` was added for this and reaches a
  walker delay of up to 4 cycles in 24 walk-backs, which the reference model
  derives and checks exactly. A walk-back moved by a second flush is checked
  only within bounds, and none ran. One walk-back was ended by the restore of
  a later mispredict (`back_to_back_mispredict_nocp`), which the interface
  chapter now states.
- The timing changes of the commit cluster add three rare cases: a row past a
  truncation is freed one cycle later, the walker pauses a thread's walk-back
  in the cycle a restore of that thread is decided (also when a head event of
  the cycle drops the restore), and a walker pick that a restore cancels loses
  the cycle. Only the reorder-buffer unit test reaches them. No top-level test
  does, so their effect on the status timing (the walker delay D) is checked
  by the reference model's rules but was never exercised.
- The full flush that follows a committed store within two cycles (design
  review case 13) is specified and modelled but not yet hit by a test.
- Interrupts have no Spike reference, and the testbench cannot run in Icarus
  because its models use queues of structs.
