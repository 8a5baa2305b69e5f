LSU models
==========

The ordering rules of the load-store unit are model-checked with rumur before
the ordering logic of the queues is written. There are two Murphi models in
``model/lsu/``. The ordering model, ``ysmt_lsu_order.m``, runs two threads
and an external writer through small programs at the level of requests and
answers, and checks the committed execution against RVWMO. The pipeline
model, ``ysmt_lsu_pipeline.m``, follows one thread's load pipeline, store
pipeline and drain cycle by cycle, with the marks, park reasons and wakeups
that the queues hold, and checks that no search misses a stale load, no
wakeup is lost and no load is refetched for ever. The rules both models
needed are stated in the ordering chapter, in the section on decisions.

You run them with ``make model``, which also runs the engine's replay
models. The script generates C with rumur, compiles it with
``gcc -O2 -mcx16`` into ``build/model/`` and runs each verifier with two
threads. It prints the states explored and ``PASS`` or ``FAIL`` per model and
keeps each log in ``build/model/``. A model fails the target when rumur is
missing, when the verifier cannot be built, when rumur reports an error or a
deadlock, and when the run takes longer than 300 s. The target is not part of
CI.

Results
-------

.. table:: Results of ``make model`` for the LSU models

   =====================  ==========  ============  ========
   Model                  States      Rules fired   Run time
   =====================  ==========  ============  ========
   ``ysmt_lsu_order``     3,892,200   13,149,506    215 s
   ``ysmt_lsu_pipeline``  458,368     1,985,350     32 s
   =====================  ==========  ============  ========

Both models pass. The times are those reported by the verifiers on a
shared machine under heavy load (a load average near 20 on eight cores), so
they vary from run to run. In the same run the engine's replay pipeline
model took 297 s and the whole target about ten minutes with generation and
compilation. The ordering model and the replay pipeline model are the ones
to watch against the limit.

Ordering model
--------------

Each of the two threads runs a program chosen at the start. A program has up
to three micro-ops on two words: one or two accesses (a load or a store of
either word), and optionally a fence between two accesses. The two words lie
on one line or on two lines, which is also chosen at the start. Programs that
differ only by swapping the threads or the words are checked once. Every
access covers a whole word.

The core side dispatches in program order while the thread holds a credit
(two load-queue and two store-queue entries per thread, a fence taking a
store-queue entry), commits the oldest micro-op once it has completed, and
empties the thread from a micro-op that completed with refetch when it is the
oldest. It dispatches and commits as early as it can. A later dispatch or
commit only delays events that the model can already place at any time, so
this removes interleavings and no behaviour.

The LSU side executes loads and stores out of order. A load's M step decides
its outcome: park for a fence or for careful mode, forward from the youngest
older unperformed store of its thread, or read the cache (hit with the
current value, or miss when the line is absent), and it searches the younger
loads for a changed mark. Its W step is a separate event, so writes,
invalidations and fills can fall between the two. A store's execute step
writes its address and searches the younger loads. The drain sends the
oldest ready committed store of a thread merged with the contiguous
committed stores to the same word, keeps stores to one word in program order,
holds stores behind an unpassed fence, and handles done and miss answers.
Fences pass when they have committed and every older store has performed,
and store-queue entries are released in program order.

The cache holds, per line, whether the line is present. A miss answer owes a
fill of its line, and fills of absent lines can come at any time. The
external writer writes one word once, at any time, and invalidates the line
first when it is present. Another thread's drain write marks the loads of the
other thread from its request, whatever its answer.

The model keeps, as ghost state, the order of performed writes (one position
per write, consecutive positions for the stores of a merged write), the write
that each load returned and, for a load that read the cache, whether the read
was in order at the time it was made: every older store of the thread to the
word had performed, and every access before an older fence had performed.

.. table:: Checks of the ordering model

   ============================  ==============================================================
   Property                      Check
   ============================  ==============================================================
   Load value and coherence      When both threads have finished, for every pair of committed
                                 accesses of a thread to one word, the positions of the writes
                                 read and written follow program order (read after read, write
                                 after read, write after write), a forwarded load returns the
                                 youngest older store of its thread, and a load that read the
                                 cache read in order
   No forwarding between         A forwarded value must be the thread's own older store, and a
   threads                       cache read returns only performed writes
   Fence order                   A read after a fence is in order (above), and a write after a
                                 fence performs only after every access before it
                                 (assertion at the write)
   No lost wakeup                Invariant: a load or store parked on a miss always has a fill
                                 of its line owed
   No lost entry or credit       Invariant: entries in use never exceed the credits, and a
                                 finished thread holds none
   No deadlock                   Every state has an enabled rule until both threads have
                                 finished (rumur's stuck mode, with a rule that fires only
                                 when both have finished)
   Progress                      Bounded progress: the number of refetch reports per thread is
                                 limited to four. Every other rule moves a micro-op forward,
                                 fills an absent line or uses the external write once, so
                                 every run ends, and with no deadlock it ends with both
                                 threads finished
   ============================  ==============================================================

Message passing with fences on both sides (``S x, fence, S y`` against
``L y, fence, L x``) is one of the programs checked, so the stale value of x
after the new value of y is never committed.

The ordering model leaves out busy, conflict and error answers, evictions
and mispredicts (the pipeline model has busy, conflict, eviction and a
mispredict), partial words and sub-word merging (the pipeline model has
partial overlap), programs of three accesses, more than one external write,
and the release timing of the credit outputs. It was cut to this size
because the run with evictions, busy and conflict answers, a mispredict and
programs of three accesses did not finish within the limit.

Pipeline model
--------------

One thread runs a program chosen at the start of up to three micro-ops on one
word: loads, full stores, partial stores (which cover part of a load's
bytes) and fences between two accesses. Each rule is one clock cycle. It
reads the registers at the start of the cycle and writes them at the end, so
same-cycle meetings are resolved exactly as the hardware registers them.

The tables are:

* Load-queue and store-queue entries (two each), with the phase of each
  micro-op, the park reason, the woken bit, the reading and performed marks,
  the changed mark, the refetch bit and the forwarding source
* The load pipeline registers for M and W, with the outcome decided in M
* The store pipeline register for M
* The drain write in flight, with its answer and a woken bit
* Careful mode, its recorded micro-op and its end marker
* The cache (line present, fill owed, any fill owed) and the version of
  the word

In every cycle the environment chooses a load to present on the port (any
dispatched load not yet presented, or none, which lets the LSU's pick of a
ready parked load enter A), a store to present (any dispatched one, or none),
and one event: another thread's drain write, an eviction, an external write,
a fill, a busy or conflict answer to the load in M, or a busy answer to the
drain's write. A done answer needs the line present and a miss answer needs
it absent. The core commits the oldest micro-op in the cycle after it
completes and empties the thread at a refetch. One mispredict of any
boundary can come between two cycles.

.. table:: Checks of the pipeline model

   ============================  ==============================================================
   Property                      Check
   ============================  ==============================================================
   No store search misses a      Assertion at commit: a committed load read no value that
   stale load                    lacks an older store of its thread (ghost: which older stores
                                 were in memory when it read)
   No changed mark is missed     Assertion at commit: committed loads that read the cache see
   (L4)                          the versions of the word in program order
   No wakeup is lost (L2)        Invariant: a load parked on a miss or busy answer has its fill
                                 owed, a load parked on a partial overlap waits for a store not
                                 yet performed, and a drain entry parked on a miss or busy
                                 answer has its fill owed. Fence and careful reasons are
                                 conditions, and a state where they never clear is a deadlock
   No load refetched for ever    Assertion: a micro-op that runs again after its own refetch
   (L1, L5)                      flush is never reported with refetch again, unless a
                                 mispredict has killed it since. Bounded progress: at most
                                 eight refetch reports between two mispredicts
   No deadlock                   rumur's stuttering mode: a state whose every successor is
                                 itself is a deadlock, and a finished program toggles a bit
   No lost entry or credit       Invariant, as in the ordering model
   ============================  ==============================================================

The pipeline model leaves out the other threads' queues (their writes are
environment events), the load and store A cycles' address checks and
exceptions, read and write errors, the store's W cycle (its completion is
taken at the end of M, one cycle early, which only makes commit earlier), the
slot request and its counter (the pick enters in any cycle without a new
load), more than one word and line, and programs of four micro-ops. It was
cut to three micro-ops and one drain write of another thread because four
micro-ops, or two such writes, did not finish within the limit.

Counterexamples and directed tests
----------------------------------

Each counterexample below was found by a model while it followed the plan
without the rule named in brackets, which the ordering chapter states. Each
is a directed test of the LSU testbench under the name given. Cycle 1 is the
first cycle named.

#. **Changed younger load still in W** (load-queue search covers reading
   loads). Ordering model. Thread 1 runs ``L x, L x`` and thread 0 runs
   ``S x``. The younger load reads the old x, and before its W thread 0's
   write of x is requested and answered done, which marks the younger load.
   The older load then reads the new x while the younger load is still
   between M and W. Expected: the older load completes with refetch. Seen
   without the rule: the search looked at performed loads only, both loads
   committed, and the younger one had the older value.
   Test ``lsu_order_changed_reading``: the younger load of thread 1 is
   presented in cycle 1 (M in 2), thread 0's drain write to the line is
   requested in 2, the older load is presented in 2 (M in 3). Expected:
   ``ld_cpl_o`` of the older load in 4 with refetch.
#. **Write request in the younger load's M cycle** (snoop compares the load in
   M). Pipeline model. Program ``L, L``. The younger load is in M in cycle 1,
   and another thread's write to the line is requested in 1 and answered done.
   The older load is in M in 2 and reads the new data. Expected: the younger
   load is marked changed at the end of 1, and the older load completes in 3
   with refetch. Seen without the rule: the younger load was not yet marked
   reading in 1, so it got no mark, the older load found none, and the two
   loads committed in the wrong coherence order.
   Test ``lsu_order_snoop_in_m``: the same order with ``dc_write_o`` of
   thread 1 in the younger load's M cycle, then in its W cycle, then one cycle
   earlier. Expected: refetch on the older load in the first position only.
   In the second the older load's read falls in the write's request cycle and
   returns the data from before the write, like the younger load's, and in
   the third the younger load reads the new data.
#. **Fill in the request cycle of a write answered miss** (fills wake a write
   in flight). Pipeline model. Program ``S, L``. The committed store's write is
   requested in cycle 1 while the line is absent, and the fill of the line
   comes in 1. The answer in 2 is miss. Expected: the store is sent again
   from 3 and performs. Seen without the rule: the store parked waiting for a
   fill that had already come, and the thread's store queue never drained.
   Test ``lsu_order_fill_write_request``: force ``dc_fill_i`` in the request
   cycle of a write answered miss, and in its answer cycle. Expected in both:
   the write is sent again without a further fill and the store is released.
#. **Two refetch reports in one round** (no plan fault, the bound of the
   progress check). Pipeline model. Program ``S, S partial, L``. The load
   executes first and reads the cache, then the partial store and then the
   older store execute and both find it, so both report refetch. The
   recorded micro-op becomes the older store. After the refetch flush it
   runs protected and careful mode ends when it completes its search, so the
   load can pass the partial store once more and one more refetch follows.
   With a mispredict that restarts the program this reached four reports,
   the first limit, and the limit is now eight between mispredicts.
   Test ``lsu_order_double_refetch``: present the load, then the partial
   store, then the store, in three consecutive cycles, and let the load run
   ahead after each flush. Expected: the thread completes with at most three
   refetch reports.

The following tests cover rules of the plan that the models check and that
no counterexample needed, at their boundaries.

#. **Parked reason clearing in M** (L2). Program ``S, fence, L`` with the
   store's done answer in the load's M cycle, and program ``L, L`` in careful
   mode with the older load's W in the younger load's M cycle. Expected: the
   younger load parks (status miss) and executes again from the next cycle
   on, without any other event. Test ``lsu_order_condition_in_m``.
#. **Store address in the load's M cycle**. Program ``S, L`` with the store
   presented one cycle before the load, in the same cycle, and one cycle
   after (store A in the load's M cycle). Expected: the load forwards in the
   first two cases, and in the third it reads the cache and the store
   completes with refetch. Test ``lsu_order_store_load_meet``.

The pipeline model was also run on copies with three fixes of the design
review taken out, to check that it finds the faults they fix. All three runs
failed, and each trace becomes a directed test.

#. **Fence passing in the load's M cycle** (L2). Copy in which the fence and
   careful reasons are cleared by events that wake only loads already parked.
   Program ``L, fence, L``. The younger load is in M in the cycle the fence
   passes, parks in W, and nothing wakes it. Seen: deadlock. Expected with
   the fix: the load executes again from the cycle after it parks.
   Test ``lsu_order_condition_in_m`` (above) covers it.

#. **Careful load marked reading** (L1). Copy in which a load that parks in M
   keeps its reading mark. Program ``L, S, L`` in careful mode after a
   refetch of the store. The younger load is in M in the store's A cycle and
   parks for careful mode, and the store's search in the next cycle finds it
   and reports refetch again. Seen: the store is refetched again after its own
   refetch flush, for ever. Expected with the fix: the store completes
   without refetch, the load executes after it and forwards.
   Test ``lsu_order_careful_park``: after a refetch of the store, present the
   younger load one cycle before the store, in every round. Expected: one
   refetch report, then the thread completes.
#. **Careful mode ended by a younger flush** (L5). Copy in which any flush
   during careful mode moves the end marker. Program ``S, L, S``. The load
   reads before the older store's address is known, the store reports
   refetch and the refetch flush comes. Before the store executes again, a
   mispredict kills only the last store. Seen: the end marker moved to the
   last store, careful mode ended when it completed, the load ran ahead of
   the first store again and the first store was refetched again. Expected
   with the fix: ``careful_o`` stays high across the mispredict and falls
   only when the first store completes its search, and the store is not
   refetched again.
   Test ``lsu_order_careful_mispredict``: the same order, and a second
   variant with the mispredict between the refetch report and the refetch
   flush.
