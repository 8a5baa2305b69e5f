Load-store unit verification
============================

The load-store unit (LSU) is verified alone, at its top ``ysmt_lsu``, by one
SystemVerilog testbench in ``dv/lsu/tb``. The testbench models the core and the
data cache, and one transaction-level reference model checks every output of the
block. The models and the tests were written from the interface chapter and the
ordering chapter of the LSU, without reading the RTL. Expected values come from
the reference model, never from the design.

Testbench
---------

The top ``ysmt_lsu_tb_top`` instantiates the block with its default memory
range and runs one loop per clock cycle. Just after the rising edge it drives
every input of the cycle, and at the falling edge it samples every output,
checks it and decides the inputs of the next cycle. Because the answer of the
cache comes in the cycle after the request, the cache model answers from the
requests it sampled in the previous cycle, and no input depends on an output of
its own cycle.

.. table:: Files

   ================================  ==============================================================
   File                              Content
   ================================  ==============================================================
   ``ysmt_lsu_tb_pkg.sv``            Random numbers, access kinds, instruction encoding, result
                                     format
   ``ysmt_lsu_tb_op.svh``            One memory micro-op: program content, life in the core, the
                                     reference model's view
   ``ysmt_lsu_tb_core.svh``          Core model of the four threads, and the checks of the
                                     core-side ports
   ``ysmt_lsu_tb_cache.svh``         Data cache model with memory, lines, fills, invalidations and
                                     an external writer
   ``ysmt_lsu_tb_ref.svh``           Reference model: load values, read coherence, fences, writes
                                     and releases
   ``ysmt_lsu_tb_directed.svh``      Directed scenes: programs, placed cycles, situations and
                                     expected outcomes
   ``ysmt_lsu_tb_top.sv``            Cycle loop, resets, litmus tests, target figures, cover points
   ================================  ==============================================================

Core model
~~~~~~~~~~

Each thread runs a program of loads (``LB`` to ``LWU``, ``FLW``, ``FLD``),
stores (``SB`` to ``SD``, ``FSW``, ``FSD``) and fences. Addresses fall in a small
window so that accesses alias often: most fall in the first 32 bytes of one
line, some in the next line, and the rest spread over 16 other lines. Every
store writes data whose bytes are unique in their lane of the word among the
last 256 stores of its thread, so a wrong merge shows in the data of a write. The
program is generated as it is dispatched, so a mispredict replaces the killed
part with another path, while a refetch or a trap runs the same instructions
again. A pattern plusarg replaces the random mix by a fixed access pattern, and
``+only=KIND`` (a kind such as ``sb`` or ``flw``, or ``load``, ``store`` or
``fence``) restricts the random mix to one kind to localize a failure.

The core behaves as the interface chapter requires of it:

* It dispatches one thread per cycle, one to four micro-ops in program order,
  with ``seq`` rising by one to three, and only while it holds a credit for
  each. It takes back the credits of killed entries at a flush and the others
  from ``release_o``, usable in the next cycle.
* It presents a load or store from the cycle after its dispatch, once a random
  operand delay has passed, picking among the ready ones at random, so they
  reach the block out of order. A load answered ``LoadConflict`` is presented
  again. No load is presented in the second cycle after ``slot_req_o``.
* It commits in order, one thread per cycle and up to four loads and four stores
  and fences, every micro-op that has completed without exception or refetch
  (fences from the cycle after their dispatch).
* A micro-op with an exception at the head of its thread causes a trap flush,
  and the program goes on after it. A micro-op with ``refetch`` at the head
  empties the thread by a flush and runs again from itself.
* Mispredicts flush at random points, sometimes with ``all`` set, and can meet a
  commit, a presentation, a dispatch of the same thread or another thread's
  flush in the same cycle.

Cache model
~~~~~~~~~~~

The cache model holds the one copy of memory and follows the cache contract of
the interface chapter. It answers every request in the next cycle. A read
returns memory as at the start of its cycle, and a write answered
``CacheDone`` changes memory at the end of its cycle. Every ``CacheMiss`` and
``CacheBusy`` answer is followed by a fill of the line. Lines leave the cache by
eviction, by a miss chosen at a read (the line is then invalidated), and by the
external writer, which writes one to eight bytes in the window and invalidates
the line in the same cycle.

.. table:: Cache plusargs (default in parentheses)

   ==========================================  ================================================
   Plusarg                                     Meaning
   ==========================================  ================================================
   ``+miss_pct`` (5), ``+busy_pct`` (2),        Percent of reads answered miss (with an
   ``+conflict_pct`` (3),                       eviction), busy, conflict or error. A read of a
   ``+read_error_pct`` (0)                      line not present misses
   ``+write_miss_pct`` (3),                     Percent of writes answered miss, busy, conflict
   ``+write_busy_pct`` (2),                     or error
   ``+write_conflict_pct`` (3),
   ``+write_error_pct`` (0)
   ``+miss_min``, ``+miss_max`` (4, 30)         Cycles from a miss answer to the fill
   ``+busy_min``, ``+busy_max`` (1, 8)          Cycles from a busy answer to a fill
   ``+evict_permille`` (10)                     Evictions per thousand cycles
   ``+external_permille`` (10)                  External writes per thousand cycles
   ``+cold`` (0)                                Start with no line present
   ==========================================  ================================================

Reference model
~~~~~~~~~~~~~~~

The reference model sees the transfers at the ports and the programs of the
threads. The global memory order is the order of the writes that the cache
model performs, including the external writer's. A load is placed in it at its
cache read, in the cycle before its completion.

.. table:: Checks

   ===========================  ==================================================================
   Check                        Rule
   ===========================  ==================================================================
   Status                       Exactly one status in A+2 for every load presented, also when it
                                is killed. For a live load it is the status that the outcome table
                                gives from the state at the start of its M: an older fence not
                                passed, careful mode with an older store not presented or an older
                                load not completed, the youngest overlapping older store not
                                performed, or else the cache answer
   Completions                  A load completion in A+2 with every ``LoadHit`` of a live load,
                                a late completion only for a parked live load, a store completion
                                in A+2 for every live store, nothing for a killed micro-op from its
                                flush cycle on. Fields as presented, data 0 and no refetch with an
                                exception, cause 0 without one
   Exceptions                   Causes 4 and 6 for misaligned accesses, 5 and 7 outside
                                [``MemBase``, ``MemLimit``) on the 64-bit sum, cause 5 only after
                                a read answered error, no cache read by a faulting load
   Load value                   Each byte of a committed load comes from the youngest older store
                                of its thread that was not performed before the load's read, or
                                else from memory as at the start of the read cycle. The result is
                                extended or NaN-boxed as the instruction gives
   Read coherence               Two committed loads of one thread on a byte, with no store of the
                                thread to it between them, never see writes in reverse
                                coherence order
   Fences                       A load younger than a fence reads no earlier than the fence's
                                commit and after every older store's write. A store younger than
                                a fence is not written before
   Writes                       Every write carries the oldest committed unperformed store of its
                                thread in its word, merged with the contiguous run of stores to
                                the word committed after it, with the youngest byte winning. A
                                fence, a store to another word or a store not yet committed ends
                                the run. No second write of the word before the answer of the
                                first
   Drain                        A write in every cycle that begins with a committed store that
                                is ready: no write of it unanswered, no fill awaited (a miss or
                                busy answer waits for a fill in Q or later, a conflict until
                                Q+2), every older fence passed and every older store of its word
                                performed
   No forwarding between        Follows from the load-value check, which takes bytes only from
   threads                      memory and from the load's own thread
   Releases                     ``release_o.loads`` equals the loads committed in the cycle
                                before. Stores and fences are released in program order, only
                                once performed or passed, and every credit is back at the end
   Careful mode                 ``careful_o`` rises only in the cycle after a refetch report and
                                stays high until the recorded micro-op (the oldest reported) is
                                killed and the first load or store dispatched after that flush
                                has completed without refetch, with data or an exception. It is
                                low in the cycle after that
   Write errors                 ``write_error_o`` is high in Q+2 for exactly the writes answered
                                error in Q+1
   Slot requests                At most one ``slot_req_o`` in any eight cycles
   Reset                        Every output idle while ``rst_ni`` is low, with random values on
                                every input
   ===========================  ==================================================================

A test ends with ``PASS NAME`` when every thread has committed its program,
every store is released and every credit is back. It fails at the first ten
errors, at a block assertion, and by its watchdogs: no commit for
``+watchdog`` cycles (3,000) or ``+max_cycles`` reached (200,000).

Tests
-----

Every test runs on a fixed seed, listed with its plusargs in
``dv/lsu/tests.list``.

.. table:: Tests

   ================================  ====================================================================
   Test                              What it checks
   ================================  ====================================================================
   ``random_mix``, ``_s2``           Random programs on four threads, with cache answers of every kind
   ``random_fences``                 One micro-op in five a fence
   ``random_mispredicts``            Many mispredict flushes, a quarter with ``all`` set
   ``random_one_thread``             One thread, so its queues fill and wrap
   ``random_aliasing``               Nearly every access on one line, with external writes
   ``random_long_delays``            Long operand delays, so the queues fill
   ``random_cold_cache``             Every line missing at first, long miss latencies
   ``random_only_sb``, ``_flw``      One access kind only
   ``random_seq_wrap``               Long programs, so sequence numbers wrap
   ``litmus_*``                      Litmus tests, below
   ``l1_careful_load_before_store``  Review finding L1: a load that always reaches M before an older
                                     aliasing store whose address waits about 30 cycles (a divide),
                                     so every pair is refetched; the thread completes
   ``l2_fence_careful_clear_in_m``   L2: fences, and careful mode, with the clearing event (fence
                                     passing, older store presented, older load completing) in a
                                     load's M cycle
   ``l3_corr_older_miss_write``      L3: two loads of one word, the older one missing and late,
                                     while another thread writes the word
   ``l4_write_request_vs_read_m``    L4: another thread's writes to the line one cycle before, in and
                                     one cycle after a load's read
   ``l5_refetch_young_mispredict``   L5: a refetch report followed by a younger mispredict before the
                                     refetch flush; careful mode must hold
   ``l6_write_error_parked_load``    L6: write errors under traffic, with loads parked on a partial
                                     overlap with the failing byte stores
   ``l7_isolation_parked_loads``     L7: one thread with many parked loads against one that presents a
                                     load every cycle
   ``l8_drain_subword``,             L8: drain throughput with byte stores into one word and with
   ``l8_drain_sequential``           sequential 8-byte stores
   ``drain_round_robin``             Four threads of sequential 8-byte stores with write retries,
                                     checked for the drain's round-robin order (below)
   ``err_misaligned``                Misaligned loads and stores, trap flushes
   ``err_out_of_range``              Accesses below, above and far above the memory range
   ``err_read_error``                Cache read errors
   ``err_write_error``               Cache write errors after commit, under traffic
   ``reset_mid_traffic``             Five resets of the block in traffic, each followed by a dispatch
                                     in the first cycle after reset and a load in the next
   ``target_*``                      Target measurements, below
   ``lsu_order_changed_reading``     Ordering model counterexample: a write of thread 0 requested in
                                     the younger load's M, the older load in M one cycle later. The
                                     older load completes with refetch in its W
   ``lsu_order_snoop_in_m``          The write request in the younger load's M, in its W and in its A;
                                     refetch of the older load in the first position only
   ``lsu_order_fill_write_request``  A fill in the request cycle and in the answer cycle of a write
                                     answered miss. The write goes again in Q+2 with no other fill
   ``lsu_order_double_refetch``      Load, partial store and store in three consecutive cycles, the
                                     load running ahead after each flush. At most three refetch reports
   ``lsu_order_condition_in_m``      A fence that passes and a careful condition that clears in a
                                     parked load's M. The load runs again from W+1
   ``lsu_order_store_load_meet``     A store presented one cycle before, with and one cycle after a
                                     load to its word
   ``lsu_order_careful_park``        In careful mode a load in M in the A cycle of an older store;
                                     one refetch report
   ``lsu_order_careful_mispredict``  A mispredict of the last store after the refetch flush and between
                                     the refetch report and the flush; ``careful_o`` held
   ================================  ====================================================================

The ``lsu_order_*`` tests are the directed tests of the models chapter (Counterexamples and directed
tests), in the directed mode below.

Litmus tests
~~~~~~~~~~~~

A litmus test runs its two small programs on threads 0 and 1 for 300
iterations. Each iteration clears the locations, starts the threads at random
offsets with random operand delays and random cache answers, and waits until
both threads have committed and drained. The outcome is then checked against
the set that RVWMO allows, and the histogram of outcomes is printed. Every
test runs without fences and with a ``fence rw,rw`` between the two accesses of
each thread. The locations ``x`` and ``y`` lie in one line or in two, and the
access size is chosen per iteration.

.. table:: Litmus tests and forbidden outcomes

   ========  ===================================  ===================================  ============================
   Test      Thread 0                             Thread 1                             Forbidden
   ========  ===================================  ===================================  ============================
   ``mp``    x = 1, y = 1                         r1 = y, r2 = x                       r1 = 1, r2 = 0 with fences
   ``sb``    x = 1, r1 = y                        y = 1, r2 = x                        r1 = 0, r2 = 0 with fences
   ``lb``    r1 = x, y = 1                        r2 = y, x = 1                        r1 = 1, r2 = 1 with fences
   ``corr``  x = 1                                r1 = x, r2 = x                       r1 = 1, r2 = 0
   ``cowr``  x = 1, r1 = x                        x = 2                                r1 = 0, or r1 = 2 with x = 1
                                                                                       at the end
   ``coww``  x = 1, x = 2                         r1 = x, r2 = x                       x not 2 at the end, r1 > r2
   ``2p2w``  x = 1, y = 2                         y = 1, x = 2                         x = 1, y = 1 at the end with
                                                                                       fences
   ========  ===================================  ===================================  ============================

Targets
~~~~~~~

Each target test prints the measured figure in a line that begins with
``[lsu_tb] target``. The figures are measured over cycles 300 to 1,300 of the
run, after the queues have filled.

.. table:: Target tests

   ===============================  ==============================================================
   Test                             Target and measurement
   ===============================  ==============================================================
   ``target_load_store_rate``       One load and one store accepted per cycle with all hits: one
                                    thread presents a load and a store in every cycle of the window
   ``l8_drain_sequential``          One write drained per cycle: one thread stores sequential
                                    8-byte words; stores accepted in every cycle, and released per
                                    cycle over the window (less one queue of margin)
   ``l8_drain_subword``             The same with byte stores into one word, drained by merging
   ``target_hit_forward_latency``   Status and hit data in A+2, forwarding included: checked for
                                    every load of every test, and this test makes most loads
                                    forward
   ``l7_isolation_parked_loads``    Parked loads take at most one load-port slot in eight, and no
                                    load of another thread is answered conflict for them
   ``target_progress``              The oldest ready parked load of a thread enters A within 40
                                    cycles of its fill, with a fourth thread presenting a load every
                                    cycle
   ``target_refetch_progress``      A thread refetched again and again, with mispredicts, completes
                                    its program
   ``target_parked_fence_careful``  Loads parked on fences and careful mode of three threads, with a
                                    fourth thread presenting a load every cycle, checked by
                                    ``ParkedLoadProgress``
   ===============================  ==============================================================

Directed scenes
~~~~~~~~~~~~~~~

``+mode=directed`` runs the scenes named in ``+scenes`` one after the other on
threads 0 and 1. Every random event is switched off: the cache answers every
request done, nothing is evicted or written from outside, operand delays are
zero, and no mispredict comes unless a scene places it. A scene gives the
programs of its threads and waits until they are dispatched. It then places
each load and store on its port in a given cycle, counted from a round start.
It can also hold a commit until a given cycle (a store committed in C is
written in C+1), place a write answer, a fill or an invalidation in a given
cycle, place a mispredict, and hold the refetch flush of a thread. After a
refetch flush the scene places the ops again as a new round, and a scene
that needs more than six rounds fails.

Each scene has one situation, or two, which it recognises at the ports of the
block (for example the younger load on ``load_i`` in t, the older one in t+1
and ``dc_write_o`` of the other thread to the line in t+1). Each situation is
a cover point named after the scene. When the programs of a scene have
completed and drained, the scene checks its expected outcome and fails the
test when its situation was not reached. The expected outcomes are those of
the models chapter, with the cycles that the ordering chapter gives: the
completion port and cycle, ``refetch``, the status, the returned data (store
data, or the data from before or after the write), the number of refetch
reports of each thread, the cycles of ``careful_o``, and for a parked load its
read in W+2 and its late completion in W+3. The reference model makes its
usual checks beside them.

.. table:: Scenes

   ============================  ====================================================================
   Scene                         Placement (a is the round start)
   ============================  ====================================================================
   ``changed_reading``           Thread 1 loads x twice, thread 0 stores x. The younger load in a+4,
                                 the older one and the write in a+5
   ``snoop_in_m``, ``_in_w``,    Thread 0 loads x twice, thread 1 stores x. The younger load in a+4,
   ``snoop_before_m``            the older one in a+5, the write in a+5, a+6 or a+4
   ``fill_in_request``,          Store and load of y. The line of y is invalidated in a+5, the write
   ``fill_in_answer``            goes in Q = a+7 and is answered miss, the fill comes in Q or Q+1
   ``double_refetch``            ``sd x``, ``sb x+3``, ``ld x``. Round 1: load, partial store, store
                                 in a, a+1, a+2. Round 2: store in a, load in a+2, partial store in
                                 a+3. Round 3: load in a, partial store in a+2
   ``fence_answer_in_m``         ``sd y``, fence, ``ld x``. The write answered done in the load's M
   ``fence_pass_in_m``           ``ld y``, fence, ``ld x``. The fence passes in the load's M
   ``careful_load_in_m``         Round 1 of ``changed_reading``, then in careful mode the older load
                                 in a and the younger one in a+1, so the older load's W is the
                                 younger load's M
   ``store_before_load``,        ``sd x``, ``ld x`` with the store one cycle before, with, or one
   ``_with_load``,               cycle after the load
   ``store_after_load``
   ``careful_park``              ``ld y``, ``sd x``, ``ld x``. In every round the younger load one
                                 cycle before the store
   ``mispredict_after_flush``,   ``sd x``, ``ld x``, ``sd z``: load, last store and first store in a,
   ``mispredict_before_flush``   a+1, a+2. A mispredict kills the last store after the refetch flush
                                 before the first store runs again, or between the refetch report
                                 and the refetch flush (held for three cycles). Then the last store
                                 in a, the load in a+3 and the first store in a+5
   ============================  ====================================================================

Cover points
------------

The cover points of this test plan are the labelled cover properties at the end
of ``ysmt_lsu_tb_top.sv``. ``dv/lsu/cover_points.txt`` names the test that must
reach each. They cover forwarding, parking without a miss, late completions,
conflicts, a fill in a load's W and an invalidation in its M, every kind of
refetch report, careful mode held across a younger mispredict, the L2 and L4
timings, merged writes, write retries and errors, every exception, a load
presented in its flush cycle, a flush and a commit or a dispatch of one thread
in one cycle,
flushes of two threads in one cycle, flushes with ``all``, sequence wrap, full
queues, slot requests, a reset in traffic and an access in the first cycle after
it, and the situation of every directed scene (``cp_order_*``).

Running the tests
-----------------

``make test-lsu`` builds the testbench once with Verilator and runs every test
of ``dv/lsu/tests.list``, a few at a time, each into its own log in
``build/lsu/logs``. You can run single tests by name::

   bash dv/lsu/run.sh random_mix litmus_mp_fence

``YSMT_JOBS`` sets the number of build and run jobs. A test passes when its log
ends with ``PASS NAME``. A test listed in ``dv/lsu/known_failures.list`` gives
its expected verdict in quotes and its reason. When every failure line of its
log matches that verdict, the closing ``FAIL NAME: N errors`` line included, it
is reported as a known issue and does not fail the run. Any other failure, a
missing verdict line, a crash or a time-out fails it.
``make coverage-lsu`` runs the same tests with ``YSMT_COVERAGE=1`` on a model
built with line, branch and user coverage, and writes
``build/coverage/data/lsu_<test>.dat`` for the coverage report.

To look into a failure, run the binary with the plusargs of the test and
``+trace=1``, which prints every transfer at the ports cycle by cycle::

   build/lsu/obj/Vysmt_lsu_tb_top +test=x +mode=random +seed=5 +ops=3000 +threads=1 +trace=1

``+check_round_robin=1`` checks the order in which the drain serves the
threads. A thread whose store the reference finds ready to send must not see
more than four writes of other threads go first. Round-robin order allows
three, and one more is allowed because the reference can find a store ready a
cycle before the drain does.

``+mode=directed +scenes=NAME,NAME`` runs directed scenes (above).
``+threads`` is a mask of the threads that run, ``+ops`` the program length
(``+opsN`` for thread N), and ``+pattern`` or ``+patternN`` a fixed access
pattern (``careful_store``, ``reads_twice``, ``writer``, ``fence_mix``,
``partial``, ``stream``, ``seq_sd``, ``subword``, ``miss_loads``,
``hit_loads``, ``forward``).

Progress of parked loads
------------------------

The testbench cannot see a parked load that executes again and parks once
more, because such a load gets no status. The checker
``dv/lsu/props/ysmt_lsu_props_progress.sv`` is therefore bound into the block
and reads the load entries. Its assertion ``ParkedLoadProgress`` runs in every
test of the list and checks the 40-cycle bound of the interface chapter with
this reading:

* A parked load is ready in a cycle when its reason has cleared at the start
  of that cycle, as the table "Park reasons" gives it. The checker evaluates
  the fence and careful reasons itself from the store-queue and load-queue
  entries and ``careful_o``, and takes the ``woken`` flag of the entry for the
  miss, busy and overlap reasons. A load that parked in M is not ready in its
  W cycle, so the earliest ready cycle is W+1.
* The oldest ready load of a thread is its ready parked load nearest the head
  of its load queue, which is the one that the pick takes first.
* The count starts in the first cycle in which a load is the oldest ready
  load of its thread, and the load must enter A from its entry by the 40th
  cycle after that one. The count ends when the load enters A, and without a
  check when the load stops being ready (careful mode can come back) or an
  older load of the thread becomes ready, which then goes first.

By design the count stays within 34 cycles when the core presents a load in
every cycle it may. Eight busy cycles fill the slot-request count, the request
frees the second cycle after it, and each of the three other threads can take
one such slot first, eight cycles apart.

At the end of each test the checker prints the longest count and, for
comparison, the longest time from the first ready cycle of any load to its
entry into A. The second figure has no bound, because a load that becomes
ready behind an older ready load of its thread waits for the older load's turn
as well. Over the whole list the longest count was 34 cycles
(``random_aliasing``), and the longest time from ready to A was 356 cycles
(``target_progress``).

Formal proofs
-------------

SymbiYosys proves the allocation unit, the drain and the slot request at small
sizes, and ``make formal`` runs these proofs beside the engine's. Three defines
of the LSU package reduce the block for them: ``YSMT_LSU_NUM_THREADS``,
``YSMT_LSU_LQ_ENTRIES`` and ``YSMT_LSU_SQ_ENTRIES``, which default to the
shipped 4, 16 and 16. The queue sizes must be powers of two. The sequence
number keeps its 9 bits. You run the LSU proofs alone with::

   bash scripts/formal.sh lsu_alloc lsu_drain lsu_slot_request

Each property is computed in a checker module of ``dv/lsu/props``, in the way
of the engine's checkers. Built with ``YSMT_FORMAL``, a checker holds an
immediate assertion, and a harness of ``formal/lsu`` instantiates it. Built
without it, the checker holds the concurrent twin, and
``dv/lsu/props/ysmt_lsu_props_bind.sv`` binds it into the block, so
``make test-lsu`` checks every twin in every test at the full size.

.. table:: LSU proofs

   ==========================  ==============================  ======================
   Run                         Scope and size                  Mode
   ==========================  ==============================  ======================
   ``lsu_alloc:prove``         ``ysmt_lsu_alloc``, 2 threads,  k-induction, depth 3
                               2 entries per queue
   ``lsu_alloc:reach``         The same, covers                Cover, depth 12
   ``lsu_drain:prove``         ``ysmt_lsu_drain``, 4 threads,  k-induction, depth 2
                               4 store-queue entries
   ``lsu_drain:reach``         The same, covers                Cover, depth 8
   ``lsu_slot_request:prove``  ``ysmt_lsu_load_queue``, 2      k-induction, depth 2
                               threads, 4 entries
   ``lsu_slot_request:reach``  The same, cover                 Cover, depth 20
   ==========================  ==============================  ======================

.. table:: LSU properties and their twins

   ==================================================  ============================  =======================
   Property                                            Checker                       Concurrent twin
   ==================================================  ============================  =======================
   Dispatch allocates only free entries                ``ysmt_lsu_props_alloc``      ``AllocIntoFree``
   Exactly the dispatched slots that no flush of the   ``ysmt_lsu_props_alloc``      ``AllocExact``
   cycle kills are allocated
   The valid entries of both queues are exactly the    ``ysmt_lsu_props_alloc``      ``QueueExact``
   expected ones
   Exactly the committed loads, the performed stores   ``ysmt_lsu_props_alloc``      ``FreeExact``
   from the head in order and the killed entries are
   freed, and exactly the next stores are committed
   A committed store is freed only by its release      ``ysmt_lsu_props_alloc``      ``CommittedNotKilled``
   ``release_o`` counts exactly the entries released   ``ysmt_lsu_props_alloc``      ``ReleaseExact``
   in the previous cycle
   Heads, commit pointer and tails are the expected    ``ysmt_lsu_props_alloc``      ``PointersExact``
   ones, and a flush rewinds a tail to its first
   killed entry
   A write is presented in exactly the cycles that     ``ysmt_lsu_props_drain``      ``DrainWhenReady``
   begin with a ready store
   A write carries the oldest ready store of its       ``ysmt_lsu_props_drain``      ``DrainInOrder``
   thread and the run of waiting stores to its word
   that follows it, leaves no older unperformed store
   to the word behind, takes each byte from the
   youngest store, and every committed fence passes
   exactly when its older stores are performed
   Only a Done or Error answer performs the stores of  ``ysmt_lsu_props_drain``      ``DrainAnswer``
   a write, and an Error pulses ``write_error_o`` of
   the thread in the next cycle
   A thread with a ready store waits at most three     ``ysmt_lsu_props_drain``      ``DrainRoundRobin``
   cycles (one less than the threads)
   The stores to one word change state in program      ``ysmt_lsu_props_drain``      ``StoreQueueState``
   order, and the age and same-word matrices are
   right (assumed by ``lsu_drain``)
   At most one ``slot_req_o`` in any eight cycles      ``ysmt_lsu_props_slot``       ``SlotRequestSpaced``
   ``slot_req_o`` follows the counter rule of the      ``ysmt_lsu_props_slot``       ``SlotRequestExact``
   interface chapter
   A ready parked load is picked in every cycle        ``ysmt_lsu_props_slot``       ``ReplayInFreeCycle``
   without a load on the port
   The oldest ready parked load of a thread enters A   ``ysmt_lsu_props_progress``   ``ParkedLoadProgress``
   within 40 cycles (simulation only, no proof)
   ==================================================  ============================  =======================

Allocation
~~~~~~~~~~

The checker keeps the expected queues from the core-side ports alone: the
dispatched slots, the commit counts, the flush rule on each entry's sequence
number and, for stores, the entries performed by the end of each cycle. The
harness ``formal/lsu/ysmt_lsu_alloc_formal.sv`` stands in for the rest of the
block as follows:

* Core: any thread dispatches one to four slots of any kind, numbered in
  program order with steps of one or two, at the indices of its own tails and
  only within its credits. It takes its credits back from ``release_o`` one
  cycle after it sees them, and from the killed entries at a flush. It commits
  up to four loads and four stores of one thread, and in the cycle of a flush
  without ``all`` only micro-ops older than the boundary.
* Flush: any thread in any cycle, with ``all`` or with a boundary at most 127
  behind the next sequence number. Every uncommitted micro-op stays within 127
  of that number. With two entries per queue the reachable states stay far
  below this bound.
* Queues: each entry is valid from its allocation to its free, and a store is
  committed from its commit. Any committed store can be performed in any cycle,
  and it stays performed until its release.

The harness also asserts the invariants that make the induction close: the
valid entries lie between head and tail, the committed stores come first, the
core's credit pointers trail the heads by the release of the cycle, and the
uncommitted entries of each queue are numbered in program order. With four
entries per queue the same proof passed once in 12 minutes, so the run uses
two.

Drain
~~~~~

The harness ``formal/lsu/ysmt_lsu_drain_formal.sv`` drives the drain with a
store queue state chosen freely in every cycle, so the proof holds for every
sequence of states that keeps these rules of the queues:

* The valid entries follow the head without a gap, the committed ones first,
  and a freed entry is cleared. A committed store is addressed and has no
  exception, and a fence has no address. Only a committed entry leaves
  ``StoreWait``, and the entries of the write of the last cycle are valid
  stores in ``StoreSent``.
* The stores to one word change state in program order, the age matrix gives
  program order, and between valid entries the same-word matrix pairs exactly
  the addressed stores without an exception to one word (the checker's
  ``StoreQueueState``).

The first group restates invariants of the allocation proof, preconditions of
the core and assertions of the store queue. The second group is assumed here
and is checked only by its twin in simulation. The words are limited to four,
and the cache answers any kind in the cycle after each write.

Slot request
~~~~~~~~~~~~

The harness ``formal/lsu/ysmt_lsu_slot_formal.sv`` leaves every input of the
load queue free, so the spacing and the rule of the request hold whatever the
pipelines and the core do.

Covers
~~~~~~

The cover tasks give the first step (step 0 is the reset cycle) in which each
event is reached:

=====================================================  ===========================  ====
Cover statement                                        Task                         Step
=====================================================  ===========================  ====
A flush kills loads and stores of a thread             ``lsu_alloc:reach``          2
A commit and a flush of one thread in one cycle        ``lsu_alloc:reach``          2
A dispatch and a flush of one thread in one cycle      ``lsu_alloc:reach``          2
A store release after the store index wraps            ``lsu_alloc:reach``          8
A merged write, and a fence pass beside a write        ``lsu_drain:reach``          1
An Error answer                                        ``lsu_drain:reach``          2
Thread 0 served after waiting three cycles             ``lsu_drain:reach``          5
Two slot requests eight cycles apart                   ``lsu_slot_request:reach``   19
=====================================================  ===========================  ====

Not proved: the store queue and the load queue as a whole, the pipelines, the
forwarding and ordering checks, the 40-cycle bound of the parked loads (checked
in simulation only), and any property at the full size. The full store queue
with the allocation unit and the drain was tried as one bounded proof, and it
had not finished its fourth step after five minutes.

Results
-------

The table gives the results of the suite on the current RTL, with the test
that measured each figure. ``make test-lsu`` and ``make coverage-lsu`` passed
all 52 tests of the list, the eight ``lsu_order_*`` tests included, in 48 s
and 58 s with three jobs on a shared machine. Each ``lsu_order_*`` test runs
in about a second.

.. table:: Targets

   ===========================================  ==========  ==========================  ==================================
   Target                                       Required    Measured                    Test
   ===========================================  ==========  ==========================  ==================================
   Loads accepted per cycle, all hits           1           1.000                       ``target_load_store_rate``
   Stores accepted per cycle, all hits          1           1.000                       ``target_load_store_rate``
   Writes drained per cycle, sequential         1           1.000                       ``l8_drain_sequential``
   8-byte stores
   Stores drained per cycle, byte stores into   1           1.000 (0.500 writes)        ``l8_drain_subword``
   one word
   Status and hit data, forwarding included     A+2         A+2 for every load of       ``target_hit_forward_latency``
                                                            every test (653 forwarded   and every test
                                                            in the target test)
   Load-port slots taken by parked loads        1 in 8      1 in 17.0 (220 of 3,744     ``l7_isolation_parked_loads``
                                                at most     cycles)
   Conflict answers caused for another thread   0           0                           ``l7_isolation_parked_loads``
   Oldest ready parked load enters A            40 cycles   31 cycles from the fill;    ``target_progress``
                                                at most     34 cycles at most in the    ``ParkedLoadProgress`` in
                                                            whole list                  every test
   A thread refetched again and again           Completes   600 micro-ops, 71 refetch   ``target_refetch_progress``
   completes its program                                    flushes
   ===========================================  ==========  ==========================  ==================================

No litmus test showed an outcome that RVWMO forbids. Without fences the relaxed
outcomes did occur: ``r1 = 1, r2 = 0`` of ``mp`` 31 times, ``r1 = 0, r2 = 0``
of ``sb`` 60 times and ``x = 1, y = 1`` of ``2p2w`` 8 times in 300 iterations
each, so the tests reach the cases that the fences must forbid. ``lb`` never
gave ``r1 = 1, r2 = 1``, which RVWMO allows, because the block writes a store
only after it commits.

``make coverage-lsu`` followed by ``make coverage-report`` measured 765 of 767
lines (99.7%) and 246 of 247 branches (99.6%) of ``rtl/lsu``, above the 90%
target, and all 53 cover points of ``dv/lsu/cover_points.txt`` were reached by
their named tests. Each ``cp_order_*`` point was reached once, by its named
test alone. The lines not hit are in the drain. The engine's suites were not
run with it, so the report's engine part said not measured and its overall
verdict was a fail.

What was not run: the suite at other memory ranges than the default
parameters, and gate-level simulation of the LSU.
