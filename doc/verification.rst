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
``ysmt_tb_cover``       Cover points of the test plan, from the ports and a few internal
                        signals of dispatch, recovery and the issue queues
``ysmt_tb_ctrl``        Events of a ``THREAD_CTRL`` write and the walk-back of a full
                        reorder buffer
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

The APB master of the top level, like that of the register unit test and of
the gate-level reset harness, keeps an access in its access phase until
``apb_pready_o`` is high and samples the slave in the middle of each cycle. A
test fails when ``apb_pready_o`` stays low for more than four cycles of an
access phase after reset, when ``apb_pready_o`` is high in a cycle in which
``rst_ni`` is low, or when ``apb_pslverr_o`` is high while ``apb_pready_o`` is
low. Each rule is reported at the first cycle that breaks it.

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
* A mispredict of the thread's own branch that holds a checkpoint pauses its
  walk-back in the completion cycle, also when a head event chosen in that
  cycle drops the restore. When such a cycle falls in the window from F+1 to
  the departure, D is counted over the window instead: it must lie between
  the cycles in which the walker certainly did not step the thread (another
  thread's derived step, a certain pause) and those in which it possibly did
  not (another thread's moved walk-back, a restore that ended another thread's
  walk-back, a pause of a branch that may hold a checkpoint). When no cycle is
  uncertain, D is checked exactly and the steps, with their register counts,
  are the remaining cycles.
* While the entries stay, D is bounded from above by the cycles, counted from
  F, in which another thread had killed entries still in ``rob_count`` or had
  flushed in the two cycles before. The test fails when the entries are still
  counted after F+1+ceil(K/4) plus that bound.
* A mispredict flush of a thread whose earlier killed entries have not left
  may restore a checkpoint and end the walk-back. All killed entries must then
  leave exactly in F+1 of the mispredict, and the register counts must be
  exact again from its F+2.
* Any other second flush of a thread before its killed entries have left moves
  the walk-back, which then walks the entries of both flushes. All entries
  leave in one cycle L, no earlier than F+1 of the second flush, and D is
  derived as L-F-1-ceil(K/4) from the first flush F, with K the entries of both.
  D is counted over the window from F+1 to L as above, so it is checked
  exactly when no cycle of the window is uncertain. The register counts of a
  moved walk-back are not compared again after the departure, only against
  their range.

The model follows the checkpoint rule of the rename chapter to know which
branches hold one: a branch takes a checkpoint in R2 when its thread holds
fewer than its limit and one of the 24 is free. The limit is eight, and in
static mode the checkpoints divided among the threads, at most eight (six in
the full build, eight in the two-thread build). The model takes ``MODE`` from
the writes that complete at the APB port, and a branch taken in R1 from the
access phase of a ``MODE`` write to two cycles after it may be under either
limit. The ports show when a checkpoint
is given back (the completion of a correct branch, a flush that kills it, a
restore) but not the cycle from which rename can reuse it, so a checkpoint
given back up to three cycles before R2 counts as possibly held, and a branch
whose count falls in that range may or may not hold one. The summary line
``TLM walker`` gives the moved walk-backs whose D was checked exactly, the
walk-backs paused by a mispredict of their own thread and the branches with
and without a checkpoint and undecided.

The recovery of every mispredict is checked against this rule when its killed
entries leave ``rob_count`` before any later flush of its thread. It must be a
restore when its branch holds a checkpoint for certain, and a walk-back when
the branch holds none for certain. A difference is printed as a status count
difference that names the branch. The summary line ``TLM checkpoints`` gives
the mispredicts checked, the restores and walk-backs of each thread, and the
branches that got no checkpoint only because their thread held the static
limit.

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
``N passed, N failed``. These environment variables change the defaults.

=======================  ========================================================
Variable                 Meaning
=======================  ========================================================
``YSMT_BUILD``           Build folder (``build/top``)
``YSMT_JOBS``            Parallel build jobs and tests (``nproc``, at most 8)
``TEST_TIMEOUT``         Limit of one test in seconds (900)
``YSMT_FILELIST``        Engine sources (``rtl/ysmt_engine.f``)
``YSMT_VERILATOR_ARGS``  Further Verilator options, for example size defines
``YSMT_TOP_OPT``         C++ optimization of the testbench (``-O2``)
``YSMT_RUN_ARGS``        Further options of every test run
=======================  ========================================================

The last four serve the gate-level test (Gate-level checks below).

Every test of this script, of ``scripts/unit.sh`` and of ``dv/lsu/run.sh``
starts from random initial state. The testbenches are built with
``--x-initial unique --x-assign unique``, and each test runs with
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, where N is taken from
the CRC of the test name (``cksum``), so a rerun starts from the same state.
The first line of the test's log gives the seed, and a later
``+verilator+seed`` in ``YSMT_RUN_ARGS`` (``YSMT_UNIT_ARGS`` for the unit
tests) runs the test from another state. Each testbench drops its reset at
time zero, so the flops with an asynchronous reset are cleared before the
first clock edge, while the others keep their random values until written.

The script exits non-zero when a test fails or cannot run. A test named in
``dv/tests/known_failures.list`` still runs. Its row gives the expected verdict
in quotes, an extended regular expression, and then the reason. Every failure
line of the log except the closing ``FAIL NAME`` line must match the verdict,
and every row expects the line of its missed cover point (for example
``[5648] TLM ERROR: cover point walker_pick_cancelled never reached``). Such a
failure is reported as a known issue and does not fail the script. Any other
failure of a listed test, such as a mismatch, an assertion, a watchdog stop or
a time-out, fails the script, and its line gives the expected and the seen
verdict. A listed test that passes is reported as now passing. For example,
``YSMT_RUN_ARGS=+watchdog=20 bash dv/scripts/run_top.sh walk_moved_three``
exited 1 and printed ``walk_moved_three: FAIL, not its known failure`` with the
seen verdict ``FAIL walk_moved_three (watchdog: no retirement for 21 cycles)``.

``dv/tests/tests.list`` holds one test per line: the name, the program and the
plusargs. The program is a case of ``dv/tests/cases`` or
``random:SEED[:LENGTH[:KINDS]]``, a program from the random generator with the
given seed, body length and instruction kinds, and it runs on thread 0. The
kinds ``dense`` select the load-dependent mix instead: a quarter of the body
are loads, most of them followed at once by an ALU chain on their result, by a
load whose address is their result (a table of pointers at the start of the
data area, which the stores of that mix never write), or by a load at an
address computed from it, and half of the ALU sources are among the last four
destinations. A
program named in ``dv/tests/cases/variants.list`` is built from another case
with the defines given there. For example, ``mt_int_stream`` is
``mt_bandwidth`` built with ``LOOP_COUNT=320``. A test
of several threads lists one program per thread, for example
``t0=alu_chain,t1=random:5,t2=muldiv,t3=random:7``. Each program is built for
the memory region of its thread and compared with its own reference log, which
Spike writes for that program run alone. Spike runs without an instruction
limit of its own, because its ``--instructions`` limit is charged 5,000
instructions for every trap, so a limit of 400,000 ended a program after its
80th trap without a tohost write. The build stops Spike at the tohost write
instead, and a program fails to build when its reference retires more than
400,000 instructions or runs longer than 120 s.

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
   ``+apb_reset_write=N``    Write ``MODE`` with 1 across the first reset of five
                             cycles, the setup phase in reset cycle N. The access
                             must complete in the second cycle after reset, and
                             ``MODE`` must then read 1
   ``+drain_cycles=N``       Cycles allowed for the final drain (3000)
   ``+progress_every=N``     Progress line every N cycles (20000)
   ``+wake_parked=N``        Wake a thread over APB after N cycles parked
   ``+keep_going``           Run to the end after the first error
   ``+tlm_trace``            Print every micro-op taken, flush and retirement
   ``+tlm_walk_log``         Print every departure of killed entries from
                             ``rob_count`` and every cancelled pick counted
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
   ``+ctrl_at=N``            Set the start pc of the control thread and write
                             ``+ctrl_value`` to its ``THREAD_CTRL`` in cycle N, then
                             check the events and the state it ends in (see
                             "Multi-thread tests")
   ``+ctrl_value=HEX``       Value of that write
   ``+ctrl_end=STATE``       State expected after it (``running`` or ``parked``). The
                             test fails unless the bits, applied to the state read
                             before the write, give the same state
   ``+ctrl_wake_after=N``    Wake a thread that the write parked N cycles after the
                             state is read (300)
   ``+park_mask=HEX``        Park these threads over APB right after reset
   ``+full_window=KIND``     Raise the interrupt (``irq``) or write a kill (``kill``)
                             of thread ``+full_window_thread`` (0) once its
                             ``rob_count`` reads ``+full_window_entries`` (256), then
                             check the full flush and its walk-back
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
   ``+replay_rate_report``   Print the replayed share of all issues after the drain
                             without a target
   ``+retire_rate``          Print each thread's retired micro-ops per cycle, from
                             reset to the last retirement of its program
   ``+load_near_min_pct=N``  Fail when fewer than N percent of the retired loads
                             have their result read within the next four retired
                             micro-ops of their thread
   ``+tlm_cover=NAME,...``   Cover points of the reference model that must be
                             reached (see below)
   ``+isolation_thread=T``   Checkpoint isolation of thread T, see below, with the
                             other threads ``+isolation_others=HEX``, the window
                             ``+isolation_window`` (1500), its earliest start
                             ``+isolation_from`` (600) cycles after reset and its
                             marker ``+isolation_marker_pc=PC``
   ========================  =========================================================

A measurement window must close before the first thread ends its program,
otherwise the test fails. Every figure is printed on a line that begins with
``MEASURE``.

The neighbor models take ``+seed``, ``+mispredict_pct``, ``+mispredict_pc``,
``+gap_pct``, ``+div_latency``, ``+div_latency_max``, ``+miss_pct``,
``+miss_latency``, ``+conflict_pct`` and ``+conflict_latency``. The LSU model
also takes ``+miss_address`` and ``+conflict_address``, lists of 8-byte words
whose loads always miss, or conflict the first time, which the replay tests use
to place a miss on one load. ``+mispredict_pc`` is a list of branch pcs that
the front end always mispredicts. The execution model also takes
``+late_branch_mask=HEX`` and ``+late_branch_delay=N``: every conditional
branch of the threads in the mask completes N cycles after its presentation.
A due late completion takes the ALU/BR completion port ahead of the completion
presented in the same cycle, which then waits behind it.

The reference model prints every load-dependence figure on the line
``TLM load dependence``. It follows the architectural registers of each
thread's retired stream: a micro-op is load-dependent when a source was last
written by a load, and a load is read near when a micro-op at most four
positions younger reads its result.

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
   ``trap_storm``                      350 traps of five kinds, whose count and causes the program
                                       checks itself. ``trap_storm_mispredict`` adds mispredicts and
                                       load misses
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
   ``store_flush_close``               Stores each followed by an environment call, a breakpoint or a
                                       misaligned load, so the full flush comes three cycles after the
                                       store commits, and every store read back after the trap
   ``walk_moved_restore``              Branch B, without a checkpoint, is walked back over a long wrong
                                       path, and an older branch A resolves during the walk-back: without
                                       a checkpoint it moves the walk-back, with one it restores and ends
                                       it. A misaligned load older than A sweeps the cycle of its
                                       exception across A's resolution, so the head event drops A's
                                       restore in one of them
   ``div_behind_mul``                  A divide behind a stream of multiplies, within the progress bound
   ``store_stream_credits``            More consecutive stores than the store queue holds
   ``replay_shadow_mispredict``        Load replay shadows that span a mispredict of the same thread
   ``wfi_park_wake``                   WFI parks the thread, the testbench wakes it over APB
   ``full_window_interrupt``           Thread 0 holds all 256 reorder buffer entries behind a divide of
                                       360 cycles, and its interrupt is raised. ``SHARE(0,0)`` has a cap of
                                       256 and threads 1 to 3 are parked
   ``full_window_kill``                The same with a kill written to ``THREAD_CTRL(0)``
   ``full_window_252_interrupt``,      The same two with a ROB cap of 252, so the walk-back takes 63
   ``full_window_252_kill``            steps and the thread holds one row less than the buffer
   ``reset_mid_traffic``               Reset in mid-traffic, restart from the start pc, APB access
                                       in the first cycle after reset
   ``reset_mid_mispredicts``           Reset in mid-traffic during mispredicts and misses
   ``reset_mid_branches``              A one-cycle reset in mid-traffic during mispredicts and gaps
   ``first_cycle_after_reset``         A group presented in the first cycle after reset
   ``apb_write_in_reset``              A ``MODE`` write whose access phase starts in the second cycle of
                                       reset. ``apb_pready_o`` must stay low in reset, and the write
                                       completes in the second cycle after reset
   ``apb_write_reset_edge``            The same write with its access phase from the first cycle after
                                       reset, which takes one wait state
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
   ``mt4_trap_storm``                  ``trap_storm`` on four threads with mispredicts, 1,400 full
                                       flushes
   ``mt4_div_progress``,               Divides of four threads, within the progress bound (review
   ``mt4_muldiv``                      finding 9)
   ``walk_moved_three``                ``walk_moved`` on three threads, whose walk-backs wait for each
                                       other, so a restore can cancel the walker's pick
   ``walker_pick_cancelled_waiting``   Threads 0 and 2 trap behind multiply chains, so their full
                                       flushes keep the walker busy with long walk-backs. The walk-back
                                       of branch B on thread 1 is ended by the restore of branch A at
                                       every distance, and in one cycle the walker picks thread 1 after
                                       thread 0 while thread 2 waits, and the restore cancels the pick.
                                       The ``_short`` variant runs a shorter trap loop on thread 2
   ``walk_truncated_row``              ``walk_moved`` beside three ``share_fill`` threads that fill the
                                       reorder buffer, so the rows behind a truncation are taken again
                                       as soon as they are released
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
   ``ctrl_kill_start_stopped``         Kill and start (0xC) written together to thread 3, stopped by an
                                       earlier kill. The kill is taken again, then the thread resumes
   ``ctrl_start_park_stopped``         Start and park (0x9) to the stopped thread, which resumes, ends
                                       parked and runs from its start pc once woken
   ``ctrl_start_park_wake_stopped``    Start, park and wake (0xB) to the stopped thread, which ends
                                       running
   ``ctrl_kill_start_park_running``    Kill, start and park (0xD) to the running thread, which is
                                       stopped, resumed and ends parked
   ``ctrl_all_bits_running``           All four bits (0xF) to the running thread, which ends running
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

The ``ctrl_`` tests write several bits of ``THREAD_CTRL(3)`` in one access
while threads 0 to 2 run random programs. Thread 3 runs ``ctrl_restart``, which
sets every register and memory word that it reads, so a started thread is
compared with its reference log again from the first entry. The test reads
``THREAD_STATE(3)`` before the write and, 16 cycles after the resume, again. It
compares the second read and ``status_o[3].state`` with the state that the bits
give in the order kill, start, park, wake. A thread that ends parked is woken
300 cycles later. ``ysmt_tb_ctrl`` checks these events at the ports:

* A kill broadcasts its flush with ``all`` set and ``RedirectStop`` five cycles
  after the APB access phase, that is W+4 with W the cycle after the access
  phase, in which the write takes effect.
* ``RedirectResume`` comes exactly once, with the start pc, and after the stop
  flush when the write kills. No other flush of the thread comes between the
  write and the resume, apart from the flushes of a running thread before its
  stop flush.
* The thread takes nothing while it is stopped, and nothing from its resume
  until it is woken when the write parks it.
* The first retire slot of the thread after the resume has the start pc.

The full-window tests park threads 1 to 3 and raise the ROB cap of thread 0 to
256, so that ``full_window`` can hold every entry: a divide at a sequence
number that is a multiple of four, whose completion comes 360 cycles after it
is presented (``+div_latency``), and nops behind it. Once ``rob_count`` reads
256, the interrupt is raised or the kill is written. ``ysmt_tb_ctrl``
then checks the flush (``all`` set, the divide's sequence number as boundary,
the redirect kind, and the interrupt slot in F), one walk-back step of the
thread on ``walk_o`` of the recovery unit in every cycle from F+2 to F+65 with
the divide as the only valid slot, in the last step, no micro-op taken until
F+65, and ``rob_count`` at 256 up to F+64 and at zero in F+65, as the status
timing gives for K of 256 and D of zero. The ``_252`` tests check the same
with 63 steps, up to F+64. The steps are read through a hierarchical
reference, so the check fails in a gate-level build. The reference model
checks every status count on the way, and the interrupt tests also check the
360 cycles of the divide that runs again after the handler returns.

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
   ``replay_rate_dense``             Replay target on four programs of the load-dependent mix, see below
   ``replay_rate_dense_``            The same programs with ``REPLAY_THRESHOLD`` at 65,535, which keeps
   ``unthrottled``                   the throttle off, for its throughput cost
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

In that mix a load's result is rarely read within the hit window, so
``replay_rate_dense`` measures the same target on four programs of the
load-dependent mix (``random:SEED:1000:dense``), again with 20% of loads
missing and the reset throttle values. It fails when fewer than half of the
retired loads are read within the next four micro-ops. Its companion
``replay_rate_dense_unthrottled`` runs the same programs with the throttle
off, and both print every thread's retired micro-ops per cycle.

.. table:: Replay figures of these tests in ``make test``, run alone

   ==================================  ===============  ==================  ==================================
   Test                                Replayed issues  Load-dependent      Retired micro-ops per cycle,
                                                        micro-ops           threads 0 to 3
   ==================================  ===============  ==================  ==================================
   ``replay_rate_four_threads``        0.15% (14 of     16.4%, and 9.9%     not measured
                                       9,290)           of the loads read
                                                        within four
   ``replay_rate_dense``               2.36% (316 of    27.2%, and 66.7%    0.516, 0.520, 0.487, 0.554
                                       13,376)          of the loads read
                                                        within four
   ``replay_rate_dense_unthrottled``   2.36% (316 of    as above            0.516, 0.520, 0.487, 0.554
                                       13,376)
   ==================================  ===============  ==================  ==================================

No thread of the dense mix reached the reset threshold, so the throttle never
engaged (the reference model saw no throttled cycle) and the two dense runs
are identical: the throttle costs nothing on this mix.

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
                         an error. A ``RENAME_AGE`` write is answered with an error exactly for
                         the refused values of the constant ``RenameAgeRefused`` (none)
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
                         Cycles in which a pool that the micro-op needs has not covered its
                         minimums (interface chapter, "Minimum guarantee") in each of the last
                         three cycles are counted apart and not checked. The block takes this
                         from ``covered`` of the partition checker. For four cycles after a
                         write of ``SHARE`` or ``MODE`` every minimum is the smaller of the old
                         and the new value, and a cycle lost to a thread with no more micro-ops in flight
                         is not counted until static mode has held for four cycles. After a
                         write that turns static mode on, the bound is three cycles higher until
                         every thread has been renamed, has presented no group, has flushed or
                         has left the running state, because ages kept from dynamic mode can put
                         aged threads ahead of the rotating pointer
   Age guard             A thread that qualifies as for the minimums in two cycles in a row and
                         whose micro-ops in flight at the choice are fewer than its ROB
                         minimum in force is passed over in at most A + 3 cycles in a row (A + 1
                         in the two-thread build), for every limit A that the register accepts.
                         Until the third cycle after the access phase of a ``RENAME_AGE``
                         write, A is the largest limit in force during the run, which gives
                         max(old, new) + 3 around the write. From then on A is the larger of
                         the new limit and the passes of the run at the first choice that uses
                         it, because a thread whose age already reaches the new limit is aged at
                         once. The run restarts when it is renamed, stops qualifying, or when a
                         limit of 0 was in force in the last four cycles
   Miss throttle         A thread whose oldest micro-op is a load with a ``LoadMiss`` status and
                         no completion is miss-throttled six cycles later
   ====================  ===========================================================================

Before the age guard, the longest wait of a qualifying thread in dynamic mode,
with the cycles that are not counted, was 344 cycles
(``mt_double_flush_last_reg_s22``). With the guard and its reset limit it is 9
cycles in that test, and the longest run of passes of a thread under its ROB
minimum was 16 against the bound of 19 (``fairness_missing_dynamic``), in the
runs of these tests alone with ``dv/scripts/run_top.sh``. The summary of every
test prints the figures per thread.

The block counts these cover points, and a test that names one in
``+share_cover`` fails when it is never reached:

* ``lent_wake``, a parked thread woken by a ``THREAD_CTRL`` write while the
  other threads hold part of its minimum.
* ``double_flush_last_reg``, a cycle in which two threads flush and a third
  takes a group with an integer destination while the integer registers in
  flight, summed from ``status_o``, are within four of the pool.
* ``checkpoint_exhaustion``, a branch renamed while its thread has as many
  older branches unresolved as it may hold checkpoints (eight, six in static
  mode in the full build), with shares other than the reset values or in
  static mode.
* ``aged_chosen``, a thread renamed in dynamic mode after a run of passes
  under its ROB minimum that reached the age limit.
* ``age_write_aged``, a run of passes that goes on across a ``RENAME_AGE``
  write that changes the limit, in which the thread has reached the old or
  the new limit at the first choice that uses the new one.
* ``static_aged``, a thread whose run of passes reaches an age limit of 3 or
  more at one of the two choices after the access phase of a ``MODE`` write
  that turns static mode on. Under a smaller limit threads are aged in static
  mode as well, so such a switch is counted apart.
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
   ``+reg_writes=NAME:V,...``      Write ``RENAME_AGE`` (``age``) or ``MODE`` (``mode``)
                                   with V in mid-traffic, in list order from cycle
                                   ``+reg_writes_from`` (1000). An item waits at least
                                   ``+reg_write_gap`` (32) cycles after the write before it
                                   and then for a thread passed over under its ROB
                                   minimum in a run that reaches the age limit less
                                   ``+aged_lead`` (2), or 8 less it under a larger or zero
                                   limit. ``NAME:V+N`` is written N cycles after the write
                                   before it instead. The test fails when an item waits
                                   5,000 cycles or is not written before the programs end
   ``+static_drained_at=N``        From cycle N, park every thread, write ``MODE`` with 1
                                   once every thread is parked and its status counts are
                                   zero, then wake every thread. From the wakes on every
                                   queue and register pool must cover its minimums in
                                   every cycle, and the test fails unless every thread
                                   is renamed after the wakes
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
   ``static_checkpoint_isolation``      Static mode. Threads 1 to 3 run ``cp_isolation_hold``: a fence,
                                        eight branches on ready operands whose completions come 3,000
                                        cycles after their presentation, and a fence. Thread 0 runs
                                        ``cp_isolation_loop``, six blocks of five independent additions,
                                        a branch mispredicted every time that resolves at once and one
                                        addition. Thread 0's retired micro-ops and walk-backs over 1,500
                                        cycles while the others hold their branches must equal those
                                        after a reset with the others held back. It must reach
                                        ``static_checkpoint_limit``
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
   ``age_guard_limit_writes``           The same threads under a limit of 4, then twelve ``RENAME_AGE``
                                        writes in mid-traffic, each made while a thread is passed over:
                                        1, 3, 2, 255, 3, 1, 2, 0, 4 (200 cycles after the 0), 255, 1
                                        and 16. It must reach ``aged_chosen`` and ``age_write_aged``
                                        (design review case 26)
   ``age_guard_static_switch``          The same threads under a limit of 4. ``MODE`` turns static mode on
                                        while a run of passes nears the limit and back to dynamic mode 200
                                        cycles later, twelve times, then three times more under a limit of
                                        1. It must reach ``static_aged`` (design review case 23)
   ``age_guard_static_switch_shares``   The same with ROB and integer minimums of 128 and 83 for thread 1,
                                        so that thread 1 stays under its minimums while it waits and its
                                        runs of passes are counted
   ``age_guard_static_switch_drained``  The same threads and shares. From cycle 1,500 every thread is
                                        parked, static mode is turned on once all are drained, and every
                                        thread is woken. Every pool must cover its minimums from the wakes
                                        on, so that ``MinimumAllowed`` is checked in every cycle from the
                                        first choice, and every thread must be renamed after the wakes. It
                                        must reach ``static_drained_switch``
   ===================================  ==================================================================

``share_fill`` runs six phases, each behind a long divide, that fill in turn the
FP queue, the memory queue, the integer queues, the integer registers, the FP
registers and the reorder buffer.

The checkpoint isolation test measures thread 0 in two phases. In the first,
every thread runs from reset, and the window of 1,500 cycles starts at the
first retirement of the loop head of thread 0 from cycle 600 on. The testbench
then resets the engine with threads 1 to 3 held back, writes ``MODE`` again and
measures a second window in the same way, so both windows start at the same
point of the loop. Each of threads 1 to 3 must hold eight unresolved branches
at the start and the end of the first window and none in the second. The test
prints both windows on a ``MEASURE`` line and fails unless thread 0 retires as
many micro-ops and walks back as many mispredicts in both. The reference model
checks the restore or walk-back of every mispredict against the static limit of
six checkpoints. Threads 1 to 3 are then released and run to their end.

The fairness tests with one missing thread run ``miss_chase`` on thread 0, a
chain of dependent loads that all miss with a refill latency of 300 cycles, and
``mt_identical`` on the other three. Thread 0 is parked from cycle 20 and woken
in cycle 10,000. The other threads' retired instructions in cycles 11,000 to
19,000 must reach 85% of those in cycles 1,000 to 9,000. The test prints the
figure on a ``MEASURE`` line and also requires that thread 0 retires and misses
in the second window and is miss-throttled at least once.

Rename cluster and issue queue unit tests
-----------------------------------------

``scripts/unit.sh`` runs the unit testbenches in ``dv/unit``. The rename cluster
test (``tb_rename``) and the issue queue test (``tb_issue_queue``) are random
tests against a model of the unit's neighbors, and both stop at their first
error, because the model is out of step with the design after it. They print
the error with its test and cycle, the test's ``FAIL`` line and the final line
``N passed, 1 failed``.

The rename cluster test drives ``ysmt_rename_dispatch`` with a front end, a
reorder buffer, wakeups, flushes, checkpoint restores and walk-backs from its
model. It checks these in every cycle of every test:

* the physical sources of every dispatched micro-op against the model's map,
  and their ready bits against the wakeups and the earlier slots of the group
* the pc order, the store index, the destination (never held, never ``x0``)
  and the old destination of every slot
* that nothing of a thread is taken behind its serializing micro-op, or in its
  flush cycle, and never more than the front end presents
* the thread chosen for R1 against the reference of the thread choice (counts
  in flight, the pointer, static mode and the age guard with its bound of
  passes)
* that a group opens a reorder buffer row only when one is free, and writes no
  more entries to a queue than it has free
* the maps of every thread once a restore or walk-back has landed, and in the
  shares test the caps and kept minimums of every thread

Every test ends with the drain. The front end stops, and the drain runs until
the model holds nothing and every register is back in its free list (at most
400 cycles), and then 20 cycles more. Then no thread may hold a reorder buffer
entry or a register, and both free lists must be full. The tests run in the
full build and in the two-thread build with eight spare registers per class
(``rename:full`` and ``rename:small``).

.. table:: Tests of the rename cluster test

   ========================  ======  ==============  ====================================================
   Test                      Seeds   Cycles          What sets the length
   ========================  ======  ==============  ====================================================
   ``bandwidth``             1       20 + 200        One thread of independent ALU micro-ops must rename
                                                     780 in 200 cycles (full build)
   ``flush_in_R1_and_R2``    5       500             One thread, flushes while its younger groups sit in
                                                     R1 and R2 (8 to 20 R2 squashes per seed at 500)
   ``threads``               5       750             Every thread, random flushes, exceptions and
                                                     branches without a checkpoint
   ``shares``                5       750             Uneven shares, at least one cycle at a cap and 100
                                                     micro-ops renamed by every thread
   ``alu_port_order``        1       600             The loaded ALU port moves every 200 cycles, so each
                                                     of the three ports is loaded once
   ``reorder_buffer_rows``   1       400             Commits held until no row is left
   ``reorder_buffer_tail``   1       200 + 750       At least 100 back-to-back groups of one thread with
                                                     at most one free row left (237 at 750)
   ``load_status``           1       1,000           Hits, misses and conflicts two cycles after an early
                                                     wakeup
   ``choice_ties``           1       400             A tie decided by the pointer after every thread
   ``choice_in_flight``      1       8 x 50          Choices decided by a micro-op in R1 and one in R2
   ``choice_static``         1       400             Choices where static mode overrides the counts
   ``choice_age``            9       10 x 40         Choices decided by the age guard under limits 1 to 3,
                                                     and in the full build a run of 16 passes under the
                                                     reset limit
   ``choice_age_write``      1       10 x 3 x 40     Ten limits, each written in mid-traffic and held
                                                     for three rounds
   ========================  ======  ==============  ====================================================

The random tests were shortened to these lengths from 1.7 to 4 times as many
cycles, and each drain from a fixed 400 cycles. At a quarter of the earlier
lengths every test still passed in both builds, and the coverage data of each
build hit exactly the lines and branches of the RTL that the earlier tests hit
(1,461 and 1,460 of 1,484), so no cut cycle reached a line, a branch or a count
that the shorter tests miss. The lengths were then set at a quarter, or at a
half where a quarter leaves a count without margin or a case unseen: the tail
test reached 117 of its 100 groups at a quarter, the age test under the reset
limit saw a longest run of 15 passes, one short of the limit, the ALU port
test needs its three windows of 200 cycles, and the load status test lost its
only walk-back. The full configuration now runs 20,400 cycles, where it ran
71,600, in 2.9 CPU seconds.

The issue queue test runs ``ysmt_issue_queue`` in each of its four
configurations (IQ0, IQ1, MQ and FQ), one after another, against a model of
its entries, wakeups, load statuses, flushes, the divider and the replay
throttle. Each configuration runs five seeds of 4,000 random cycles with a
reset at a random cycle between 1,000 and 3,000, and then a drain of at most
2,000 cycles. In every cycle it checks the micro-op selected on each port and
its wakeup against the model's choice, that no thread with a ready entry waits
four cycles or more, the free entries, the entries of each thread and the load
of each port. After the drain every entry must have issued or been flushed or
reset away, and the queue must be empty. Every seed must reach each of the
queue's cover points (for example a poisoned bus kept, a cancel on a miss and
on a conflict, a held entry returned and selected again, and a flush of a held
and of a returned entry), and must see back-to-back issues, flushes, a full
queue and, in IQ1, a divide. The 4,000 cycles are what these cover points need.
The rarest of them, the flush of an entry returned by a load status, was
reached only once in one of the 20 seeds, and at 2,000 cycles an FQ seed missed
it, so the length was kept. The ``schedule`` part is a list of directed cases of
the schedule cluster and was not changed.

The APB register unit test (``tb_regs``) drives ``ysmt_regs`` alone and checks
the reset value, read-back and error answer of every register, the control
pulses, the state reads and the counters under random traffic. Its last two
tests write ``MODE`` across a reset of five cycles. In ``write_in_reset`` the
setup phase falls in the first reset cycle, and ``apb_pready_o`` and
``apb_pslverr_o`` must be low in every later reset cycle. In
``write_at_reset_end`` the setup phase falls in the last reset cycle. In both,
the write must complete in the second cycle after reset and ``MODE`` must then
read 1. The test runs in the full and in the two-thread build (``regs:full``
and ``regs:small``).

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate one-line faults of
the RTL, each with the test that must catch it. You run every row with::

   make mutants

``scripts/mutants.sh`` first copies ``rtl``, ``dv`` and ``scripts`` into
``build/mutants/design`` and runs there, on the design, every unit test that a
row names, and the load-store unit tests that rows name in a copy of their own. When one of them fails, no row is run and the target fails, because
a mutant means nothing to a test that fails without it. For each row it then
copies the tree into ``build/mutants/ID``, replaces the line there and runs the
row's test in the copy, so the product files are never changed. Beside the
runs it proves every row whose status is ``equivalent`` with
``scripts/mutants_prove.sh`` (see Results), and a proof that fails or cannot
run fails the target. ``MUTANTS_JOBS`` sets the rows run at a time
(``YSMT_JOBS`` by default, each building with one job) and ``MUTANTS_TIMEOUT``
the wall-clock limit of one test in seconds (1800). Named rows can be run
alone, for example ``bash scripts/mutants.sh m05 m10``.

A row's test is ``lsu:NAME`` for one test of ``dv/lsu/tests.list``, which
``dv/lsu/run.sh`` runs, ``unit:NAME`` for the whole unit test or
``unit:NAME:PART,PART`` for some of its parts, which ``scripts/unit.sh`` takes
as its argument ``NAME:PART,PART``. The parts are the configurations of the free-list,
register and rename cluster tests, the two testbenches of the issue queue test
(``issue_queue`` and ``schedule``) and the named runs of the reorder buffer test
(for example ``mispredict:23``). A rename part can name its tests after a slash,
which the testbench takes as ``+only`` (``full/load_status``). A part that does
not exist stops the run, and the row is reported as not run.

Keeping the runs short
~~~~~~~~~~~~~~~~~~~~~~

A row's time is the Verilator run of its testbench, the compilation of the C++
that the mutant changes and its test up to the first failure. In the last CI
run of the earlier scripts, five rename rows took 1,590 s to 1,692 s each, two
issue queue rows about 1,200 s, and m27 1,075 s although its test fails in
cycle 18. The rows summed to about 18,000 s, for these reasons:

* The rows started side by side on an empty compiler cache, because
  ``make coverage-unit`` builds its models with other flags. Every row compiled
  its whole testbench.
* The rename cluster testbench called its cycle task ``step()`` from 20 places.
  Verilator copies a task into every call site, so the model was 84 MB of C++,
  and Verilator took 112 s to write it.
* A simulation printed into its log through a full buffer, so the runner saw
  the first failure only when the test had ended. The reorder buffer run of m27
  ran its 20,000 cycles, and a rename row ran all 33 tests of the full
  configuration.
* The unit models were compiled at ``-O0``, at which the rename cluster test
  runs eight times slower than at ``-O1``.
* Eight rows ran at a time with two build jobs each, beside the top-level
  coverage run, so the rows shared the cores with far more processes than the
  machine has.

The runs are now kept short in these ways:

* The runner runs every unit test of the rows on the design before the rows,
  which fills the compiler cache with the objects that the rows share. A copy
  finds them in the cache, because ``CCACHE_BASEDIR`` is the root of the tree
  being built and Verilator writes no absolute path into the model.
* The rename cluster testbench calls ``step()`` from one process, which the
  tests start with ``run(N)``, and the issue queue testbench calls its cycle
  task from one place. The rename model is 17 MB of C++ written in about 11 s,
  and the issue queue model 38 MB instead of 45 MB.
* ``scripts/unit.sh`` runs every simulation with line-buffered output
  (``stdbuf -oL``), so the runner stops a test within two seconds of its first
  failure line. The rename and issue queue testbenches also stop at their first
  error.
* The unit models are compiled at ``-O1`` in small files (``YSMT_UNIT_OPT`` and
  ``YSMT_UNIT_SPLIT`` in ``scripts/build_env.sh``). The rename model takes 100
  CPU seconds to compile at ``-O1`` and 63 at ``-O0``, but its full
  configuration then runs in 12 s instead of 101 s.
* The load-store unit testbench is compiled like the unit models, at ``-O1``
  in small files. At ``-O2`` its testbench classes came out as one C++ file
  that one core compiled for about 14 minutes on a loaded machine, in the
  coverage build and again in the design run of ``make mutants``. At ``-O1``
  the build and four tests took 220 s with two jobs on a loaded machine, and
  the tests ran as fast as before.
* Each row builds with one job, and ``MUTANTS_JOBS`` rows run side by side.
* Each row runs the shortest test that kills it (Test of each row).
* The load-store unit model of the design run and of the rows is written as one
  C++ file per part (``--output-groups 0``). Verilator otherwise joins the files
  into one per build job, and a row's single-job build would then compile the
  whole model again as one file.
* The mutated module alone is linted, as the top module, instead of the whole
  engine.

A mutant that changes only an expression leaves the header of the model's
class as it is, and its row compiles only the files that hold the changed
code. A mutant that removes logic or a signal, for example a condition held
false, changes that header, which every file of the model includes, so its row
compiles the whole model again. In the run below, row m06 (an operator
swapped in the dispatch unit) took 29 s, and row m13 (a condition held false)
113 s.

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
added m31 to m34. A draw can also name the files and the rows of each
(``FILE:ROWS``). Each file then gives half of its rows to control lines and
half to data lines, the odd rows of the files take their kind from the draw's
stream with half of them control, and every row picks one operator with an open
line of its file and kind, and then the line, both with ``shuf``. The third
draw added one row or more to each unit that had none::

   bash scripts/mutants_draw.sh 10 third rtl/ysmt_partition.sv:3 \
     rtl/ysmt_replay.sv:2 rtl/ysmt_map_table.sv:1 rtl/ysmt_busy_table.sv:1 \
     rtl/ysmt_checkpoint.sv:1 rtl/ysmt_wakeup.sv:1 rtl/ysmt_issue_stage.sv:1

A draw by count takes engine lines only. A draw by files can also name the
load-store unit files ``rtl/lsu/*.sv`` other than the package. The top
``ysmt_lsu.sv`` has no line that can be mutated. The load-store unit's share
was drawn once its tests passed::

   bash scripts/mutants_draw.sh 16 lsu rtl/lsu/ysmt_lsu_alloc.sv:2 \
     rtl/lsu/ysmt_lsu_load_queue.sv:3 rtl/lsu/ysmt_lsu_store_queue.sv:3 \
     rtl/lsu/ysmt_lsu_load_pipe.sv:3 rtl/lsu/ysmt_lsu_store_pipe.sv:2 \
     rtl/lsu/ysmt_lsu_drain.sv:3

A row leaves the table only when its mutant does not build or its line is
gone.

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
test        The test that ran, ``unit:NAME`` or ``unit:NAME:PART,PART`` for
            ``scripts/unit.sh``, ``top:NAME`` for one top-level test,
            ``lsu:NAME`` for one load-store unit test
status      ``drawn``, ``killed``, ``survived``, ``equivalent`` or ``waived``
reason      Why a row is equivalent or waived, or what its test was before
==========  ==================================================================

The runner looks for the old text on its line, or, when the line has moved,
as the only exact match in the file. A row whose text is gone is reported as
``line gone``. The mutated module must pass a Verilator lint, with the engine's file list or
with ``rtl/lsu/ysmt_lsu.f`` for a load-store unit file, before the test
counts. A test that fails, an assertion and the testbench's own cycle watchdog
count as a kill. A build error and a wall-clock time-out are not a kill, and
the row is reported as not run with its reason. A unit test is stopped at the
first failure it prints, because the rest of the run cannot change the verdict.
The runner prints one line per row with its time and exits non-zero when a row
survives without ``equivalent`` or ``waived`` in its status, when the proof of
an ``equivalent`` row fails, or when a row could not run. It also stops when more than two rows are waived.

Results
~~~~~~~

The table holds 56 rows, 40 in the engine and 16 in the load-store unit. The
first draw held 30, and the replay and share
changes later rewrote the lines of m11, m21, m22 and m29, so those rows left
the table as the rules require. The second draw added m31 to m34, the third
m35 to m44 and the lsu draw m45 to m60 (below). In the last run of
``make mutants`` (Run time below), before the lsu draw, every row ran
against the test in its row: 39 rows were killed, m30 survived and was proved
equivalent in the same run, and none is waived. Row m35 had survived an earlier
run and was waived until a test was added for it (see below). The ``status``
and ``reason`` columns of the table give the verdict of every row and the history of its test.

Sixteen rows of the first draw were killed by the test named at the draw. Five
survived it and are killed by checks that were added for them. The reorder
buffer test checks for full retire groups (m10), a parked state of every thread
(m15) and a blocked thread while its kill is pending (m25). The rename cluster
test checks the ALU port order under a skewed port load (m13) and that nothing
is taken behind a serializing micro-op (m17). The APB register unit test was
written for m01 to m03, whose top-level test writes neither register. Rows m08
and m34 change the tie order after thread 2 was chosen and the count of
micro-ops in flight that orders the threads. Both survived the test of their
draw and are killed by the reference of the thread choice in the rename cluster
test. Row m33 shortens the miss throttle hold from 16 to 8 cycles and is killed
by the check that ``miss_throttled`` falls exactly 18 cycles after the last
cycle with a missed head (the 16-cycle hold, the cycle that decides it and the
output register). The reorder buffer rows test that was added for m21 stays in
the rename cluster test.

Row m30 writes a default that the following lines overwrite in full.
``make mutants`` runs ``scripts/mutants_prove.sh m30`` in every run, beside the
rows, and fails when the proof fails. The script elaborates the design and the
mutant of ``ysmt_recovery`` with slang and matches them with eqy, partition by
partition, first by Yosys SAT induction (depth 5) and by sby with bitwuzla
(depth 2) where that does not decide. On this tree every one of the 668
partitions was proved equivalent by SAT induction, in 71 CPU seconds. The same
proof by sby alone took 25 minutes on a loaded machine.

The third draw added rows to the units that had none, five control and five
data rows, and the table was committed before any of them was run. Row m41
cancels a busy-table entry for any of its poison bits instead of the applied
one. The rename cluster test tied the applied load status to zero, so the busy
table never saw a poison bit, and the load status test was added before any run
of m41 had finished. The test wakes registers as loads
with poison bits and applies a hit, miss or conflict two cycles later, by the
rules of the replay model chapter, and a model of the busy table checks the
ready bits of every dispatched source. The test passes on the design in both
configurations and kills m41 in its tenth cycle.

Row m43 adds the R2 group's queue writes to the free entries instead of
subtracting them. The test had no check of the queue allowance, so one was added
before the row was run: a dispatched group writes no more entries to a queue
than its free entries two cycles earlier hold after the two groups before it.
It kills m43.

Row m35 inverts the condition that takes the R2 group off its thread's tail room
in ``ysmt_partition``, so the tail room of a thread whose group is in R2 is too
large by that group. It survived the whole rename cluster test and then its
full configuration with a new check, which compares every group taken in R1
with the free rows of the previous cycle, less the rows opened by the two groups
taken before it (the allowance rule of the rename chapter). A share check that
counts the ROB rows of a thread exactly as the interface chapter does passed on
the design in the shares test of the full configuration, but did not kill m35
either, so it was not kept. The fault shows only when a thread's groups follow
each other back to back while its last free row or the last row of its share
is being taken, and only when the group in R2 leaves its tail row partly
filled.

The reorder buffer tail test was added for m35. One thread of short groups of
micro-ops without registers fills the reorder buffer with commits held and
then commits in about one cycle in four, so its groups keep taking its last
free row (442 back-to-back groups with at most one free row left, where 100 are
required). The row check counted a row as opened whenever the tail room was two
or three, because the room was a signed two-bit value. The earlier tests passed
that check, so none of them took a group while the free rows ran out and the
tail room was two or three. The room is now counted from the sequence number as
a plain integer. The check that
failed every group taken in the cycle after zero free rows was dropped, because
a group that fits in its thread's tail row needs no free row, and the row check
covers every group that opens one. ``bash scripts/mutants.sh m35`` kills m35 in
cycle 104 of the test, and the test passes on the design.

The lsu draw added m45 to m60 when the load-store unit tests first passed: 16
rows, two in each of the allocation and store pipeline units and three in each
of the other four, eight of them control and eight data. The table was
committed before any of them was run. Twelve rows were killed by the test of
the draw. Rows m48 and m49 start the search for the
oldest incomplete load and the oldest fence at a wrong head entry, which shows
only with more than eight entries in flight. Both survived their test of the
draw and are killed by ``l2_fence_careful_clear_in_m``. Row m58 lets a fence pass
while older stores are unperformed. It survived ``l8_drain_subword``, which has
no fence, and is killed by ``litmus_sb_fence``. Row m55 keeps the drain's
round-robin pointer in place while a thread is served, so one thread's stores
can hold back those of the others. It survived its test of the draw and six
tests with several threads, because no test checked the order in which the
drain serves the threads. The round-robin check and the test
``drain_round_robin`` were added for it (see the load-store unit
verification chapter), and kill it in cycle 39. All 16 rows are killed, and
none is equivalent or waived. The 16 rows alone took 518 s with
``YSMT_JOBS=4`` (``bash scripts/mutants.sh m45 ... m60``), under a load
average of 20.7 at the start and 13.4 at the end. The rows took 17 s to
234 s. The longer ones compile most of the model again with one job, as row
m46 was seen to do, because the compiler cache holds few of its files.

Test of each row
~~~~~~~~~~~~~~~~

Each row runs the shortest test that kills it, and its ``test`` column names
exactly that test. The ``reason`` column of a row whose test was changed gives
the test that it ran against before.

* A reorder buffer row runs the named run of the reorder buffer test that fails
  it in the fewest cycles. Each of these rows was run against all nine runs on
  its own build. Most fail every run within a few hundred cycles, and rows m10,
  m15 and m16 are caught only by the checks at the end of a run (cycle 23,006).
* A rename row runs alone (``full/NAME``) the test of the full configuration
  that it fails first, which the runner's line of a run of the whole
  configuration names. The later tests of the configuration were not tried.
  Rows m13, m35 and m41 keep the tests that were written for them.
* An issue queue row runs one of its two testbenches, a register row the full
  configuration and the free-list row the integer configuration.
* A load-store unit row runs one test of ``dv/lsu/tests.list``. The draw gives
  each unit a short test of its own feature, and a row that survived it runs
  the existing test that fails it soonest (m48, m49 and m58). A row killed by
  the test of the draw was not run against other tests.

Run time
~~~~~~~~

Before these changes, the earlier scripts ran seven rows, one test kind each,
alone (``MUTANTS_JOBS=1``, ``YSMT_JOBS=3``) on an empty compiler cache, as the
rows of a CI run met it, while other builds kept the load average between 3
and 14. After them, ``make mutants`` ran the whole table with ``YSMT_JOBS=3``,
three rows at a time, under a load average of about 20 from other builds, so
its row times are upper bounds. The design run took 568 s of that run.

==========  ======================================  ========  ========
Row         Test after the changes                  Before    After
==========  ======================================  ========  ========
m01         ``unit:regs:full``                      12 s      7 s
m19         ``unit:free_list:int``                  20 s      42 s
m27         ``unit:rob:headrace:83``                34 s      67 s
m24         ``unit:issue_queue:issue_queue``        110 s     158 s
m37         ``unit:issue_queue:schedule``           91 s      182 s
m06         ``unit:rename:full/bandwidth``          175 s     29 s
m13         ``unit:rename:full/alu_port_order``     201 s     113 s
==========  ======================================  ========  ========

In that run the 40 rows took 6 s to 190 s each and 2,228 s together, where
the rows of the last CI run of the earlier scripts summed to about 18,000 s.
The whole target took 1,434 s of wall-clock time and 2,594 CPU seconds. A row
that compiles its whole model again is the longest: the schedule testbench's
model is 45 MB of C++, because its cases call their tasks from many places,
and its four rows took 22 s to 190 s. The times of ``make mutants`` on eight
and on two cores are in the README (Build and test).

Formal checks
-------------

SymbiYosys proves the register and retire invariants on the two-thread build
with eight spare registers per class (``YSMT_NUM_THREADS=2``,
``YSMT_INT_SPARE=8``, ``YSMT_FP_SPARE=8``), which has 71 integer and 72 FP
physical registers. ``regs_partition`` also reduces the reorder buffer to two
rows of four entries (``YSMT_ROB_ROWS=2``) and narrows the front end of its
harness (``YSMT_NARROW_FRONT``, see Rename and commit clusters). The 24
checkpoints are kept, because no define sets their number. No other size is
reduced. You run every proof with::

   make formal

``scripts/formal.sh`` runs each ``formal/NAME.sby`` with ``sby``. A file with a
``[tasks]`` section gives one run per task, named ``NAME:TASK``, and a file
without one gives a single run named ``NAME``. The runs go ``YSMT_JOBS`` at a
time, each under ``nice -n 5``. ``FORMAL_TIMEOUT`` sets the limit of one run
in CPU seconds of each of its processes (1,200), and ``FORMAL_WALL_LIMIT``
stops a run after that many seconds of wall-clock time (7,200). The limit is
one of CPU time because a run that starts beside the test builds of ``.ci/run``
on a machine with two cores gets a small share of a core at its priority. Two
runs that pass on eight cores in a few minutes were stopped by the earlier
wall-clock limit of 1,200 s in such a run. Named proofs or tasks can be run alone,
for example ``bash scripts/formal.sh free_list_int`` or ``bash
scripts/formal.sh regs_partition:walk``. The script prints one line per run
with its name, its mode (``bmc depth N``, ``cover depth N``, ``prove by
induction depth N`` or ``prove by pdr``), its status, its wall-clock time and
the process time that ``sby`` reports. A failed or undecided proof, a
time-out, a missing tool or file and a log without a final status all fail
the run. The logs are in ``build/formal/NAME_TASK.log`` (``NAME.log`` for a
file without tasks) and the work folders beside them.

A bounded proof must show that its depth holds the events it is about. Every
file with a ``bmc`` task therefore also has ``cover`` tasks, which run the same
harness in SymbiYosys cover mode. A cover statement that is not reached within
the depth of its task fails that task, and a ``bmc`` task without a ``cover``
task of the same depth in its file is reported as ``NOCOVER`` and fails.

A run listed in ``formal/known_failures.list`` gives the verdict it expects
and its reason. When it ends with that verdict, it is reported as a known
issue. It is counted as failed in the closing line of the script, but alone it
does not make the exit status non-zero, which is the rule of
``dv/tests/known_failures.list`` for the top-level tests. A listed run with any
other verdict fails the script, and the output gives the expected and the seen
verdict. A listed run that passes is named in the output, so that its line can
be removed. For example, ``FORMAL_TIMEOUT=30 bash scripts/formal.sh
regs_partition:prove`` exited 1 and printed ``not its known failure: expected
NOCOVER, seen TIMEOUT``. In a copy of the tree whose list expects ``FAIL``, the
same run exited 1 with ``expected FAIL, seen NOCOVER``.

The Yosys front end (``read_slang``) takes immediate assertions, so each
property is computed in a checker module of ``dv/props`` and asserted there.
Built with ``YSMT_FORMAL`` the checker holds an immediate assertion. Without it
the same checker holds a concurrent assertion, its twin, which
``dv/props/ysmt_props_bind.sv`` binds into the engine. ``dv/scripts/run_top.sh``
compiles every file of ``dv/props/ysmt_props.f``, so the twins run in every
top-level test, at the full size.

.. table:: Formal proofs

   ==========================  ==============================  ====================  ===============
   Run                         Scope                           Mode                  Status
   ==========================  ==============================  ====================  ===============
   ``free_list_int``           ``ysmt_free_list``, integer     k-induction, depth 2  PASS
   ``free_list_fp``            ``ysmt_free_list``, FP          k-induction, depth 2  PASS
   ``regs_partition:prove``    Rename and commit clusters,     Bounded, depth 5      Known failure,
                               both register classes, two                            ``NOCOVER``
                               reorder buffer rows, narrowed
                               front end
   ``regs_partition:reach``    The same, covers of a commit    Cover, depth 9        PASS
                               release, a restore and a kill
   ``regs_partition:walk``     The same, cover of a walk-back  Cover, depth 9        PASS
                               step
   ``retire_order:prove``      Rename and commit clusters      Bounded, depth 10     PASS
   ``retire_order:reach``      The same, covers of two retire  Cover, depth 10       PASS
                               groups of each thread
   ``age_guard_rule:prove``    Model of the age guard's        k-induction, depth 1  PASS
                               choice rule, four threads,
                               every limit
   ``age_guard_rule:cover``    The same, covers of the bounds  Cover, depth 16       PASS
   ==========================  ==============================  ====================  ===============

.. table:: Properties and their twins

   ============================================  ============================  ==========================
   Property                                      Checker in ``dv/props``       Concurrent twin
   ============================================  ============================  ==========================
   The free list hands out a register only       ``ysmt_props_free_list``,     ``HandOutOnce``
   when it is free, and once                     bound into both free lists
   The free list loses and duplicates nothing    ``ysmt_props_free_list``      ``NoneLost``
   Every physical register is in exactly one     ``ysmt_props_regs``, one      ``RegisterPartition``
   place                                         per class in the engine
   Each thread retires in order, without gaps    ``ysmt_props_retire``, in     ``RetireInOrder``
                                                 the engine
   ============================================  ============================  ==========================

Free list
~~~~~~~~~

``free_list_int`` and ``free_list_fp`` prove two properties of the free list
for every reachable state, by k-induction with the ``bitwuzla`` solver. The
checker ``ysmt_props_free_list`` keeps the expected free set from the
registers handed out and the registers freed alone. Every register handed out
must be in that set and must differ from the others of its cycle
(``HandOutOnce``), and the free set of the list (its vector and its candidate
buffer) must equal it in every cycle (``NoneLost``). The harness
``formal/ysmt_free_list_formal.sv`` also asserts that the buffer count is at
most eight and that the buffered registers are distinct, inside the pool and
not in the vector, which makes the induction close at depth 2.

The inputs of the list are free, with the rules that rename keeps at its
ports: no more registers are taken than ``cand_count_o`` offers, a released
register lies in the pool above the pinned register, the releases of one cycle
are distinct, a released or restored register is never free already, no
register is both released and restored in one cycle, and a restore names one
of the 24 checkpoints. The allocation masks are driven freely.

Age guard rule
~~~~~~~~~~~~~~

``age_guard_rule`` proves the choice rule of the age guard for every limit
from 1 to 255 at once. It checks a model of the rule in
``formal/age_guard_rule.sv``, not the RTL, with four threads whose state (not
eligible, eligible above its ROB minimum, or eligible under it) and mode
change freely at every choice. The solver picks the limit in the first cycle
and holds it. The model keeps the passes in a row of every thread under its
ROB minimum, its counted cycles in a row and the rotating pointer, and asserts
the bounds of the interface chapter: at most A + 3 passes in a row and at most
three counted cycles in a row. Two helper invariants, that each pass after a
thread is aged and each counted cycle use up one thread at least as old, make
the induction close at depth 1 (``smtbmc yices``). The task ``cover`` reaches
A + 2 passes under a limit of 3, and three counted cycles under limits of 1
and 4, in steps 5, 4 and 7 of its 16.

The exhaustive search from reset (``dv/unit/rename/age_guard_search.c``),
which gives the longest run for each limit, stays in the unit test
``rename`` (``dv/unit/rename/age_guard.sh``). The assertion
``AgedOldestFirst`` of the dispatch unit checks the RTL against the rule in
every simulation.

Rename and commit clusters
~~~~~~~~~~~~~~~~~~~~~~~~~~

``regs_partition`` and ``retire_order`` check ``ysmt_rename_dispatch`` and
``ysmt_commit_recovery`` connected as in the engine, in
``formal/ysmt_core_formal.sv``, from reset to the stated depth. The reset is
applied in the first cycle only. The harness stands in for the rest of the
engine as follows:

* Front end: any thread may present a group of one to four micro-ops in any
  cycle, with any classes, registers, branch, serializing, WFI and exception
  flags. A WFI is also serializing, ``branch`` is set exactly for
  ``UopBranch``, and pc, instruction, predicted next pc and cause are zero.
  ``regs_partition`` narrows this further, as described below.
* Execution: a completion may arrive on any port in any cycle for an entry
  that is live in its thread's window and not yet complete, at most once per
  entry in a cycle. A mispredict comes only on ALU/BR for a branch, a refetch
  only on LD or STA, and exceptions on any port.
* Scheduler: the issue queues always report their full size free, no wakeup
  bus and no load status is driven, and no store leaves the store queue.
* Registers: dynamic mode with the reset shares. The age limit of the rename
  choice, the interrupts and the park,
  wake, kill and start controls are free inputs in every cycle.

From the timing tables of the interface, the first group of a thread can be
taken in cycle 2 and dispatched at the end of cycle 3. The cover tasks give
the first step (step 0 is the reset cycle) in which each event that moves a
register or a retire group is reached on this harness:

=====================================  ==========================  ====
Cover statement                        Task                        Step
=====================================  ==========================  ====
A commit releases a register           ``regs_partition:reach``    5
(``commit_release_o``)
A mispredict restores a checkpoint     ``regs_partition:reach``    5
(``restore_o``)
A kill is taken (a ``RedirectStop``    ``regs_partition:reach``    5
redirect)
A walk-back step (``walk_o``)          ``regs_partition:walk``     8
Two retire groups of thread 0          ``retire_order:reach``      9
Two retire groups of thread 1          ``retire_order:reach``      9
=====================================  ==========================  ====

The walk-back step has a task of its own because the solver found it alone
in step 8 within a minute, while checked after the other three in one run
it was still open after more than five minutes in two runs. A depth of 9
therefore holds all four register events, and the depth 10 of
``retire_order`` holds two retire groups of each thread. Cover mode also
evaluates the assertions along every trace that it writes, and the partition
held along each of these traces, which is one run through each event and not
a proof.

``regs_partition`` counts the places of every physical register of each
class in every cycle. A register is in exactly one place:

* free in the free list (vector or candidate buffer), or the pinned integer
  register 0;
* mapped in a thread's map table, where a thread whose map is written from a
  checkpoint at the end of the cycle counts with the snapshot being written;
* the destination of a micro-op of the group in R2;
* awaiting release, as the old register of a reorder buffer entry inside its
  thread's window, which ends at the walk pointer while a walk-back is pending,
  of a walk-back step on ``walk_o``, or of a commit release on
  ``commit_release_o``.

The proof reads both rows of the reduced reorder buffer. The checker also
asserts that no row past the rows it reads is owned, which holds trivially
here.

``regs_partition`` is built with ``YSMT_NARROW_FRONT``, which ties off in the
harness the fields of the groups and completions that move no register:

* A micro-op reads no source (both source classes are ``RegNone``), because
  sources only set readiness and poison, and no place of the partition
  depends on them.
* A destination is one of x0 to x3 or f0 to f3 (the upper three bits of
  ``dst`` are zero). Three integer and four FP registers per thread still give
  every collision inside a group of four, and every checkpoint, restore and
  walk-back. The registers mapped to x4 to x31 and f4 to f31 at reset stay in
  the maps, and the proof still checks every one of them.
* The pc, instruction, predicted next pc and cause are zero as in the other
  runs, but tied off instead of held by assumptions.
* A completion takes its thread and sequence number from the reorder buffer
  entry that it names, as the assumptions of the harness require in the other
  runs, and carries no target, cause or destination.

Tied off in the harness, these bits leave the netlist before the solver sees
them. The cover tasks are built the same way, so they show that the four
register events are reached under the same restrictions. The engine is
``smtbmc --nomem yices``, which hands the checkpoint snapshot array to the
solver as registers, and the script runs ``flatten`` and ``opt -full`` after
``prep``.

``retire_order`` keeps per thread the sequence number that its next retired
micro-op must have, starting from 0 after reset. Every retire group must start
at that number, and the number then moves past the slots that retired an
instruction. A trap slot carries the number of the trapping micro-op, and the
micro-op that follows the flush takes that number again, so a trap slot does
not move it. The sequence number of a group is read from the register read
stage of ``ysmt_retire`` one cycle before the retire port. A flush leaves no
gap in this design, because the first micro-op after a flush takes the
boundary and every flush boundary is at or past the head, so the check allows
none.

Run times
~~~~~~~~~

The machine was shared with other builds and layout runs, so the wall-clock
times are well above those of an idle machine. The process time is the CPU
time of the proof as ``sby`` reports it.

==========================  ===========  ============  ===================================
Run                         Wall clock   Process time  Result
==========================  ===========  ============  ===================================
``free_list_int``           357 s        68 s          PASS
``free_list_fp``            358 s        65 s          PASS
``regs_partition:prove``    956 s        230 s         Known failure, ``NOCOVER``
                                                       (the depth-5 bound passed)
``regs_partition:reach``    606 s        152 s         PASS, three covers in step 5
``regs_partition:walk``     628 s        155 s         PASS, the cover in step 8
``retire_order:prove``      328 s        80 s          PASS
``retire_order:reach``      177 s        112 s         PASS, both covers in step 9
``age_guard_rule:prove``    535 s        106 s         PASS
``age_guard_rule:cover``    3 s          0 s           PASS, three covers in steps 4 to 7
==========================  ===========  ============  ===================================

The free-list rows come from ``make formal`` in the last full run of
``.ci/run`` on six cores, beside the other CI targets. The other rows come
from ``bash scripts/formal.sh`` with the named runs, on a machine whose eight
cores were all busy with other builds (load average 18 to 28): the
``regs_partition`` and ``age_guard_rule`` runs together with ``YSMT_JOBS=3``
and ``FORMAL_TIMEOUT=2400``, then the two ``retire_order`` runs one at a time
with ``FORMAL_TIMEOUT=3600``. On that load the Yosys front end of a cluster
run took about ten minutes and step 4 of ``regs_partition:prove`` about five,
and every run stayed under the default limit of 1,200 s, ``regs_partition:prove``
with the least margin. On a nearly idle machine ``age_guard_rule:prove`` took
48 s and the Yosys front end of a cluster run about 95 s. ``make formal`` as a
whole has not been run since the age guard's proof and the narrowed front
end were added. The last one, at a load average of about 28, took 1,260 s of
wall-clock time and exited 0 with 11 runs passed and the depth-4
``regs_partition:prove`` as its one known issue.

``regs_partition:prove`` runs at depth 5 (steps 0 to 4), because deeper runs
do not finish, and it is listed in ``formal/known_failures.list``. Step 4 is
the first step with a dispatched group in the reorder buffer, so the proof
checks the partition through renaming, the squash of an R2 group and the
first reorder buffer entries, but it ends before the first commit release,
restore and kill (step 5) and before the first walk-back step (step 8).
``make formal`` therefore reports it as ``NOCOVER``. The partition of the full
build under commits, restores, walk-backs and kills is checked by its twin
``RegisterPartition`` in every top-level test, not by a proof. These attempts
to go deeper did not finish. The first five were made without the narrowed
front end; the others have it, and their times are wall-clock times at a load
average of 12 to 28 on eight cores:

======================================================  ==================================
Run                                                     Result
======================================================  ==================================
Full reorder buffer, ``bmc`` depth 10, ``yices``        Step 4 undecided after 13 min
Full reorder buffer, ``bmc`` depth 6, ``bitwuzla``      Step 4 undecided after 6 min
Two rows, ``bmc`` depth 10, ``yices``                   Step 4 undecided after 15 min
Two rows, ``bmc`` depth 9, ``abc bmc3``                 Step 4 undecided after 9 min
Two rows, k-induction depth 3, ``yices``                Base case passed, induction step
                                                        undecided after 22 min
Narrowed, ``bmc`` depth 9, ``smtbmc --nomem yices``     Step 4 passed in 47 s, step 5
                                                        undecided after 11 min
Narrowed, ``bmc`` depth 9, ``smtbmc --nomem bitwuzla``  Reached step 4 after 94 s (yices
                                                        35 s), stopped there
Narrowed, ``bmc`` depth 9, ``abc bmc3``                 Step 4 undecided after 2 min
Narrowed, ``bmc`` depth 9, ``btor btormc``              No run, ``btormc`` does not parse
                                                        the model that Yosys writes
Narrowed, three completion ports (ALU0, ALU/BR, LD),    Step 4 passed in 153 s, step 5
``yices``                                               undecided after 4 min
The same, integer registers only                        Step 4 passed in 37 s, step 5
                                                        undecided after 11 min
The same, FP registers only                             Step 4 passed in 22 s, step 5
                                                        undecided after 3 min
The same, integer only, age limit held at 16,           Step 4 passed in 52 s, step 5
unwritten storage starting at zero                      undecided after 9 min
The same, integer only, age limit held at 16, no        Step 5 undecided after 8 min
mispredicts
The same, integer only, age limit held at 16, no        Step 5 undecided after 3 min
mispredicts, exceptions or refetches
As the row with storage at zero, only register 63       Steps 5 and 6 passed in 25 s and
checked                                                 2 min, step 7 undecided after 5 min
As the row with storage at zero, only registers 1 to 3  Step 5 passed in 2.7 min, step 6
checked                                                 undecided after 4 min
As committed (narrowed, ``smtbmc --nomem yices``),      Step 4 passed in 2.6 min, step 5
``bmc`` depth 6                                         undecided after 27 min
The same, FP registers only                             Step 5 undecided after 32 min
As committed, ``abc pdr``                               Undecided after 35 min (frame 4)
======================================================  ==================================

The narrowed front end turned step 4 from undecided into a pass, but no
reduction or engine moved step 5, the first step with a commit release, a
restore and a kill, within reach of the whole property. Step 5 was still
undecided after minutes with only commits left, so the difficulty is not one
of the recovery paths alone. Checking a
slice of the registers helps most: with one register checked, each step took
four to five times the one before, which still puts step 8 far past the time
limit, and the 143 registers would need one run each. An inductive proof
needs invariants that tie the free list to the allocation masks, the
checkpoint snapshots and masks to the map tables, and the reorder buffer
entries to the set of registers awaiting release. An assume-guarantee split,
with the release and restore streams of the commit cluster as constrained
inputs of the register cluster, has not been tried.

``retire_order`` passed with a limit of 3,600 s. The default limit of one run
is 1,200 s, so that the cluster proofs finish on a shared machine. A run of
``retire_order`` at depth 12 checked steps 0 to 10 without a failure before
its 900 s limit stopped it.
``free_list_int`` passed at depth 2 with ``bitwuzla``, and the same proof with
``yices`` at depth 3 or depth 1 and with ``abc pdr`` did not finish within
300 s to 400 s, so the engine and depth of the two free-list proofs are chosen
for their run time.

With the twins bound, these top-level tests passed with ``bash
dv/scripts/run_top.sh`` in the full build: ``traps_mispredict``,
``back_to_back_mispredict_cp``, ``back_to_back_mispredict_nocp``,
``double_write_mispredict_slot2``, ``checkpoint_exhaustion``,
``mt4_traps_walker``, ``mt_kill_start``, ``mt_park_wake``,
``reset_mid_mispredicts`` and ``last_free_registers``. The other tests have not
been run with the twins yet.

Schedule and share proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The proofs of the schedule cluster and of the shares run in ``make formal`` on
the two-thread build (``YSMT_NUM_THREADS=2``, ``YSMT_INT_SPARE=8``,
``YSMT_FP_SPARE=8``) and each is an unbounded proof by k-induction of depth 2
(SymbiYosys, engine ``smtbmc bitwuzla``). The RTL is read with ``read_slang
-D SYNTHESIS``, so the RTL's own concurrent assertions are left out of the
proofs and run only in simulation.

The three queue proofs check one memory queue (``ysmt_issue_queue`` with
``Queue = QueueMq``) reduced from 32 to 6 entries, together with the issue
registers (``ysmt_issue_stage``) and the replay unit (``ysmt_replay``), wired
as in ``ysmt_schedule``. The memory queue is the one that holds loads until
their status is applied and returns a conflicting load to ready, so it has
every way in which an entry can leave or wait again. The other ports of the
issue registers are idle, and the wakeup buses are free inputs, so any tag
and any poison can arrive in any cycle. The harness
``formal/schedule_env.sv`` states what the neighbors of the cluster promise:

==============================  ==========================================================
Assumption                      Source
==============================  ==========================================================
Reset in the first cycle only   The harness
No group of a thread that is    Rename, see the schedule chapter, Flushes
flushed in the same cycle
Slots fill from slot 0 and      Rename counts ``queue_free_o``, see the schedule chapter,
never pass the free entries     Occupancy outputs
Loads on LD, stores on STA      Rename binds every micro-op to a port of its class
Sequence numbers count up in    The ROB, see Identity of a micro-op. A thread never has
program order per thread and    more than 256 micro-ops in flight
restart at a flush boundary
A status in S+4 for exactly     The LSU, see the schedule chapter, Replay
the loads presented in S+1
==============================  ==========================================================

The two share proofs check ``ysmt_partition`` alone. Their harness
``formal/partition_env.sv`` keeps the occupancy of every thread in the four
queues (written by the R2 group unless its thread is flushed, freed by any
amount the thread holds) and in the two register pools (taken in R1, freed by
any amount). The free entries and the free registers follow from these
counts, so the free lists hand out every free register. A group is taken only
by a running thread and within its allowances. The counts of a cycle without a
group are free, because the partition unit keeps zero counts in an empty R2
stage itself (dispatch asserts ``IdleCountsZero`` for its own side in every
simulation). The mode and the share registers keep their reset-time values and
obey the write rules of Writing shares, the thread states and the miss
throttle change freely. The reorder buffer and the store queue credits are not
part of these proofs.

.. table:: Proofs of the schedule cluster and the shares

   ========================  ==================================================  ==========  ========================
   Proof                     Property                                            Time        SVA twin
   ========================  ==================================================  ==========  ========================
   ``schedule_cone``         An issued entry without the bit of the miss or      15 s        ``SparedNotWaiting``,
                             conflict applied in this cycle is never sent back               ``ReadyKept``,
                             to waiting (the conflicting load itself excepted),              ``DroppedOnlyCone``
                             and a ready source without that bit stays ready.
                             The issue registers drop exactly the micro-ops
                             whose entry carries the bit
   ``issue_queue_conserve``  A dispatched micro-op is written into exactly one   19 s        ``WrittenOnce``,
                             entry and keeps it with its name. It is presented               ``StaysInPlace``,
                             with its own name and at most once until it is                  ``PresentedAsItself``,
                             sent back to waiting, and it leaves only when                   ``PresentedOnce``,
                             killed or after exactly one presentation. No two                ``LeavesIssued``,
                             entries hold the same micro-op                                  ``NoTwin``
   ``issue_queue_progress``  A thread with a request on a port is granted        14 s        ``ThreadGranted``,
                             within ``NumThreads`` cycles, and so is the oldest              ``OldestGranted``
                             request of a thread while it stays the oldest
   ``partition_cap``         The occupancy of a thread, with its groups in R1    26 s        ``CapHeld``
                             and R2, never passes its cap, and the threads
                             together never pass the pool, in every queue and
                             register pool
   ``partition_minimum``     A running thread is allowed in every cycle at       39 s        ``MinimumAllowed``,
                             least what it lacks of its minimum (at most four                ``MinimumsKept``
                             units) of every pool that covers its minimums, and
                             a pool that covers them keeps doing so until the
                             mode, a share or the running threads change. The
                             mode, the shares and the thread states may change
                             in every cycle
   ========================  ==================================================  ==========  ========================

The time column gives the process time that SymbiYosys reports for each
proof, which is the CPU time of Yosys and the solver (``make formal``, 158 s
for the five proofs). It was measured at a load average of about 40 on eight
cores, where the proofs took seven to eleven minutes of wall-clock time each.
On such a load ``partition_minimum`` took longer than 300 s, which is why the
runner's default limit is 1,200 s. ``partition_minimum`` was timed again after
it took the rule of the minimum guarantee, with
``scripts/formal.sh partition_minimum partition_cap`` at a load average of
about 12 (100 s of wall-clock time, and 13 s of process time for
``partition_cap``).

The progress bound is two cycles in the two-thread build. A selected
micro-op is presented in the next cycle, so a thread's oldest ready micro-op
in a queue issues within three cycles while it stays the oldest ready one,
well inside the 32 cycles of the requirements. A divide that waits for its
divider and an entry that the poison mask of a throttled thread or of an
applied miss holds back do not request their port, so they are not ready in
this sense. The same rotation gives four cycles in the four-thread build,
which the twins check in the top-level tests but no proof covers.

The proofs rest on helper invariants that are proved with them: a valid
entry's thread mask matches its thread, its sequence number lies in the last
256 of its thread, the age matrix orders every pair of valid entries of one
thread and no pair of two threads, the free count matches the valid entries,
a valid entry is issued exactly when it was presented once, a thread or
oldest entry passed over holds the select pointer in the next cycle (true
with two threads), the issue register holds the poison of the entry it came
from, and the R2 stage holds zero counts when it is empty.

The twins are concurrent assertions in the checkers ``ysmt_props_issue_queue``,
``ysmt_props_select``, ``ysmt_props_cone`` and ``ysmt_props_partition`` of
``dv/props``. ``dv/props/ysmt_props_schedule_bind.sv`` binds the first three
into every issue queue, every select block and the schedule cluster, and the
partition checker carries its own bind, so they run in every top-level test. They check all entries of the full-size queues
instead of one watched micro-op. ``CapHeld`` allows for share writes and the
miss throttle: occupancy above a cap that held for a cycle must not grow.
``MinimumAllowed`` applies to a running thread in every cycle in which the pool
covers its minimums (interface chapter, "Minimum guarantee"), in both modes
and across share and mode writes, wakes and starts, and for the register pools
it is bounded by the free registers that the free list offers.
``MinimumsKept`` checks, for the reorder buffer as well, that a pool that
covers its minimums keeps doing so until a share or mode write or a thread
that starts running, so that a group admitted past the allocation rule cannot
leave ``MinimumAllowed`` and the share block's minimum check unchecked.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The cluster proofs are bounded, ``retire_order`` at depth 10 and
``regs_partition`` at depth 5 on a two-row reorder buffer with a narrowed
front end. Depth 5 holds none of the commit releases, restores, walk-backs
and kills. Neither proof covers
the issue queues, wakeups, load status, replay or the share registers. The checkpoint snapshots
are checked only when a restore writes them back. The full-size build is
checked only by the twins in the top-level tests.

Gate-level checks
-----------------

Two checks run on the netlist of a ``make synth-engine`` run. They are not part
of CI. ``GATE_SYNTH`` names the run folder (``build/syn/engine`` by default),
so you can check the netlist of any run, for example::

    make gate-sim gate-x GATE_SYNTH=<tree>/build/syn/engine

The size defines of a reduced run (``SYNTH_DEFINES`` of ``make
synth-engine``) are read from its ``synth.ys``, and the testbench is built
with the same defines.

``make gate-sim`` runs ``dv/gate/gate_sim.sh``. It takes the units named in
``GATE_UNITS`` from the netlist (the netlist's top, the whole engine, by
default), flattens each with Yosys onto the cell functions of the ASAP7 Liberty
files, and builds the top-level testbench with these netlists in place of the
RTL of the same units. Each unit's modules are first copied out of the netlist,
so Yosys reads only that unit. Verilator does not read the UDP tables of the
platform's flop models, so the Liberty functions are used instead. After
flattening, the former ports of the inner units are split into single bits, so
that Verilator sees no loop through a bus.

You name a unit in one of two ways:

* By its module (``ysmt_rob``), when the engine has one instance of it. The
  netlist then replaces the RTL file of the module.
* By its instance path below the top (``u_schedule.u_iq0``). Every module of the
  netlist is named after its instance path, so this works for a unit with
  several instances (a free list, a busy table, an issue queue) too. The
  netlist gets a module of its own (``ysmt_gate_iq0``), and a copy of the
  parent's RTL (``rtl/ysmt_schedule.sv``) in the build folder instantiates it
  in place of the RTL module. The other instances stay RTL.

An instance taken by its path also defines ``YSMT_GATE_<NAME>`` (for example
``YSMT_GATE_IQ0`` or ``YSMT_GATE_PARTITION``), which leaves out the checkers
that probe inside it. For a queue that is its cone checker. For the partition
unit it is the testbench's use of the partition checker, so the share model
counts every pool as covered, as after reset, and a test with a drained switch
to static mode fails. A checker bound to a module (``ysmt_props_free_list``,
``ysmt_props_issue_queue``, ``ysmt_props_select``, ``ysmt_props_partition``)
binds only to the RTL instances of that module, so it does not run on a unit at
gate level.

``dv/gate/groups.txt`` lists groups of units with one line per group: its name,
its test, its memory limit in MiB and its units by instance path. With
``GATE_GROUP`` set, ``make gate-sim`` runs that group in
``build/gate/<group>``. ``make gate-groups`` runs every group of the list, or
those named in ``GATE_GROUPS``, one after the other, and writes one line per
group to ``build/gate/groups.txt``. With ``GATE_FLATTEN_JOBS`` above 1 it first
flattens the units of that many groups side by side (``GATE_FLATTEN_ONLY=1``
of the script), each Yosys run under the limit of its group, so you must check
that the limits of the groups flattened together fit the machine. The groups
are then built and run one at a time, reusing the flattened units.

The testbench is built with ``YSMT_GATE_LEVEL`` defined. This leaves out the
cover points of ``ysmt_tb_cover`` and the checkers bound into ``ysmt_engine``
(``ysmt_props_retire`` and both ``ysmt_props_regs``), because they probe units
inside the engine. Checkers bound to a unit that stays RTL still run. The
checker of ``ysmt_partition`` probes its internal signals, so the partition
unit can be taken only by its path (``u_rename_dispatch.u_partition``). The
test runner builds and runs it from random initial state, as every test
(Running the tests), so every flop of the netlist and of the RTL starts from a
random value. One four-thread test runs (``GATE_TEST``, ``mt4_random`` by
default), with the usual checks of the reference model and the comparison with the Spike commit
logs. The report is written to ``report.txt`` in the build folder. It gives the
cells at gate level, the simulated cycles, the Verilator figures, the run
times, and two memory peaks: that of the largest process and the sum over
every process of the build and test, sampled every 5 s.

The memory of a run is limited, because a large netlist can take more than the
machine has. Each Yosys run is started under ``prlimit --as``, and the build
and test are stopped when their summed memory or their run time passes the
limit. A run that is stopped fails with the reason in its report. These
variables change the defaults:

=====================  ============================================================
Variable               Meaning
=====================  ============================================================
``GATE_SYNTH``         Synthesis folder (``build/syn/engine``)
``GATE_GROUP``         Group of ``dv/gate/groups.txt``, which sets the units, the
                       test and the memory limit (none)
``GATE_UNITS``         Units taken at gate level (those of the group, or the
                       netlist's top)
``GATE_TEST``          Test of ``dv/tests/tests.list`` (that of the group, or
                       ``mt4_random``)
``GATE_OUT``           Build folder (``build/gate/<group>``, or
                       ``build/gate/sim``)
``GATE_OPT``           C++ optimization of the testbench (``-O0``)
``GATE_SPLIT``         Verilator's split options (``--output-split 100000
                       --output-split-cfuncs 5000``)
``GATE_MEMORY_LIMIT``  Memory limit in MiB of each Yosys run and of the build
                       and test together (that of the group, or 10240)
``GATE_FLATTEN_ONLY``  Stop after flattening when 1 (0)
``GATE_GROUPS``        Groups run by ``make gate-groups`` (every group)
``GATE_FLATTEN_JOBS``  Groups that ``make gate-groups`` flattens side by side (1)
``GATE_UNTIL``         Time of day by which ``make gate-groups`` ends every
                       build, and after which it starts no group (none)
``GATE_LIMIT``         Limit of the build and test in seconds (5400)
``GATE_TIMEOUT``       Limit of the test alone in seconds (3600)
=====================  ============================================================

A flat netlist gives Verilator one very large evaluation function, which the
split options cut into functions of at most 5,000 statements. The C++ is
compiled without optimization, because the compile takes most of a gate-level
run and the test only seconds. ``YSMT_JOBS`` sets the parallel build jobs, as
for ``dv/scripts/run_top.sh``. A flattened unit that is newer than the netlist
is not flattened again.

The register-file macros are modelled in ``dv/gate/ysmt_gate_regfile.v`` from
the pin descriptions of their macro libraries. A row is written on the rising
edge of ``wclk`` under ``wmask_in``, and the row at ``raddr_in`` is read on the
rising edge of ``rclk`` and appears on ``rdata_out`` 218 ps later. The output
holds while ``ren_in`` is low. A read of the row being written returns the old
data, as the behavioural array does, because the library does not say. An
unknown enable or address spoils the rows it can reach and the output.

``make gate-x`` runs ``dv/gate/gate_x.sh``, which compiles the netlist with the
platform's ``*RVT*.v`` and ``empty.v`` cell models and the macro models in
Icarus. Nothing has an initial value, so every flop starts unknown. The harness
``dv/gate/ysmt_gate_reset_tb.v`` drives idle inputs: no group, no completion or
load status, every divider idle, no interrupt and an idle APB. It holds the
reset for eight cycles, releases it a quarter cycle after a rising edge,
samples the outputs in the middle of every cycle for 200 cycles and then reads
every register that software reads, each access held until ``apb_pready_o``
is high. ``apb_pready_o`` must be low in every reset cycle, and
``apb_pslverr_o`` low whenever ``apb_pready_o`` is low. The outputs must meet the rules of the
synthesis chapter (Reset state of the outputs) in every cycle from the first
cycle after the release (``GATE_X_KNOWN_BY``, 0 by default). The harness names
every unknown bit by port and struct field. It takes the field widths from
the thread count and the reorder buffer rows of the netlist, and it fails when
a port is not the width that its fields give.

The report in ``build/gate/x/report.txt`` gives the first cycle from which the
control outputs stayed known, the number of unknown data and status bits and
of those that nothing qualifies in the last idle cycle, and the unknown fields
of that cycle.

With ``GATE_X_GENERIC=1`` the script needs no synthesis run. It maps the RTL of
the tree onto word-level Yosys cells (with the size defines of
``GATE_X_DEFINES``), checks that netlist in the same harness and writes its
report to ``build/gate/x_generic/report.txt``.

Both scripts fail when a tool, the netlist, a cell model, a Liberty file or a
line of a report is missing.

Gate-level results
~~~~~~~~~~~~~~~~~~

The current netlist is that of run I of ``make synth-engine`` (642,983 cells
with 23 macros, met at 3.125 ns before placement at both corners). Its groups
ran with ``make gate-groups`` and its reset check with ``make gate-x``, each
once, on a machine that ran a CI run and an LSU synthesis beside them.

.. table:: Gate-level runs on the run I netlist

   ==================  ========  =========  ==========  ==========  ==========================
   Run                 Cells     Flatten    Build and   Peak        Result
                                            test
   ==================  ========  =========  ==========  ==========  ==========================
   ``control``         79,123    47 s       141 s       5,401 MiB   ``mt4_random`` passed,
                                                                    2,065 cycles, 2,914
                                                                    retire slots
   ``busy_queues``     124,340   56 s       212 s       6,856 MiB   The same
   ``int_free_iq0``    129,503   50 s       282 s       8,688 MiB   The same
   ``map_mq_fp_free``  143,284   55 s       241 s       8,793 MiB   The same
   ``rob``             166,729   59 s       240 s       7,565 MiB   The same
   ``make gate-x``     642,983   None       308 s       7,408 MiB   Passed. Control outputs
                                                                    known from the first cycle
                                                                    of reset, ``apb_pready_o``
                                                                    low through reset, 1,391
                                                                    data bits unknown after
                                                                    200 cycles, each qualified
                                                                    by a valid known low, 59
                                                                    register reads known
   ==================  ========  =========  ==========  ==========  ==========================

The run H results below were the first of the groups, with the instance
table and the memory figures of each build.

The groups of ``dv/gate/groups.txt`` ran on the netlist of run H of ``make
synth-engine``, which has 641,259 cells with 23 macros and meets 3.125 ns
before placement with 97 ps of slack. They were run with this command, on
cores 2 to 7 of a machine shared with other builds (load average 3 to 13):

.. code-block:: sh

   YSMT_JOBS=4 GATE_FLATTEN_JOBS=5 GATE_UNTIL="13:10 UTC" \
     make gate-groups GATE_SYNTH=<tree>/build/syn/engine

The five groups were flattened side by side in 175 to 218 s, each Yosys run in
at most 2,348 MiB (the reorder buffer). The groups were then built and run one
at a time, smallest first. The table gives every unit instance with its cells
in the netlist, the cells of its inner select units and RAMs included.

.. table:: Unit instances of the run H netlist and their groups

   ======================================  ========  ======  ==================
   Instance                                Cells     Macros  Group
   ======================================  ========  ======  ==================
   ``u_commit_recovery.u_rob``             166,480   12      ``rob``
   ``u_rename_dispatch.u_int_free_list``   69,953    0       ``int_free_iq0``
   ``u_schedule.u_iq0``                    59,129    0       ``int_free_iq0``
   ``u_rename_dispatch.u_fp_free_list``    53,351    0       ``map_mq_fp_free``
   ``u_schedule.u_mq``                     45,529    0       ``map_mq_fp_free``
   ``u_rename_dispatch.u_map_table``       43,757    0       ``map_mq_fp_free``
   ``u_rename_dispatch.u_int_busy_table``  36,767    0       ``busy_queues``
   ``u_schedule.u_iq1``                    30,914    0       ``busy_queues``
   ``u_schedule.u_fq``                     29,002    0       ``busy_queues``
   ``u_rename_dispatch.u_fp_busy_table``   28,021    0       ``busy_queues``
   ``u_rename_dispatch.u_rename``          24,407    0       ``control``
   ``u_rename_dispatch.u_partition``       12,191    0       ``control``
   ``u_commit_recovery.u_recovery``        11,620    0       ``control``
   ``u_regs``                              6,731     0       ``control``
   ``u_rename_dispatch.u_dispatch``        5,691     0       ``control``
   ``u_commit_recovery.u_retire``          4,859     0       ``control``
   ``u_schedule.u_replay``                 3,664     0       ``control``
   ``u_schedule.u_issue_stage``            3,049     0       ``control``
   ``u_rename_dispatch.u_checkpoint``      2,854     11      ``control``
   ``u_commit_recovery.u_rob_commit``      1,919     0       ``control``
   ``u_schedule.u_wakeup``                 1,367     0       ``control``
   ``u_rename_dispatch`` (own logic)       4         0       None
   Whole engine                            641,259   23
   ======================================  ========  ======  ==================

The four AND2 cells of ``u_rename_dispatch`` itself are in no unit, so they
have not run at gate level. The other cluster modules and the top hold no cells.

.. table:: Gate-level groups on the run H netlist (``make gate-groups``)

   ==================  ========  ==========  ==========  ==========  ==========================
   Group               Cells     Build and   Verilator   All         ``mt4_random``
                                 test        peak        processes
                                                         peak
   ==================  ========  ==========  ==========  ==========  ==========================
   ``control``         78,352    343 s       2,102 MiB   4,966 MiB   Passed, 2,065 cycles,
                                                                     2,914 retire slots
   ``busy_queues``     124,704   463 s       3,436 MiB   6,339 MiB   Passed, 2,065 cycles,
                                                                     2,914 retire slots
   ``int_free_iq0``    129,082   539 s       3,841 MiB   7,555 MiB   Passed, 2,065 cycles,
                                                                     2,914 retire slots
   ``map_mq_fp_free``  142,637   583 s       4,231 MiB   8,009 MiB   Passed, 2,065 cycles,
                                                                     2,914 retire slots
   ``rob``             166,480   612 s       4,350 MiB   7,735 MiB   Passed, 2,065 cycles,
                                                                     2,914 retire slots
   ==================  ========  ==========  ==========  ==========  ==========================

Each group ran under the memory limit of its line (8,192 MiB for ``control``,
11,264 MiB for the others). The machine as a whole used at most 10,527 MiB
while the groups ran (sampled every 30 s). Every test took 7 to 12 s and
gave the cycle and retire counts of the RTL built with the same options
(``+define+YSMT_GATE_LEVEL``, ``--x-initial unique``, ``-O0`` and
``+verilator+rand+reset+2``), which passed ``mt4_random`` in 2,065 cycles with
2,914 retire slots. Verilator, its C++ compile included, took 332 to 591 s of
each build.

The reorder buffer ran with its twelve ``fakeregfile_64x64`` models, and the
checkpoint with its eleven ``fakeregfile_32x46`` models, so every macro model
has run at gate level. Every unit instance of the netlist has run in place of
its RTL in one four-thread test against Spike, each group in its own build.
The whole netlist has not run in one build.

``mt4_random`` runs ALU, multiply, divide, load, store, FP move and sign
instructions, branches and jumps on four threads with 20 % mispredicts. It has
no load misses or conflicts, so the replay unit replays nothing, and it makes
no share, mode or ``RENAME_AGE`` writes, so the partition unit runs with the
shares from reset. The checkers that a group leaves out are those of the units
it takes (Gate-level checks above), among them the cone checker of every queue
and the partition checker.

Run F
^^^^^

.. table:: Gate-level runs on the run F netlist

   ==================  ============================  ==================================================
   Target              Netlist at gate level         Result
   ==================  ============================  ==================================================
   ``make gate-sim``   Whole engine, 640,768 cells   Not run. Yosys was stopped by the kernel for lack
                                                     of memory at 5.7 GB while it was reading the
                                                     netlist
   ``make gate-sim``   ``ysmt_commit_recovery``,     Not run, see below
                       184,278 cells, 12 macros
   ``make gate-sim``   Nine units, 41,225 cells,     ``mt4_random`` passed, 2,065 cycles, 2,914 retire
                       11 macros                     slots
   ``make gate-x``     Whole engine, 640,768 cells   Passed. The control outputs were known from the
                                                     first cycle of reset. The 1,391 data bits still
                                                     unknown after 200 cycles were all qualified by a
                                                     valid that was known low, and the 59 register
                                                     reads returned known data
   ==================  ============================  ==================================================

Every row comes from one ``make synth-engine`` run (run F of the synthesis
chapter, 640,768 cells with 23 macros), named with ``GATE_SYNTH``. Every
``make gate-sim`` run used ``YSMT_JOBS=2`` on a machine shared with layout runs
and other builds, at a load average of 20 to 40. Icarus compiled the netlist
for ``make gate-x`` in 397 s and simulated it in 481 s, in at most 7,430 MiB.
The synthesis chapter (Reset state of the outputs) names the unknown fields.

The nine units are ``ysmt_recovery``, ``ysmt_retire``, ``ysmt_rob_commit``,
``ysmt_regs``, ``ysmt_dispatch``, ``ysmt_checkpoint``, ``ysmt_issue_stage``,
``ysmt_replay`` and ``ysmt_wakeup``, all taken from the engine netlist in one
run. The rest of the engine was RTL. The test gave the same cycle and retire
counts as the RTL built with the same options. The figures of the run are
below.

.. table:: Gate-level run of the nine units

   ======================================  ==============================
   Figure                                  Value
   ======================================  ==============================
   Flattening (nine Yosys runs)            151 s, at most 192 MiB
   Build and test                          657 s
   Verilator, reading and conversion       212 s, 1,317 MiB
   C++ compile                             401 s
   C++ written by Verilator                90 MB in 30 files
   Test                                    9 s
   Peak memory, largest process            1,317 MiB
   Peak memory, all processes              3,538 MiB
   ======================================  ==============================

The checkpoint's macros (``fakeregfile_32x46``) have run in this test. The
model of ``fakeregfile_64x64`` (the trace RAMs of the reorder buffer) first ran
in the ``rob`` group on the run H netlist.

The commit and recovery cluster (``ysmt_commit_recovery``) holds the reorder
buffer and its trace RAMs. Its flattening took 533 s and at most 3,921 MiB. In
a first run the kernel stopped Verilator for lack of memory at 4.3 GB, when
the shared machine had none left. In a second run with
``GATE_MEMORY_LIMIT=6144``, Verilator took 5,745 MiB and wrote 159 MB of C++
in 12 minutes, and the run was stopped when the first compile jobs brought the
sum to 6,194 MiB. The reorder buffer alone ran on the run H netlist in at
most 7,735 MiB with four compile jobs.

The whole engine does not fit this machine. Scaled from the cluster by cells,
flattening the engine would take about 14 GB in Yosys and building it at least
18 GB in Verilator, which a 24 GB machine shared with layout runs cannot give.
A reduced synthesis with eight spare registers of each class was started and
stopped before it finished, because it shrinks only the free lists and busy
tables, which hold 188,257 cells. Even without them 452,511 cells would remain,
about 10 GB in Yosys and 13 GB in Verilator.

Coverage
--------

``make coverage`` runs the unit testbenches, the top-level tests and the LSU
tests as ``make test`` does, on models that Verilator builds with line and branch
coverage of the RTL and with the cover points of the testbench
(``--coverage-line --coverage-user``). Its test verdicts are those of
``make test``, with the same known failures, so the suites need not run twice.
Each run writes its own data file into ``build/coverage/data``.
``dv/coverage/report.py`` then merges the data files with
``verilator_coverage`` into ``build/coverage/merged.dat``, the lcov file
``merged.info`` and annotated sources in ``build/coverage/annotated``, and
writes ``build/coverage/report.txt``. The report holds the table of units, the cover
points with their counts, and every line of the RTL with a line or branch point
that was not hit.

The suites can also run apart, for example side by side in CI, followed by
the report::

   make coverage-unit
   make coverage-top
   make coverage-lsu
   make coverage-report

The build scripts take the coverage build from ``YSMT_COVERAGE=1``, which
the coverage targets set. The top-level testbench is then built into
``build/coverage/top``, so a plain build in ``build/top`` is never mistaken for
an instrumented one.

=======================  =========================================================
Variable                 Meaning
=======================  =========================================================
``COVERAGE_MIN``         Target of the line and of the branch total, in percent (90)
``COVERAGE_ENFORCE``     ``0`` prints the verdict of the target without failing on
                         it (1)
=======================  =========================================================

A line point of Verilator is a block of statements, such as an ``always`` body,
an ``if`` or ``else`` arm or a ``case`` item, and it is reported at its first
line. The branch points are the two arms of every ``if`` and conditional
operator that ``verilator_coverage`` writes into the lcov file. The target is
90% of the line points and 90% of the branch points of the engine's RTL in
``rtl/``, each counted on its own over the whole engine. The testbenches are left out by
``dv/coverage/coverage.vlt``. The target fails when either total is below 90%.
It also fails when a test fails, when a run leaves no data file, when a line of
the data cannot be parsed and when a cover point is not reached by its test.

The report treats the load-store unit as a block of its own. The lines and
branches of ``rtl/lsu/`` are counted in a table of their own, and their totals
must reach the same 90%, so the engine's figures cannot cover a gap in the LSU.
Its cover points are the labelled cover properties of ``dv/lsu/``, each named
with its test in ``dv/lsu/cover_points.txt``, and its known failures are
listed in ``dv/lsu/known_failures.list``. Both lists have the format of the
engine's. The LSU's data files are ``build/coverage/data/lsu_<test>.dat``. A
block without data, or with a missing or unreadable list, is reported as not
measured and fails the report, while the other block is still reported.

``dv/coverage/exclusions.txt`` lists the lines of both blocks that are left
out, one per line with the text that must stand on that line and the reason.
The report fails when the text no longer matches, so an edit of the RTL cannot
move an exclusion to another line. A line is only excluded when a correct design can never reach
it, such as code that computes a flag for an assertion. A line that no test
reaches needs a test instead.

The cover points of the test plan are cover properties of ``ysmt_tb_cover``,
which the top level instantiates. They observe the engine ports and, where the
event is internal, the dispatch unit, the recovery unit and the IQ1 select
through hierarchical references. The share cover points follow the counters of
the share block. ``dv/coverage/cover_points.txt`` names the test that must
reach each point, and the report prints every count, the number of tests that
reached it, and the count in the named test. The report fails when a point is
not reached by its named test, unless that test is listed in
``dv/tests/known_failures.list`` with a missed cover point as its expected
verdict. Such a point is then printed as a known issue beside the failure of
its test.

.. table:: Cover points

   ========================================  ====================================================
   Cover point                               Event
   ========================================  ====================================================
   ``mispredict_r1_r2``                      A mispredict taken while R1 and R2 both hold a group
                                             of the branch's thread
   ``mispredict_no_checkpoint_walker_idle``  A mispredict on a branch without a checkpoint, no
                                             walk pending
   ``mispredict_no_checkpoint_walker_busy``  The same with a walk pending
   ``full_flush_after_store_commit``         A full flush of a thread one cycle after a store of
                                             that thread retired
   ``completion_and_flush``                  A completion in the cycle in which a flush kills it
   ``load_status_killed``                    A load status for a load that a flush killed since
                                             its issue
   ``commit_and_mispredict``                 A retirement and a mispredict taken of one thread in
                                             one cycle
   ``mispredict_older_second``               A mispredict taken on a branch older than the last
                                             mispredict of its thread, within 64 cycles and with
                                             no full flush between them
   ``cut_rob``, ``cut_int_regs``,            The R1 group cut at its first left-out micro-op by
   ``cut_fp_regs``, ``cut_store_credits``,   the reorder buffer allowance, the integer and FP
   ``cut_iq0``, ``cut_iq1``, ``cut_mq``,     register allowances, the store credits, each issue
   ``cut_fq``, ``cut_second_branch``,        queue, a second branch and a serializing micro-op
   ``cut_serialize``
   ``int_regs_at_cap``, ``fp_regs_at_cap``   A thread at its cap of integer or FP registers
   ``int_pool_full``                         The integer registers in flight, summed from
                                             ``status_o``, equal to the pool
   ``divide_beside_multiply``                A divide selected at IQ1 while a multiply is on the
                                             MDU issue port
   ``redirect_mispredict``, ``_trap``,       Each redirect kind
   ``_refetch``, ``_stop``, ``_resume``
   ``reset_full_pipeline``                   A reset while R1, R2, an issue port and the reorder
                                             buffer hold micro-ops
   ``share_lent_wake``,                      The share block's cover points
   ``share_double_flush_last_reg``,
   ``share_checkpoint_exhaustion``,
   ``share_miss_throttle``,
   ``share_above_lowered_cap``,
   ``share_age_write_aged``,
   ``share_static_aged``
   ``static_drained_switch``                 Every thread renamed after static mode was turned on
                                             with every thread parked and drained, with every pool
                                             covering its minimums in every cycle from the
                                             ``MODE`` write on
   ``resume_after_stop``                     A ``RedirectResume`` of a thread within 32 cycles
                                             of its stop flush
   ``resume_parked``                         A thread parked after its ``RedirectResume`` without
                                             having taken a micro-op since
   ``full_window_interrupt``,                A full flush with ``RedirectTrap`` or
   ``full_window_kill``                      ``RedirectStop`` of a thread whose ``rob_count``
                                             reads 256
   ========================================  ====================================================

Coverage figures
~~~~~~~~~~~~~~~~

The last coverage run passed every unit testbench and 110 of the 114
top-level tests, with the four listed known failures. Its unit data come from
the last full run of ``.ci/run`` and its top-level data from
``make coverage-top`` run again after a merge had dropped the cover module
from the testbench, followed by ``make coverage-report``. Lines reached 99.7%
and branches 99.5%, so the target is met, and no unit is below 90%.

.. table:: Line and branch coverage of the RTL (``make coverage``)

   ===========================  ===================  ===================  ========
   Unit                         Lines                Branches             Excluded
   ===========================  ===================  ===================  ========
   ``ysmt_busy_table.sv``       31/31 (100.0%)       38/38 (100.0%)       0
   ``ysmt_checkpoint.sv``       35/36 (97.2%)        40/41 (97.6%)        0
   ``ysmt_commit_recovery.sv``  12/12 (100.0%)       12/12 (100.0%)       2
   ``ysmt_dispatch.sv``         333/334 (99.7%)      378/380 (99.5%)      0
   ``ysmt_engine.sv``           18/18 (100.0%)       2/2 (100.0%)         0
   ``ysmt_free_list.sv``        119/119 (100.0%)     140/140 (100.0%)     7
   ``ysmt_issue_queue.sv``      263/263 (100.0%)     296/296 (100.0%)     0
   ``ysmt_issue_stage.sv``      25/25 (100.0%)       32/32 (100.0%)       0
   ``ysmt_map_table.sv``        31/31 (100.0%)       44/44 (100.0%)       0
   ``ysmt_partition.sv``        181/181 (100.0%)     210/212 (99.1%)      0
   ``ysmt_pkg.sv``              no points            no points            0
   ``ysmt_ram_1r1w.sv``         6/6 (100.0%)         8/8 (100.0%)         0
   ``ysmt_recovery.sv``         275/275 (100.0%)     305/305 (100.0%)     10
   ``ysmt_regs.sv``             114/115 (99.1%)      133/134 (99.3%)      0
   ``ysmt_rename.sv``           200/200 (100.0%)     227/227 (100.0%)     0
   ``ysmt_rename_dispatch.sv``  30/30 (100.0%)       37/37 (100.0%)       0
   ``ysmt_replay.sv``           98/99 (99.0%)        111/114 (97.4%)      0
   ``ysmt_retire.sv``           93/93 (100.0%)       110/110 (100.0%)     0
   ``ysmt_rob.sv``              292/292 (100.0%)     322/322 (100.0%)     5
   ``ysmt_rob_commit.sv``       146/147 (99.3%)      172/175 (98.3%)      0
   ``ysmt_schedule.sv``         7/7 (100.0%)         7/7 (100.0%)         0
   ``ysmt_select.sv``           28/28 (100.0%)       31/31 (100.0%)       0
   ``ysmt_wakeup.sv``           57/59 (96.6%)        60/62 (96.8%)        0
   Total                        2394/2401 (99.7%)    2715/2729 (99.5%)
   ===========================  ===================  ===================  ========

The lines not hit are the ``default`` arms of ``uop_port`` in
``ysmt_dispatch.sv`` and of the address decode in ``ysmt_regs.sv``, the
saturation of the replay counters in ``ysmt_replay.sv`` and of the pass counter
in ``ysmt_rob_commit.sv``, the clamp of the commit room in
``ysmt_rob_commit.sv``, one arm each of the register allowances in
``ysmt_partition.sv`` and two flush arms of the delay lines in
``ysmt_wakeup.sv``. The ``AllCheckpointsUsed`` cover property of
``ysmt_checkpoint.sv`` is written as a line by ``verilator_coverage`` and was
not reached either. None of these lines is excluded, none was examined for
reachability, and no test was added for them.

.. table:: Cover point counts (``make coverage``)

   ========================================  =======  =====  ==================================  ======
   Cover point                               Count    Tests  Named test                          In it
   ========================================  =======  =====  ==================================  ======
   ``commit_and_mispredict``                   12427    101  ``mispredict_long_run``                 89
   ``completion_and_flush``                      263      1  ``data_loops_cpl_in_flush``            263
   ``cut_fp_regs``                               372     16  ``share_small_caps_mt4``                39
   ``cut_fq``                                  10054    114  ``mt_eligibility_fq``                 3830
   ``cut_int_regs``                            13931     30  ``last_free_registers``                  4
   ``cut_iq0``                                 15678     91  ``share_small_caps_mt4``               151
   ``cut_iq1``                                  2654     33  ``div_behind_mul``                      47
   ``cut_mq``                                   3101     46  ``share_small_caps_mt4``               130
   ``cut_rob``                                    97      6  ``share_small_caps_mt4``                63
   ``cut_second_branch``                       21130     63  ``checkpoint_exhaustion``              321
   ``cut_serialize``                            9222    114  ``serial_commit_wait_dynamic``        1606
   ``cut_store_credits``                          32      4  ``store_stream_credits``                17
   ``divide_beside_multiply``                    785     53  ``mt4_muldiv``                          14
   ``fp_regs_at_cap``                           6952     15  ``share_small_caps_mt4``               186
   ``full_flush_after_store_commit``             329      5  ``store_then_full_flush``                5
   ``int_pool_full``                           16320      5  ``share_double_flush_refetch``         752
   ``int_regs_at_cap``                         86071     29  ``share_double_flush_refetch``       13822
   ``load_status_killed``                       6175     74  ``replay_killed_status``                 4
   ``mispredict_no_checkpoint_walker_busy``       26      3  ``walk_moved_restore``                   2
   ``mispredict_no_checkpoint_walker_idle``      151      9  ``head_mispredict_nocp``                 4
   ``mispredict_older_second``                   476     42  ``mispredict_long_run_s12``             32
   ``mispredict_r1_r2``                         4013     81  ``back_to_back_mispredict_cp``         320
   ``redirect_mispredict``                    111260    109  ``data_loops_mispredict``              318
   ``redirect_refetch``                          607      8  ``share_double_flush_refetch``         295
   ``redirect_resume``                             1      1  ``mt_kill_start``                        1
   ``redirect_stop``                               1      1  ``mt_kill_start``                        1
   ``redirect_trap``                             615     14  ``traps``                                6
   ``reset_full_pipeline``                         4      4  ``reset_mid_traffic``                    1
   ``share_above_lowered_cap``                  7843     25  ``share_limits_applied``               285
   ``share_checkpoint_exhaustion``                16      2  ``share_checkpoint_exhaustion``         15
   ``share_double_flush_last_reg``                 9      2  ``share_double_flush_refetch``           4
   ``share_lent_wake``                             1      1  ``share_lent_wake``                      1
   ``share_miss_throttle``                     92953     27  ``fairness_missing_dynamic``         19665
   ========================================  =======  =====  ==================================  ======

``static_drained_switch`` came after that run and has no count in it. Its named
test reaches it in a plain run of ``dv/scripts/run_top.sh``.

In the last run every cover point but ``share_static_aged`` was reached by its
named test. That point is reached only by ``age_guard_static_switch_shares``,
which then stopped on a property (it passes since ``MinimumAllowed`` took the
rule of the minimum guarantee), and its named test
``age_guard_static_switch`` is a listed known failure. The two that were missing at
first are reached by ``data_loops_cpl_in_flush``, in which the execution model
presents the completions of micro-ops that the flush of the same cycle kills
(``+cpl_in_flush``), as the interface allows in F, and by
``walk_moved_restore``, whose older mispredicts without a checkpoint come while
a walk is pending.

The cost of the instrumentation was measured on the reorder buffer test, whose
nine runs took 60.2 s of CPU time instrumented and 54.0 s plain, 11% more, as
the simulation reports of ``bash scripts/unit.sh rob`` give them with and
without ``YSMT_COVERAGE=1``. The 103 instrumented top-level tests took 178 s
of simulation CPU time together, so the build of the testbench dominates that
suite. Wall-clock times of the suites could not be
compared on this machine, because the load of other builds (a load average of
20 to 70 on eight cores) stretched the instrumented build of the top-level
testbench to more than an hour. The wall-clock cost is to be measured on an
idle machine.

Walker and store cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model counts these cover points from the ports, and a test that
names one in ``+tlm_cover`` fails when it is never reached. A name it does not
know fails the test too.

* ``walk_moved``, a walk-back moved by a second flush of its thread, with D
  checked exactly.
* ``walk_restore_pause``, a walk-back ended by the restore of an older
  mispredict whose branch holds a checkpoint for certain, so the walker paused
  the thread in the cycle the restore was decided.
* ``walk_dropped_restore_pause``, a walk-back paused in the cycle of a
  mispredict with a checkpoint that a head event of the same cycle dropped,
  counted in an exact D.
* ``walker_pick_cancelled``, a walker pick that a restore cancels: either a
  cycle counted as ``walker_pick_cancelled_waiting``, or a walk-back ended by a
  restore decided in F+1 of its flush, when the idle walker picks the thread,
  with no other thread's walk-back outstanding.
* ``walker_pick_cancelled_waiting``, a cycle of a thread's walker delay in
  which the walker served no thread, a restore decided in that cycle ended
  another thread's walk-back, and the walker stepped a third thread in the
  cycle before. The walker therefore picked the restored thread while the
  first one waited. The restored thread is not counted as served in the cycle
  of its restore and the next, because the walker steps it in neither.
* ``truncated_row_taken``, a walk-back whose truncation released at least one
  row, after which the threads hold all 64 rows within two cycles of the
  release. The rows are counted from sequence numbers, with the heads from the
  retire port, which are two cycles late.
* ``store_flush_next``, a full flush three cycles after the commit of a store
  of its thread, the earliest that the recovery timing allows.
* ``store_flush_before_retire``, a full flush within two cycles of the commit
  of a store, before the store appears on the retire port.
* ``static_checkpoint_limit``, a branch that gets no checkpoint because its
  thread holds the static limit of checkpoints for certain, while fewer than
  eight are held by it and fewer than 24 in all.

A head event or kill is chosen at the earliest in the cycle after the commit
choice of the entries older than it, and its flush follows three cycles after
the choice. A full flush of a thread therefore comes three cycles after the
commit of its youngest committed store at the earliest, which is the cycle
after that store's retire slot, and ``store_flush_before_retire`` cannot be
reached while the engine keeps the recovery timing of the interface chapter.
``store_flush_close`` reaches ``store_flush_next`` and would report the other.

.. table:: Walker cover points of these tests in ``make test``, run alone

   =========================================  ==========================================================
   Test                                       Cover points reached
   =========================================  ==========================================================
   ``walk_moved_restore``                     ``walk_moved`` 12 (largest D 1), ``walk_restore_pause``
                                              30, ``walk_dropped_restore_pause`` 2,
                                              ``walker_pick_cancelled`` 2, no status count difference
   ``walk_moved_three``                       ``walk_moved`` 1, walker delay up to 7 cycles, but
                                              ``walker_pick_cancelled`` 0, so the test fails and is a
                                              known issue
   ``walker_pick_cancelled_waiting``          ``walker_pick_cancelled_waiting`` 1 (cycle 535: thread 0
                                              takes its last step in 534, thread 1 is picked in 535 and
                                              its restore is decided then, thread 2 waits),
                                              ``walker_pick_cancelled`` 3, walker delay up to 12 cycles,
                                              no status count difference
   ``walker_pick_cancelled_waiting_short``    ``walker_pick_cancelled_waiting`` 1 (cycle 3954),
                                              ``walker_pick_cancelled`` 3, walker delay up to 10 cycles,
                                              no status count difference
   ``walk_truncated_row``                     ``truncated_row_taken`` 4 (up to 19 rows behind one
                                              truncation), ``walk_moved`` 4, ``walk_restore_pause`` 9,
                                              ``walk_dropped_restore_pause`` 1
   ``store_flush_close``                      ``store_flush_next`` 40, ``store_flush_before_retire`` 0
   =========================================  ==========================================================

In every moved walk-back of these runs D was zero, or one where a head event
dropped a restore of the same thread in the walk-back, which is the pause the
interface chapter gives.


What is not covered yet
-----------------------

The share block checks caps exactly, but the minimums only as a bound on the
wait of a thread, because the allocation rule counts groups in R1 and R2 and
units freed in the previous cycle that ``status_o`` does not show yet. Its ROB
occupancy is a lower bound, the rows that ``rob_count`` entries need. It checks
the miss throttle only in one direction, so a throttle that stays on too long
or ignores its 16-cycle hold is not caught. The two double-flush share tests
``share_double_flush_last_reg`` and ``share_double_flush_last_reg_s24`` do not
reach their cover point, because of their stimulus timing: in each of their
three cycles with two flushes a third thread takes a group, but the integer
registers in flight are 6 to 70 below the pool. The share block prints these
cycles. The refetch tests reach the point on the same engine. The walker's
round-robin order in static mode is not measured apart. A walker pick that a
restore cancels is reached only with the walker idle (``walk_moved_restore``),
never while a third thread waits, so no walker delay has yet counted such a
cycle, and ``walk_moved_three`` fails its cover point. The register counts of a
moved walk-back are checked against a range only. No test measures how long a thread's micro-ops wait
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
A thread under its ROB minimum but above another minimum is not checked.
``age_guard_limit_writes`` and the static switch tests write ``RENAME_AGE``
and ``MODE`` in mid-traffic. They time each write from the share block's runs
of passes, which are a lower bound of the engine's ages, so a switch that
falls while a thread is aged is reached by chance and counted, not forced.
After a write that turns static mode
on, the minimum check allows three more passes until every thread has been
renamed or has been ineligible, so in those cycles a wrong static choice is
caught only by the age guard's bound. The rename cluster test models the guard in its reference of the thread
choice, with the reset ROB minimum of every thread and limits of 0, 1, 16 and
255, and of 2 in static mode.

The reference of the thread choice in the rename cluster test does not model
the allowances. In the random cases it takes the eligible threads from the
unit once they meet the conditions it knows, so an allowance that wrongly
blocks a thread is not caught there. It checks neither the wait of up to three
cycles after a group was cut short nor the eligibility guess after a whole
group was taken.
