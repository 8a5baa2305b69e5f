Verification
============

The engine is verified at its top level in a SystemVerilog testbench built with
Verilator. The testbench places the engine between behavioral models of its
neighbors, compares every thread's retire stream with the ISA reference log of
its program, and runs a transaction-level reference model beside the engine
that checks every port in every cycle. The model and the tests are written
from the interface specification alone.

Testbench
---------

The top level ``ysmt_tb_top`` contains these blocks.

======================  ==================================================================
Block                   Role
======================  ==================================================================
``ysmt_engine``         The design, connected port by port
``ysmt_tb_frontend``    Fetches and decodes each thread's program from its memory image,
                        predicts statically and mispredicts at a set rate
``ysmt_tb_exec``        Register file, ALU, branch, multiply, divide and FP units, CSRs
``ysmt_tb_lsu``         Loads and stores with programmable hit, miss and conflict rates,
                        store queue releases and the ``tohost`` word
``ysmt_tb_compare``     Compares each retire slot with the reference commit log
``ysmt_tlm``            Transaction-level reference model of the engine
======================  ==================================================================

The top level drives the clock (320 MHz) and the reset, performs an APB read of
``ID`` in the first cycle after each reset when asked to, and runs a watchdog
that fails the test when no micro-op retires for a set number of cycles. When
every active thread has matched its reference log, the front end is stopped so
that the threads drain. The test then reads ``THREAD_RETIRED``,
``THREAD_ISSUED`` and ``THREAD_REPLAYED`` over APB, compares them with
``status_o``, and prints the
summary of the reference model and one final line, ``PASS name`` or
``FAIL name``. A reset in mid-traffic can be applied at a chosen cycle. Every
neighbor model is reset with the engine, so the program starts again from its
start pc and the comparison starts again from the first reference entry. The
front end presents a group in the first cycle after every reset, so every test
also checks that the engine does not take it before the second cycle.

Reference model
---------------

``ysmt_tlm`` samples every port of the engine on each rising clock edge. It
numbers the micro-ops that the engine takes from the front end in the same way
as the specification. The first micro-op of a thread after reset has sequence
number 0, and the next micro-op after a flush takes the boundary of that flush.
From the group contents, the model keeps each thread's newest writer of every
architectural register and each thread's committed map, which starts from the
reset map and is updated from the retire port and the register reads of the
cycle before. Physical registers are learned from the issue ports and the
retire reads, and each one is tracked as free, committed to a thread's
architectural register, or the destination of one micro-op in flight. A
register that awaits release is the committed or in-flight register that a
younger micro-op will replace.

Within one cycle the model takes completions first, then the load status, the
retire port, the flushes, the issue ports and last the front-end channel. This
order makes a completion in the flush cycle legal and an issue in the flush
cycle of a killed micro-op illegal, as the specification requires.

.. table:: Checks of the reference model

   ===================  ===========================================================================
   Area                 Checks
   ===================  ===========================================================================
   Front-end channel    Accept count within the group and zero without a group, one thread per
                        cycle, no accept in the first cycle after reset or in a redirect or flush
                        cycle of the thread, at most one branch per group, a serializing micro-op
                        taken alone with nothing uncompleted in flight, nothing younger taken
                        before it commits
   Issue ports          The micro-op is in flight and not killed (also not by a flush in the
                        same cycle), class allowed on the port, instruction, pc and predicted
                        next pc as taken, pc zero off ALU/BR, store index, rob_idx the same on
                        every presentation, a divide only while ``div_idle_i`` of its thread is
                        high, a store presented once, no presentation earlier than R2+2
   Source tags          Each source names the destination of the newest older writer of its
                        architectural register in the thread, or the committed map, or physical
                        register 0 for x0
   Destinations         A new destination is free when first presented, never committed or the
                        destination of another micro-op in flight, the same on every replay,
                        and inside its pool
   Results              At retire, every source was last read no earlier than the cycle in which
                        its producer's result became readable (ALU S+2, FP S+3, multiply S+4,
                        load hit S+5, divide and refill one cycle after the late completion)
   Completions          On the port of the micro-op's class, after a presentation, with the
                        echoed rob_idx and the issued destination on DIV and REFILL, never for a
                        micro-op killed before the completion cycle
   Load status          Exactly three cycles after every load presentation, with its thread and
                        sequence number
   Flushes              Boundary inside the thread's window, a redirect in the same cycle, a
                        mispredict flush exactly one cycle after the mispredicted ALU/BR
                        completion with boundary one past the branch and the resolved target,
                        a full flush with everything older completed, a trap redirect to the
                        trap vector and a refetch redirect to the pc of the refetched micro-op
   Retire port          Slots packed from slot 0 and of one thread, each the oldest micro-op of
                        its thread in order, completed, with the expected destination, register
                        read in C+1, written value, next pc and store flag. A trap slot names a
                        micro-op that raised an exception, with its cause and the trap vector.
                        A refetched micro-op never retires
   Store queue          Stores taken and not released never exceed the specification's store
                        queue size, and the store index rewinds to the first killed store
   Status port          Pool totals within the pool sizes in every cycle. When a thread has been
                        quiet for eight cycles, its reorder buffer count, destination registers
                        in flight, retired and issued counts equal the model's. A drained thread
                        holds no queue entries and no registers. ``rob_count``, ``int_regs``,
                        ``fp_regs``, ``retired`` and ``issued`` of every thread are predicted
                        and compared in every cycle, as described below
   Replay               Only a load whose ``LoadConflict`` was applied is presented again, from
                        S+7, and any other second presentation fails, with its own message when
                        the micro-op lies outside the cones of the loads that missed or
                        conflicted. No micro-op is presented while a load it reads has a miss or
                        conflict applied and no refill. The replayed count of every thread never
                        falls, is at least the conflicts applied six cycles earlier and at most
                        those conflicts plus the bound on dropped issues below
   Replay throttle      While the throttle of a thread is certain from the ports, a dependent of
                        its load is presented no earlier than S+7 and its misses add nothing to
                        the bound on dropped issues
   Reset                No valid output while ``rst_ni`` is low
   Progress             The wait of every micro-op that issues as the oldest unissued micro-op
                        of its thread, from the cycle in which its sources were readable and it
                        became the oldest, must not exceed 32 cycles
   ===================  ===========================================================================

The model also counts three events that the multi-thread tests aim at, and the
summary prints them: a ready load, multiply or FP micro-op killed by a flush
before it issued, a register freed by a flush of one thread and given to another
thread within 16 cycles, and a cycle in which two threads flush while a third
takes a group with the integer pool within four registers of full. It prints
the longest progress wait of each thread.

The model applies a load status in S+5, after the flushes of that cycle, and
ignores the status of a killed load. A micro-op is in the union of cones when
one of its sources is produced by a load whose miss or conflict was applied,
or by a micro-op already in the union. The dependences come from the issue
ports, whose source and destination registers the model matches with the
producers it numbers at rename. Dropped issues are not visible at the ports,
so the model bounds them. A miss or conflict of load L, applied in S+5, can
drop at most the direct consumers of L that were taken by S+3, had not been
presented, and number at most seven. The bound is zero when the thread is
certainly throttled. The model knows the throttle only from below: the level
is at least the applied conflicts less every decay that the issued count
allows. ``REPLAY_THRESHOLD`` and ``REPLAY_DECAY`` are taken from
``+replay_threshold`` and ``+replay_decay``, which the testbench also writes
over APB right after the first reset. When neither plusarg is given, the model
uses the reset values.

The summary gives per thread the misses, conflicts and ignored statuses, the
replayed count of the status port and its bound on dropped issues, and the
cycles in which the model was certain of the throttle. It also counts every
load of a certainly throttled thread that was followed two cycles later by a
load of another thread, by the status of the throttled load. The progress
wait is also recorded apart for micro-ops that issue within 32 cycles after a
miss or conflict of another thread, and the summary prints its longest value
per thread. A retire slot with ``trap`` set is not counted as a retired
instruction.
The summary at the end of a test gives the counts per thread, the longest
progress wait, the peak occupancy and, for a thread that still holds micro-ops,
the state of its oldest one.

Status timing
~~~~~~~~~~~~~

The model predicts ``rob_count``, the register counts, ``retired`` and
``issued`` of every thread from the ports alone, with the delays of the status
timing table in the interface, and compares them in every cycle of every test.
A difference in ``retired`` or ``issued`` fails the test at once, like every
other error of the model. A difference in ``rob_count``, ``int_regs`` or
``fp_regs`` is printed as ``TLM status count differs`` and fails the test at
its end, but does not stop it, so that the other checks still run to the end
of the test. The final line then reads ``FAIL name (status counts)`` when
nothing else failed.

A group taken in R1 is counted in ``rob_count`` from R1+2, after its dispatch
at the end of R2, and its destinations in ``int_regs`` and ``fp_regs`` from
R1+1. A flush of the thread in R2 squashes the group, so it never enters
``rob_count`` and its destinations leave the register counts from F+1. A
commit in C leaves ``rob_count`` in C but shows on the retire port only in C+2,
so the ``rob_count`` of cycle Y is compared in Y+2, when every commit up to Y
is known. The previous registers of the micro-ops on the retire port left the
register counts in the cycle before (C+1), so the register counts of cycle X
are compared in X+1, when the retire port shows the commits of X-1.
``retired`` must count every retire
slot without ``trap`` from the next cycle, and ``issued`` every issue port
presentation from the next cycle.

K is taken as the entries of the thread from the flush boundary to its last
dispatched micro-op. The ports do not show whether a mispredicted branch holds
a checkpoint, so the model learns the kind of recovery from the cycle in which
the K entries leave ``rob_count``:

* A mispredict flush whose entries leave exactly in F+1 is a restore. Its
  destinations must then leave the register counts exactly in F+2.
* Any other departure is a walk-back, which must come no earlier than
  F+1+ceil(K/4). The walker delay D is derived from the departure cycle L as
  L-F-1-ceil(K/4), so the walk-back stepped in the ceil(K/4) cycles before L.
  The destinations of each step of four, counted from the youngest killed
  entry, must leave the register counts exactly two cycles after the step.
* Every cycle of D must be a step of another thread's walk-back, as derived in
  the same way, or the cycle before a mispredict flush of any thread, because
  a restore decided in it can cancel the walk-back that the walker picked. No
  two threads may be walked back in the same cycle. D is
  therefore checked exactly whenever the other walk-backs are.
* While the entries stay, D is bounded from above by the cycles, counted from
  F, in which another thread had killed entries still in ``rob_count`` or had
  flushed in the two cycles before. The test fails when the entries are still
  counted after F+1+ceil(K/4) plus that bound.
* A mispredict flush of a thread whose earlier killed entries have not left
  may restore a checkpoint and end the walk-back. All killed entries must then
  leave exactly in F+1 of the mispredict, and the register counts must be
  exact again from its F+2.
* Any other second flush of a thread before its killed entries have left moves
  the walk-back. The specification does not give the steps of a moved walk-back,
  so only its bounds are checked: all entries leave in one cycle, no earlier
  than F+1+ceil(K/4) counted from the first flush with the entries of both.
  Any cycle of it can then count towards the walker delay of another thread.

Until the departure is known, the register counts are compared against a
range, because the killed destinations may have left in any number from F+2
on. The model keeps the counts of every cycle and compares them exactly once
the entries have left, from F+1 up to the cycle before, for a restore and for
a walk-back that was not moved.

The summary line ``TLM status timing`` gives the number of ``rob_count`` and
register count comparisons, the register counts compared again after a flush,
the differences, the
flushes whose entries left in F+1, the walk-backs, the moved walk-backs, the
walk-backs ended by a restore and the mean and largest walker delay D.

Running the tests
-----------------

You need Verilator, Python 3, the RISC-V GNU toolchain and the Spike reference
simulator, which ``dv/scripts/install_spike.sh`` installs. Run every top-level
test with::

   make test-top

or a few of them by name with::

   bash dv/scripts/run_top.sh traps random_s4

The script builds the programs and their reference logs into
``build/top/programs``, builds the testbench into ``build/top/obj`` and runs
the tests. A program or testbench newer than all of its sources is not built
again. Each test writes ``build/top/logs/NAME.log`` and the script prints one
line per test in list order, with its run time, and a final line
``N passed, N failed``. Three environment variables change the defaults.

=================  ========================================================
Variable           Meaning
=================  ========================================================
``YSMT_BUILD``     Build folder (``build/top``)
``YSMT_JOBS``      Parallel build jobs and tests (``nproc``, at most 8)
``TEST_TIMEOUT``   Limit of one test in seconds (900)
=================  ========================================================

The script exits non-zero when a test fails or cannot run. A test named in
``dv/tests/known_failures.list`` still runs, but its failure is reported as a
known issue and does not fail the script.

``dv/tests/tests.list`` holds one test per line: the name, the program and the
plusargs. The program is a case of ``dv/tests/cases`` or
``random:SEED[:LENGTH[:KINDS]]``, a program from the random generator with the
given seed, body length and instruction kinds, and it runs on thread 0. A
program named in ``dv/tests/cases/variants.list`` is built from another case
with the defines given there. For example, ``mt_int_stream`` is
``mt_bandwidth`` built with ``LOOP_COUNT=320``. A test
of several threads lists one program per thread, for example
``t0=alu_chain,t1=random:5,t2=muldiv,t3=random:7``. Each program is built for
the memory region of its thread and compared with its own reference log, which
Spike writes for that program run alone.

.. table:: Plusargs of the top level and the reference model

   ========================  =========================================================
   Plusarg                   Meaning
   ========================  =========================================================
   ``+test=NAME``            Name printed in the progress and final lines
   ``+program0=STEM``        Program image ``STEM.hex`` and log ``STEM.commit``
   ``+max_cycles=N``         Fail after N cycles (400000)
   ``+watchdog=N``           Fail after N cycles without retirement (4000)
   ``+reset_at=N``           Reset again in cycle N, in mid-traffic
   ``+reset_cycles=N``       Length of that reset (3)
   ``+apb_after_reset``      Read ``ID`` in the first cycle after each reset
   ``+drain_cycles=N``       Cycles allowed for the final drain (3000)
   ``+progress_every=N``     Progress line every N cycles (20000)
   ``+wake_parked=N``        Wake a thread over APB after N cycles parked
   ``+keep_going``           Run to the end after the first error
   ``+tlm_trace``            Print every micro-op taken, flush and retirement
   ``+tlm_max_printed=N``    Reference model errors printed (20)
   ``+programT=STEM``        Program of thread T, as ``+program0``
   ``+hold_mask=HEX``        Threads whose front end presents nothing at first
   ``+hold_cycles=N``        Cycle in which the held threads are released
   ``+control_thread=T``     Thread that the control writes below address (1)
   ``+park_at=N``            Write park in cycle N, then expect the thread parked and
                             its reorder buffer count zero within 600 cycles
   ``+wake_at=N``            Write wake in cycle N
   ``+kill_at=N``            Write kill in cycle N, end the comparison of the thread
                             and expect it stopped with every status count zero within
                             600 cycles
   ``+start_at=N``           Write the start pc (the region base) and start in cycle
                             N, then expect the first retirement at the start pc
   ``+irq_thread=T``         Thread that receives the interrupt (0)
   ``+irq_at=N``             Raise ``irq_i`` in cycle N and lower it at the
                             interrupt slot
   ``+rename_window=N``      Measure micro-ops renamed per cycle over N cycles from
                             ``+rename_from`` (1000) against ``+rename_target`` (3.5)
   ``+fair_window=N``        Measure each thread's retired count over N cycles from
                             ``+fair_from`` (1000) against ``+fair_tolerance_pct`` (5)
   ``+rate_thread=T``        Measure the rename and retire rate of thread T over
                             ``+rate_window`` cycles from ``+alone_from`` and from
                             ``+shared_from``, and fail when the second is below
                             ``+rate_min_pct`` (50) percent of the first
   ``+replay_threshold=N``   Write ``REPLAY_THRESHOLD`` after the first reset, and
                             give the value to the reference model (24)
   ``+replay_decay=N``       Write ``REPLAY_DECAY`` in the same way (16)
   ``+replay_max_pct=N``     Read ``THREAD_REPLAYED`` and ``THREAD_ISSUED`` of every
                             active thread after the drain and fail unless the
                             replayed issues are below N percent of all issues
   ``+expect_two_apart=N``   Fail when fewer than N loads of a throttled thread were
                             followed two cycles later by another thread's load,
                             counting only the status that ``+two_apart_status``
                             names (``hit``, ``miss`` or ``conflict``) when given
   ``+storm_thread=T``       Fail when thread T had fewer than 100 misses and
                             conflicts applied, or the other threads fewer than 100
                             progress samples while it replayed
   ========================  =========================================================

A measurement window must close before the first thread ends its program,
otherwise the test fails. Every figure is printed on a line that begins with
``MEASURE``.

The neighbor models take ``+seed``, ``+mispredict_pct``, ``+mispredict_pc``,
``+gap_pct``, ``+div_latency``, ``+div_latency_max``, ``+miss_pct``,
``+miss_latency``, ``+conflict_pct`` and ``+conflict_latency``. The LSU model
also takes ``+miss_address`` and ``+conflict_address``, lists of 8-byte words
whose loads always miss, or conflict the first time, which the replay tests use
to place a miss on one load.

Test plan
---------

The tests below run on thread 0 while the other threads stay idle. Assertions
are on and every test ends with the drain check.

.. table:: Top-level tests

   ==================================  =====================================================================
   Test                                What it covers
   ==================================  =====================================================================
   ``alu_chain``                       Dependent ALU chains, back-to-back wakeup
   ``rv64im_classes``                  Every RV64IM class, fences and CSR accesses
   ``load_store``                      Loads and stores of every width, forwarding through memory
   ``muldiv``                          Multiplies and divides, divider idle handshake
   ``fp_moves``                        FP loads, stores, moves and sign injection
   ``data_loops``                      Loops over data, branch prediction at loop ends
   ``traps``                           Environment calls, breakpoints, misaligned accesses, trap return
   ``data_loops_mispredict``           Mispredicts with front-end gaps
   ``load_store_misses``               Load misses, refills and bank conflicts
   ``traps_mispredict``                Traps mixed with mispredicts and misses
   ``head_mispredict_cp``              A branch at the head resolves mispredicted with completed
                                       wrong-path work behind it, with a checkpoint
   ``head_mispredict_nocp``            The same with eight older unresolved branches, so the
                                       branch has no checkpoint and recovery walks back
   ``back_to_back_mispredict_cp``      Mispredicts taken while the next groups sit in R1 and R2,
                                       registers back to their reset count after the drain
   ``back_to_back_mispredict_nocp``    The same on a branch-dense program that exhausts checkpoints
   ``mispredict_long_run``             A long random program with frequent mispredicts, registers
                                       back to their reset count after the drain
   ``mispredict_long_run_s12``         A random program of about 10,000 instructions with frequent
                                       mispredicts and no front-end gaps
   ``last_free_registers``             A long divide chain at the head with many independent writes,
                                       so the thread reaches its register limit
   ``double_write_mispredict_slot2``   A group that writes one register twice with a mispredict in
                                       its third slot
   ``checkpoint_exhaustion``           A branch-dense thread that runs out of checkpoints
   ``store_then_full_flush``           A trap and a refetch right after a store commits, the store
                                       must survive and be read back
   ``div_behind_mul``                  A divide behind a stream of multiplies, within the progress bound
   ``store_stream_credits``            More consecutive stores than the store queue holds
   ``replay_shadow_mispredict``        Load replay shadows that span a mispredict of the same thread
   ``wfi_park_wake``                   WFI parks the thread, the testbench wakes it over APB
   ``reset_mid_traffic``               Reset in mid-traffic, restart from the start pc, APB access
                                       in the first cycle after reset
   ``reset_mid_mispredicts``           Reset in mid-traffic during mispredicts and misses
   ``reset_mid_branches``              A one-cycle reset in mid-traffic during mispredicts and gaps
   ``first_cycle_after_reset``         A group presented in the first cycle after reset
   ``random_s1`` to ``random_s8``      Random programs on fixed seeds with mispredicts, gaps, misses,
                                       conflicts and divide latencies
   ``random_only_addi``,               Random programs restricted to one kind of instruction,
   ``random_only_ld_sd``,              to localize a failure
   ``random_only_div``
   ==================================  =====================================================================

Multi-thread tests
------------------

These tests run two or four threads at once. Every thread's retire stream is
compared with the reference log of its program, and the reference model checks
every thread in every cycle, including the progress bound of 32 cycles. Loads
always hit, because load misses and bank conflicts need the replay unit.

.. table:: Multi-thread tests

   ==================================  =====================================================================
   Test                                What it covers
   ==================================  =====================================================================
   ``mt2_random``, ``mt4_random``,     Two and four random programs with mispredicts and front-end gaps
   ``mt4_random_long``
   ``mt2_directed``,                   Directed cases side by side, alone and mixed with random programs
   ``mt4_directed``,
   ``mt4_directed_random``
   ``mt4_same_program``                One program on four threads, each in its own region
   ``mt4_walker_shared``               Walk-backs of several threads, so a thread waits for the walker
                                       while another's recovery runs (review finding 1)
   ``mt4_traps_walker``                Traps and mispredicts on four threads, whose full flushes walk
                                       back at once, so the walker delay of a thread is not zero
   ``mt4_div_progress``,               Divides of four threads, within the progress bound (review
   ``mt4_muldiv``                      finding 9)
   ``mt_flush_select_s11`` to          Wrong-path loads, multiplies and FP micro-ops that are ready when
   ``mt_flush_select_s13``             their thread flushes, while other threads run at their register
                                       limit and consume new registers at once (review finding 4)
   ``mt_double_flush_last_reg``,       Two threads flushing in one cycle while a third takes the last
   ``mt_double_flush_last_reg_s22``    free register
   ``mt_eligibility_fq``               Thread 0 can admit nothing, because its FP micro-ops find the FP
                                       queue full of other threads' micro-ops waiting on long divides.
                                       Thread 3 runs integer code and keeps at least half of the rename
                                       rate it has alone (review finding 16)
   ``mt_park_wake``                    Thread 1 parked and woken over APB while the others run, every
                                       stream still matching its reference
   ``mt_kill_start``                   Thread 2 killed and started over APB. Its status counts drain to
                                       zero, it runs again from its start pc, and the others still match
   ``mt_irq_one_thread``               An interrupt of thread 2 while the others run
   ``mt_irq_parked``                   An interrupt wakes a thread parked over APB
   ``mt_rename_bandwidth``             Rename bandwidth target, see below
   ``mt_fairness_identical``           Fairness target for identical threads, see below
   ==================================  =====================================================================

The reference logs have no interrupts, so an interrupt ends the comparison of
its thread. The testbench then checks the interrupt slot (``trap`` and ``intr``
set, cause 11, no destination, next pc the trap vector), that the thread
retires from the trap vector next, and that it later retires the interrupted pc
again, which the handler of ``mt_irq`` returns to. A killed thread is not
compared after the kill, and a started thread runs its program again from
memory that its first run has changed, so only the reference model checks it.

The rename bandwidth test runs ``mt_bandwidth`` on four threads with full
front-end groups. Its loop holds independent micro-ops, half ALU, a quarter
loads, an eighth stores and an eighth multiplies, and every load hits. The test
counts micro-ops renamed in cycles 1,000 to 11,000 and fails below 3.5 per
cycle. The fairness test runs ``mt_identical`` on four threads and fails when a
thread's retired count in cycles 1,000 to 21,000 is more than 5% from the mean.

Replay tests
------------

These tests need the replay unit. Every thread's retire stream is compared
with its reference log, and the reference model applies the replay checks
above in every cycle.

.. table:: Replay tests

   ================================  =====================================================================
   Test                              What it covers
   ================================  =====================================================================
   ``mt4_replay_random_s81`` to      Four random programs with misses, conflicts and mispredicts on every
   ``mt4_replay_random_s93``         thread, on four seeds. Seed 89 uses a miss latency of 6 cycles and
                                     bank conflicts of 2 cycles, seed 93 refills in S+5
   ``replay_rate_four_threads``      Replay target, see below
   ``replay_storm_progress``         Thread 1 follows a ring of pointers with long dependent chains while
                                     every one of its loads misses (refill after 6 cycles) or conflicts
                                     (30%). The other threads run random programs, and the progress
                                     bound of 32 cycles is checked for them during the storm
   ``replay_throttle_apb_hit``,      Review finding 6. ``REPLAY_THRESHOLD`` is written to 0 and
   ``replay_throttle_apb_miss``,     ``REPLAY_DECAY`` to 65,535, so the first conflict of thread 1
   ``replay_throttle_apb_conflict``  throttles it for the rest of the test. Thread 1 runs a load with a
                                     dependent at shifting distances, and thread 0 keeps the load port
                                     busy with hitting loads, each with a dependent. Thread 1's later
                                     loads hit, miss (80%) or conflict (every third word), and each
                                     test needs a count of throttled loads with that status followed
                                     two cycles later by a load of thread 0 (10, 10 and 5)
   ================================  =====================================================================

The replay rate test runs four random programs of about 1,000 instructions
with 20% of loads missing, no conflicts, and the reset values of
``REPLAY_THRESHOLD`` and ``REPLAY_DECAY``. After the drain it reads
``THREAD_REPLAYED`` and ``THREAD_ISSUED`` of the four threads and fails unless
the replayed issues are below 10% of all issues.

Shares, static mode and the miss throttle
-----------------------------------------

The block ``ysmt_tb_share`` runs in every test. It keeps its own copy of the
share, mode and replay throttle registers, written from the APB accesses it
observes, and reads the occupancy of every thread from ``status_o``. The ROB
occupancy is counted in rows from sequence numbers. The head is the oldest
micro-op after the commits shown on the retire port, and the tail follows the
groups taken and the flush boundaries. The retire port shows a commit two cycles
late, so the rows are exact for two cycles earlier. They include the killed
entries that ``rob_count`` still holds until the walk-back has passed them.

.. table:: Checks of the share block

   ====================  ===========================================================================
   Area                  Checks
   ====================  ===========================================================================
   Registers             Every read of ``SHARE``, ``MODE``, ``REPLAY_THRESHOLD``,
                         ``REPLAY_DECAY``, ``VERSION`` and ``RENAME_AGE`` returns the modelled
                         value, and a write of ``VERSION`` is answered with an error. Every ``SHARE`` write is
                         answered with ``apb_pslverr_o`` exactly when the share rules refuse it,
                         and a refused write changes nothing. Unmapped share offsets answer with
                         an error
   Caps                  No thread holds more of a resource than its cap in force: the share
                         register, a quarter of the pool in static mode, or its minimum while
                         ``miss_throttled`` is set. After a cap is lowered the thread may keep
                         what it holds, and from six cycles after the write its occupancy may
                         only fall until it is under the new cap
   Minimums              A running thread qualifies in a cycle when it presents a group in that
                         cycle and the one before, its first micro-op fits under its minimums,
                         and it has no flush in the last two cycles, no walk-back, no
                         serializing micro-op in flight, room in its redirect log (four
                         mispredicted branches not retired) and no group cut short by an
                         allowance in the last three cycles. After a cycle in which it took its
                         whole group, the resources of that group must be under its minimums
                         too. Its ROB rows are counted from the head of two cycles earlier, and
                         the other resources with the groups of the last five cycles added. A
                         thread that qualifies in two cycles in a row must be renamed within
                         four cycles, as the interface chapter gives. In dynamic mode a cycle is
                         not counted when a thread with no more micro-ops in flight at the
                         choice was renamed, or when no thread was renamed and such a thread
                         flushed, mispredicted or had taken its whole group in the cycle before.
                         Cycles in which other threads still hold part of its minimum after a
                         wake are counted apart and not checked
   Age guard             A thread that qualifies as for the minimums in two cycles in a row and
                         whose micro-ops in flight at the choice are fewer than its ROB
                         minimum in force is passed over in at most A + 3 cycles in a row (A + 1
                         in the two-thread build), where A is the largest ``RENAME_AGE`` of
                         the last four cycles. The run restarts when it is renamed, stops
                         qualifying, or when a limit of 0 was in force in those cycles
   Miss throttle         A thread whose oldest micro-op is a load with a ``LoadMiss`` status and
                         no completion is miss-throttled six cycles later
   ====================  ===========================================================================

In the last run of the top-level tests (``make test``), no qualifying thread was
passed over in more than three counted cycles in a row, in either mode. The
longest wait of a qualifying thread in dynamic mode, with the cycles that are
not counted, was 344 cycles (``mt_double_flush_last_reg_s22``). The summary of
every test prints both figures per thread.

The block counts these cover points, and a test that names one in
``+share_cover`` fails when it is never reached:

* ``lent_wake``, a parked thread woken by a ``THREAD_CTRL`` write while the
  other threads hold part of its minimum.
* ``double_flush_last_reg``, a cycle in which two threads flush and a third
  takes a group with an integer destination while the integer registers in
  flight, summed from ``status_o``, are within four of the pool.
* ``checkpoint_exhaustion``, a branch renamed while eight older branches of its
  thread are unresolved, with shares other than the reset values or in static
  mode.
* ``aged_chosen``, a thread renamed in dynamic mode after a run of passes
  under its ROB minimum that reached the age limit.
* ``miss_throttle``, cycles in which the missing thread of a fairness test is
  miss-throttled.
* ``cap:T:R`` and ``above:T:R``, thread T at its cap of resource R, and above a
  lowered cap of R.

.. table:: Plusargs of the share block

   ==============================  ===================================================
   Plusarg                         Meaning
   ==============================  ===================================================
   ``+static_mode``                Write ``MODE`` bit 0 after reset
   ``+shares=T.R.MIN.CAP,...``     Write these shares after reset
   ``+shares_late=...``,           Write these shares in cycle N
   ``+shares_at=N``
   ``+share_reg_test=reset``       Read every register after reset, try unmapped
                                   addresses and read-only writes (``refused`` tries
                                   the refused and accepted share writes, ``all`` both)
   ``+share_first_access``         Read ``SHARE(3,5)`` and ``MODE`` from the first cycle
                                   after every reset
   ``+wake_when_lent=N``           From cycle N, wake the parked control thread once
                                   the others hold part of its minimum (at most 4,000
                                   cycles later)
   ``+share_cover=NAME,...``       Cover points that must be reached
   ``+share_starve_bound=N``       Bound of the minimum check (4)
   ``+rename_age=N``               Write ``RENAME_AGE`` with N at the start
   ``+share_trace``                Print every counted cycle of the minimum check and
                                   every cycle in which the ROB head from the retire
                                   port lies more than two groups behind
                                   ``rob_count``
   ``+peak_thread=T``              Compare the peak occupancy of T over
                                   ``+peak_window`` cycles from ``+peak_alone_from`` and
                                   from ``+peak_shared_from``, which must be equal
   ``+serial_thread=T``            Compare the longest wait from completion to retire
                                   of T's serializing micro-ops over ``+serial_window``
                                   cycles from ``+serial_alone_from`` and
                                   ``+serial_shared_from``. The second may exceed the
                                   first by ``+serial_extra`` (3) cycles
   ``+missing_thread=T``           Count the other threads' retired instructions over
                                   ``+missing_window`` cycles from
                                   ``+missing_parked_from`` (T parked) and from
                                   ``+missing_running_from`` (T running). The second
                                   must reach ``+missing_min_pct`` (85) percent of the
                                   first
   ==============================  ===================================================

.. table:: Share and static-mode tests

   ===================================  ==================================================================
   Test                                 What it covers
   ===================================  ==================================================================
   ``share_regs_reset_values``          Every register read after reset with the threads held, unmapped
                                        addresses and writes to read-only registers answered with an
                                        error and changing nothing, ``SHARE`` read in the first cycle
                                        after reset
   ``share_regs_refused``               For every resource, writes with the minimum above the cap, the cap
                                        above the pool and the minimums above the pool refused, the edges
                                        accepted, bits outside the fields ignored, share writes in static
                                        mode
   ``share_limits_applied``             Caps of thread 0 lowered in mid-run while ``share_fill`` holds more,
                                        then reached again under the new values
   ``share_reset_mid_traffic``          Shares written, reset in mid-traffic, ``SHARE`` and ``MODE`` read in
                                        the first cycle after reset at their reset values
   ``share_small_caps_mt4``             Four random programs under small caps and minimums
   ``share_lent_wake``                  Thread 1 parked while three ``share_fill`` threads borrow its
                                        minimums, woken while they are lent out
   ``share_double_flush_last_reg``,     Two threads that hold most of the integer pool behind divides
   ``share_double_flush_last_reg_s24``  (``int_hog``), a thread of environment calls (``trap_loop``) and a
                                        thread of mispredicts. No thread has an integer minimum. The two
                                        flushing threads are capped at four integer registers, so the
                                        registers they free go to the ``int_hog`` threads, whose caps let
                                        them take the last free register. Two flushes in one cycle need a
                                        full flush, because only one mispredict is resolved per cycle.
                                        Both fail their cover point and are known failures
   ``share_double_flush_refetch``,      A thread of loads that pass an older store and are refetched at
   ``share_double_flush_refetch_gaps``  the head (``refetch_stream``), a thread of forward branches, many
                                        of them taken against the static prediction
                                        (``mispredict_stream_long``), a thread that holds 123 integer
                                        registers behind divides of 1,000 cycles (``int_hog_short``) and
                                        a capped integer stream (``mt_bandwidth_short``). The integer caps
                                        (2, 4, 123 and 2) add up to the pool, so every register the stream
                                        takes while the others are at their caps is one of the last four.
                                        Threads 0, 1 and 3 are held for 400 cycles so that thread 2 fills
                                        its cap first. The second test adds front-end gaps and seed 24
   ``share_checkpoint_exhaustion``      A branch-dense thread under small ROB and register shares runs out
                                        of checkpoints
   ``static_peaks_isolation``           Static mode. Thread 0 runs ``share_fill`` alone, then with three
                                        threads that fill their quarters. Its peak occupancy of every
                                        resource must be the same in both windows
   ``static_mt4_random``                Four random programs in static mode
   ``serial_commit_wait_dynamic``,      A thread of CSR accesses alone, then against three streaming
   ``serial_commit_wait_static``        threads (review finding 8). Its longest wait from completion to
                                        retire may grow by six cycles in dynamic mode and by three in
                                        static mode, the bounds of the commit choice
   ``fairness_missing_dynamic``,        Fairness with one missing thread, see below
   ``fairness_missing_static``
   ``age_guard_mispredict_hog``,        Threads 0, 2 and 3 take every branch against the prediction
   ``age_guard_mispredict_hog_a4``      (``mispredict_stream_hog``, ``+mispredict_pct=100``), so they keep
                                        few micro-ops in flight. Thread 1 runs ``int_hog`` behind divides
                                        of 150 cycles and holds more. Both must reach the
                                        ``aged_chosen`` cover point, the first under the age limit of 16
                                        and the second under 4. The first does not reach it yet and is a
                                        known failure
   ===================================  ==================================================================

``share_fill`` runs six phases, each behind a long divide, that fill in turn the
FP queue, the memory queue, the integer queues, the integer registers, the FP
registers and the reorder buffer.

The fairness tests with one missing thread run ``miss_chase`` on thread 0, a
chain of dependent loads that all miss with a refill latency of 300 cycles, and
``mt_identical`` on the other three. Thread 0 is parked from cycle 20 and woken
in cycle 10,000. The other threads' retired instructions in cycles 11,000 to
19,000 must reach 85% of those in cycles 1,000 to 9,000. The test prints the
figure on a ``MEASURE`` line and also requires that thread 0 retires and misses
in the second window and is miss-throttled at least once.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults of the RTL,
each with the test that must catch it. You run every row with::

   make mutants

and the rows of the CI set with ``make mutants MUTANTS_SET=ci``, which
``.ci/run`` starts once the unit tests have passed. ``scripts/mutants.sh`` copies ``rtl``,
``dv`` and ``scripts`` into ``build/mutants/ID`` for each row, replaces the
line there and runs the row's test in the copy, so the product files are never
changed. ``MUTANTS_JOBS`` sets the mutants run at a time (one per core, each
building with two jobs) and
``MUTANTS_TIMEOUT`` the wall-clock limit of one test in seconds (1800). Named
rows can be run alone, for example ``bash scripts/mutants.sh m05 m10``.

Drawing the table
~~~~~~~~~~~~~~~~~

``scripts/mutants_draw.sh`` drew the first 30 rows once, and the table was
committed before any mutant was run. ``scripts/mutants_candidates.pl`` lists
the lines of ``rtl/*.sv`` that can carry a fault, leaving out the package, port lists,
declarations, loop headers, reset branches, assertions, instances and
``ifndef SYNTHESIS`` blocks. A line is control logic when it holds an ``if``
or ``case`` condition or a select, or assigns a valid, enable, state, select,
grant, ready, stall, kill, flush or pending signal. Every other line is data.
Half of the rows are control lines and half are data lines, three of each
kind for every operator in the first draw. ``shuf`` draws them from a stream
that is keyed by the draw's name, so the draw can be repeated exactly. The
count of a draw must be even. When half of it is not a multiple of five, the
rows left over go to operators that ``shuf`` picks from the same stream.

=========  ================================================================
Operator   Fault
=========  ================================================================
invert     An ``if`` condition or the select of ``?:`` is inverted, or one
           ``!`` is removed
swap       The first binary operator of the right-hand side is replaced
           (``&&`` and ``||``, ``==`` and ``!=``, ``<`` and ``<=``, ``+``
           and ``-``, ``&`` and ``|``)
offbyone   The first decimal constant of the right-hand side is increased
           by one
drop       The last term of an ``&&``, ``||``, ``&``, ``|`` or ``+`` chain is
           removed
stuck      Bit 0 of a one-line right-hand side is held at zero (a zero
           constant at one), or an ``if`` condition is held false
=========  ================================================================

A later draw needs its own name and only adds rows, on lines that the table
does not hold yet, for example ``bash scripts/mutants_draw.sh 4 second``, which
added m31 to m34. A row leaves the table only when its mutant does not build or
its line is gone.

Columns and verdicts
~~~~~~~~~~~~~~~~~~~~

==========  ==================================================================
Column      Meaning
==========  ==================================================================
id          Row name, ``m01`` upwards in the order of the draws
file        RTL file
line        Line at the draw
kind        ``control`` or ``data``
old, new    The line before and after the fault, without its indent
operator    One of the five operators above
test        ``unit:NAME`` runs ``dv/unit/NAME/run.sh``, ``top:NAME`` runs one
            top-level test
set         ``ci``, or ``after:UNIT`` for a row that joins the CI set in the
            change where the unit's own tests first pass
status      ``drawn``, ``killed``, ``survived``, ``equivalent`` or ``waived``
reason      Why a row is equivalent or waived, or what its test was before
==========  ==================================================================

The runner looks for the old text on its line, or, when the line has moved,
as the only exact match in the file. A row whose text is gone is reported as
``line gone``. The copy must pass a Verilator lint of the whole engine before
the test runs. A test that fails, an assertion and the testbench's own cycle
watchdog count as a kill. A build error and a wall-clock time-out are not a
kill, and the row is reported as not run with its reason. A unit test is
stopped at the first failure it prints, because the rest of the run cannot
change the verdict. The runner prints one line per row and exits non-zero when
a row survives without ``equivalent`` or ``waived`` in its status, or when a
row could not run. At most two rows can be waived, each with its reason.

Results
~~~~~~~

Every row was run with ``bash scripts/mutants.sh`` and its named test. The
table below gives the verdicts, with the line at the draw and the unit file
without its ``ysmt_`` prefix.

.. table:: Mutant verdicts

   =====  =====================  =======  ========  =================  ==========
   Row    Line                   Kind     Operator  Test               Result
   =====  =====================  =======  ========  =================  ==========
   m01    regs:140               control  invert    unit:regs          killed
   m02    regs:137               control  invert    unit:regs          killed
   m03    regs:134               control  invert    unit:regs          killed
   m04    recovery:189           control  swap      unit:rob           killed
   m05    rob_commit:130         control  swap      unit:rob           killed
   m06    dispatch:188           control  swap      unit:rename        killed
   m07    rob:249                control  offbyone  unit:rob           killed
   m08    dispatch:602           control  offbyone  unit:rename        killed
   m09    recovery:235           control  offbyone  unit:rob           killed
   m10    rob_commit:131         control  drop      unit:rob           killed
   m12    rename:265             control  drop      unit:rename        killed
   m13    dispatch:323           control  stuck     unit:rename        killed
   m14    rename:281             control  stuck     unit:rename        killed
   m15    recovery:508           control  stuck     unit:rob           killed
   m16    rob_commit:272         data     invert    unit:rob           killed
   m17    dispatch:461           data     invert    unit:rename        killed
   m18    dispatch:535           data     invert    unit:rename        killed
   m19    free_list:190          data     swap      unit:free_list     killed
   m20    dispatch:119           data     swap      unit:rename        killed
   m23    retire:132             data     offbyone  unit:rob           killed
   m24    issue_queue:412        data     offbyone  unit:issue_queue   killed
   m25    recovery:532           data     drop      unit:rob           killed
   m26    issue_queue:261        data     drop      unit:issue_queue   killed
   m27    recovery:185           data     drop      unit:rob           killed
   m28    dispatch:234           data     stuck     unit:rename        killed
   m30    recovery:284           data     stuck     unit:rob           equivalent
   m31    rob_commit:180         control  invert    unit:rob           killed
   m32    select:58              control  swap      unit:issue_queue   killed
   m33    rob_commit:309         data     offbyone  unit:rob           killed
   m34    dispatch:592           data     stuck     unit:rename        killed
   =====  =====================  =======  ========  =================  ==========

The draw held 30 rows. The replay and share changes later rewrote the lines
of m11, m21, m22 and m29, so those rows left the table as the rules require,
and 26 rows remain. Sixteen of them were killed by the test named at the
draw. Five survived it and are killed by checks that were added for them. The
reorder buffer test now checks for full retire groups (m10), a parked state of
every thread (m15) and a blocked thread while its kill is pending (m25). The
rename cluster test now checks the ALU port order under a skewed port load
(m13) and that nothing is taken behind a serializing micro-op (m17). The APB
register unit test was written for m01 to m03, whose top-level test writes
neither register. Row m30 writes a default that the following lines overwrite
in full, and ``bash scripts/mutants_prove.sh m30`` proves it equivalent with
eqy. Row m08 changes the tie order in the cycle after thread 2 was chosen. It
survived the test of the draw and was waived until the rename cluster test
had a reference of the thread choice, which now kills it. The reorder buffer rows
test that was added for m21 stays in the rename cluster test. The verdicts of
m01 to m30 were first taken before the replay and share changes, on the lines
as drawn.

The second draw added m31 to m34 on the tree with selective replay and
shares, two control rows and two data rows, and the table was committed before
any of them was run. The replay unit is tested by the issue queue cluster test
and the partition unit by the rename cluster test, so their rows would take
those tests. Rows m31 to m33 joined the CI set, because their unit tests are
unit testbenches. Row m34 is a dispatch row and joins the CI set together with
the other dispatch rows. Rows m31 and m32 were killed by the test of the draw.
Row m33 shortens the miss throttle hold from 16 to 8 cycles and survived the
test of the draw, because the reorder buffer test applied no load status. The
test now marks uncompleted head loads as missed at random and checks that
``miss_throttled`` falls exactly 18 cycles after the last cycle with a missed
head, which is the 16-cycle hold plus the cycle that decides it and the output
register. That check kills m33. Row m34 survived the rename cluster test of
the draw in both configurations, because it changes only the count of
micro-ops in flight that orders the threads for dispatch. The reference of the
thread choice in that test kills it, as it does m08.

With replay and shares on the tree the CI set holds 15 rows.
``make mutants MUTANTS_SET=ci MUTANTS_JOBS=2`` took 1,159 s (19 minutes 20
seconds of wall-clock time) on an eight-core machine shared with other jobs.
That run killed 14 rows, and m33 survived it because the run started before
the miss throttle check was added. ``bash scripts/mutants.sh m33`` then killed
it with the new check. Before the replay and share changes the CI set held 13
rows and took 1,472 s.

Every row of ``rtl/ysmt_dispatch.sv`` and ``rtl/ysmt_recovery.sv`` outside the
CI set was then run again with ``bash scripts/mutants.sh`` on the tree with
replay, shares and the reference of the thread choice: m04, m09, m15, m25, m27
and m30 against the reorder buffer test, and m06, m08, m13, m17, m18, m20, m28
and m34 against the rename cluster test. All of them were killed except m30,
which survived as before, and ``bash scripts/mutants_prove.sh m30`` proved all
654 of its eqy partitions equivalent again on this tree. Row m17 is now caught
first by the eligibility check of the reference, row m18 by the ``OneWinner``
assertion of the dispatch unit. After the timing changes of the commit cluster
(architecture chapter, timing table), m04, m07, m09, m15, m25 and m27 were
killed again by ``bash scripts/mutants.sh`` and ``bash scripts/mutants_prove.sh
m30`` proved all 668 partitions of m30 equivalent.
Row m23 was last run on the tree with replay and shares and was not run again.

These rows stay outside the CI set, because a row joins it only when its run
takes under 60 s. On an eight-core machine shared with other builds (load
average above 20), one row took 180 s to 260 s against the reorder buffer test
and 660 s to 810 s against the rename cluster test, most of it in the
Verilator builds of the testbench.

Cover points
------------

These events are to be collected once coverage runs. Most of them can be
counted from the ports by the reference model.

* A mispredict taken while the same thread has a group in R1 and in R2.
* A mispredict on a branch without a checkpoint, with the walker idle and busy.
* A full flush in the cycle after a store commits.
* A completion and a flush of the same micro-op in one cycle.
* A load status for a killed load.
* Commit and mispredict of one thread in one cycle.
* Two mispredicts of one thread in flight, the older resolving second.
* A group cut by each limit: free registers of each class, reorder buffer, each
  issue queue, store queue credits, a second branch and a serializing micro-op.
* The thread's destination registers in flight at its cap, and the pool total at
  the size of the pool.
* A divide selected while a multiply is presented in the same cycle.
* Each redirect kind, and a reset with micro-ops in every pipeline stage.

What is not covered yet
-----------------------

The share block checks caps exactly, but the minimums only as a bound on the
wait of a thread, because the allocation rule counts groups in R1 and R2 and
units freed in the previous cycle that ``status_o`` does not show yet. Its ROB
occupancy is a lower bound, the rows that ``rob_count`` entries need. It checks
the miss throttle only in one direction, so a throttle that stays on too long
or ignores its 16-cycle hold is not caught. The two double-flush share tests do
not reach their cover point yet, and the walker's round-robin order in static
mode is not measured apart. No test measures how long a thread's micro-ops wait
at a select shared with busy threads in static mode. A flush in
the exact cycle in which a load, multiply or FP micro-op is selected cannot be
seen at the ports, because a micro-op killed in S+1 is never presented. The
finding 4 tests create many ready micro-ops of those classes killed by flushes
and count them, and the result check at retire and the comparison with the
reference catch an early wakeup of another thread's register. The
reference model leaves shares to the share block. It checks progress only for the oldest
unissued micro-op of a thread, from the cycle in which its sources are
readable by the port timing. Dropped issues cannot be seen at the ports, so
the model checks the replayed counts against bounds and never exactly, and it
knows the replay throttle only when the applied conflicts prove it. The exact
cycles of the review finding 6 case cannot be forced, so those tests count how
often a throttled load and another thread's load met two cycles apart.

The age guard's bound is checked at the top level only for a thread that
qualifies for the minimum check, because eligibility is not seen at the ports.
A thread under its ROB minimum but above another minimum is not checked, and no
top-level test writes ``RENAME_AGE`` in mid-traffic or uses a limit of 1, 2 or
255. The rename cluster test models the guard in its reference of the thread
choice, with the reset ROB minimum of every thread and limits of 0, 1, 16 and
255, and of 2 in static mode.

The reference of the thread choice in the rename cluster test does not model
the allowances. In the random cases it takes the eligible threads from the
unit once they meet the conditions it knows, so an allowance that wrongly
blocks a thread is not caught there. It checks neither the wait of up to three
cycles after a group was cut short nor the eligibility guess after a whole
group was taken.
