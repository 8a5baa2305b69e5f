Commit and recovery
===================

The commit cluster (``ysmt_commit_recovery``) holds every dispatched micro-op in
the reorder buffer until it retires or is killed, chooses one thread per cycle
to commit up to four micro-ops, drives the retire port, and carries out every
recovery: mispredicts, exceptions, interrupts, refetches, kills, parking and
waking. It is wiring for four units:

=================  ===================  ==============================================
Unit               Module               Contents
=================  ===================  ==============================================
Storage            ``ysmt_rob``         Row pool, per-thread row rings, heads and
                                        tails, entry fields, completion status, trace
                                        RAMs
Commit selection   ``ysmt_rob_commit``  Committable prefix of every thread, thread
                                        choice, commit record, register release
Recovery           ``ysmt_recovery``    Flushes, restore, walker, redirect logs,
                                        commit limits, thread state
Retire             ``ysmt_retire``      Register-file read, trace read, retire port
=================  ===================  ==============================================

Reorder buffer
--------------

The buffer has 64 rows of four entries. An entry is addressed by its ROB index
``{row, bank}``, and the bank of a micro-op is its sequence number modulo four.
A row belongs to at most one thread at a time. Every thread keeps a ring of 64
row numbers indexed by bits 7:2 of the sequence number, so position p of thread
T is in row ``ring[T][p/4]``, bank ``p%4``. A thread owns the rows from the one
holding its head up to the one holding its tail. When its tail is in the middle
of a row, it keeps that row even when it has no entry in flight, and the free
places in it are reported on ``rob_tail_room_o``.

A dispatched group gets consecutive sequence numbers from the tail of its
thread. It fills the rest of the tail row and takes at most one new row, the
lowest-numbered free one. ``rob_alloc_o`` is combinational from
``dispatch_i.thread`` and registered state. ``rob_count_o``,
``rob_free_rows_o`` and ``rob_tail_room_o`` come from registers. Note that
``rob_count_o`` still counts killed entries until their walk-back is done.
The rows past a truncated tail are released one cycle after the tail is set,
so they are counted in ``rob_free_rows_o`` one cycle later than the tail move.
The rows under the head of every thread, one per bank, are kept in registers,
so the head window and the commit port read the entries without a ring
look-up.

.. table:: Entry fields

   ==========================================  ======  ===================  ===========================
   Fields                                      Bits    Held in              Read by
   ==========================================  ======  ===================  ===========================
   pc, instruction, predicted next pc          160     1R1W RAM per bank    Retire, refetch redirect
   Destination class and architectural number  7       Flops                Commit, walker
   New and old physical register               16      Flops                Commit, walker
   Checkpoint flag and id, store index         11      Flops                ALU/BR completion, commit
   Store, branch, serializing, WFI             4       Flops                Commit
   Complete, exception, cause, refetch,        10      Flops                Commit
   mispredicted
   Row owner: valid, thread, row position      10      Flops (per row)      Completion check, release
   ==========================================  ======  ===================  ===========================

Every read port reads one entry per bank, with a 64-to-1 row multiplexer, and
rotates the four results into program order. There are three full ports (the
head window of every thread, the commit group of the chosen thread and the
walker) and one narrow port for the ALU/BR completion.

Completions
-----------

Each of the nine completion ports writes the status of the entry at its
``rob_idx``. A completion is accepted only when the row is owned by the
completion's thread at the right row position, the bank matches the sequence
number, the sequence number lies between the thread's head and tail, and no
flush broadcast in the same cycle kills it. An accepted completion sets the
complete bit and writes the exception, cause, refetch and mispredict flags. A
micro-op dispatched with port ``PortNone`` enters the buffer already complete,
with its front-end exception if it has one.

Commit
------

Commit serves one thread per cycle. For every thread the committable prefix is
counted over the four entries at its head:

* It never passes the thread's tail or its commit limit.
* It stops before an entry that is not complete, or that has an exception or a
  refetch.
* It is empty when the thread's interrupt input is pending (registered) and the
  thread has an entry at its head, because the interrupt is then taken.
* A serializing micro-op or a WFI commits alone, and the prefix stops before one
  that is not at the head.
* A mispredicted branch ends the prefix.

A head with an exception, a refetch or a pending interrupt is a head event. The
thread is chosen in this order:

1. A thread with a kill pending, taken from a rotating pointer.
2. A thread whose committable head (a prefix or a head event) has been passed
   over for ``CommitPassLimit`` (three) cycles, taken from the rotating pointer.
3. The thread with the longest prefix, a head event counting as one. Ties are
   broken by the rotating pointer.

The pointer moves to the thread after every winner. A committable head therefore
waits at most ``CommitPassLimit + NumThreads - 1`` cycles (six with four
threads) unless a kill is pending. In static mode (``mode_static_i``, from
``MODE`` bit 0) the first committable thread from the pointer wins, so the
choice never depends on the length of another thread's prefix. Kills still go
first in static mode.

Miss throttle
-------------

Every entry has a missed bit, cleared at dispatch and set when
``replay_apply_i`` reports ``LoadMiss`` for it. The report is accepted under
the same checks as a completion (row owner, row position, bank, window, no
flush of the same cycle). ``ysmt_rob_commit`` reads the bit in slot 0 of each
head window. While the head is present, missed and not complete, a per-thread
counter is loaded with 16, and otherwise it counts down to zero.
``miss_throttled_o[T]`` is registered and is high in the cycle after either
holds, so it stays high for 16 cycles after the missed load completes or
leaves the head. Rename reads it to use the thread's minimums as its caps.

.. table:: Commit pipeline

   =====  ================================================================================
   Cycle  Action
   =====  ================================================================================
   S      Thread chosen, head advanced, redirect log entry of a mispredicted branch popped
   C      ``commit_release_o`` gives the old registers, the row the head left is released
   C+1    ``rf_read_o`` names the new registers, the trace RAMs are read
   C+2    ``retire_o`` carries the group
   =====  ================================================================================

C is the commit cycle of the interface, S is one cycle earlier. The trace RAMs
are read in C+1 from the registered commit record, and because the row is
released at the end of C, a group dispatched into it can write the RAM no earlier
than the end of C+1, which returns the old data. Every retire slot of one cycle
belongs to one thread, and slots are packed from slot 0. A mispredicted branch
retires with the correct target from its redirect log as next pc.

Recovery
--------

Every flush is per thread: ``flush_o[T]`` is registered and valid for one cycle
(F), and ``sq_rewind_o[T]`` and ``redirect_o[T]`` are valid in the same cycle.
When a flush is decided, the commit limit of the thread is set to its boundary,
or to the older of the two boundaries if one is already held, and it stays set
until the thread's recovery is complete, so commit never races the restore or
the walker.

.. table:: Recovery events

   ==================  =======================  ========  ===================  ==============  ===============
   Event               Decided in               F         Redirect             Map             R1 of T resumes
   ==================  =======================  ========  ===================  ==============  ===============
   Mispredict with     ALU/BR completion, t     t+1       Correct target       ``restore_o``   t+3
   checkpoint                                                                  in F
   Mispredict without  ALU/BR completion, t     t+1       Correct target       Walk-back       See below
   checkpoint
   Exception           Head event chosen, S     S+3       ``trap_vector_i``    Walk-back       See below
   Interrupt           Head event chosen, S     S+3       ``trap_vector_i``    Walk-back       See below
   Refetch             Head event chosen, S     S+3       pc of the entry      Walk-back       See below
   Kill                Chosen, S                S+3       ``RedirectStop``     Walk-back       After a start
   ==================  =======================  ========  ===================  ==============  ===============

A mispredict has boundary branch + 1 and rewinds the store index to the branch's
own. A full flush (``all`` set) has the head as boundary and rewinds to the head's
store index, or to the next store index of the thread when nothing is in flight.
A kill written to ``thread_ctrl_i`` in cycle W is chosen in W+1 and broadcast in
W+4. The trap slot of an exception or interrupt appears on the retire port in F,
with the pc and instruction of the head, the trap vector as next pc and no
register write. The interrupt code is 11. A refetch shows nothing on the retire
port.

The following rules decide between requests that meet:

* A mispredict whose branch is killed by a flush already decided is ignored. The
  commit limit is the record of that flush.
* A full flush and a mispredict of one thread decided in one cycle: the full
  flush wins and the mispredict is dropped. This includes a head event chosen
  in the cycle of the completion, whose flush follows three cycles later.
* An older mispredict of a thread that is waiting for, or being served by, the
  walker retargets the walk when it has no checkpoint, and cancels it when it has
  one, because the restore covers every register the walk had still to free.
* Flushes of different threads are independent, and two can be broadcast in one
  cycle.
* ``cp_release_o`` is sent, one cycle after the completion, for a branch that
  resolves correctly and holds a checkpoint, unless a flush already decided or
  decided in the same cycle kills it.

Walk-back
---------

A walk-back flush makes the thread wait for the walker from F. There is one
walker. It serves one thread until its walk is done, then takes the next waiting
thread after the last one served, in round-robin order. Every step covers the
four positions below the walk pointer, youngest first in slot 0, stopping at the
boundary. A step decided in cycle d is on ``walk_o`` in d+1, so the first step of
an idle walker appears in F+2. Slots without a destination are not valid, and you
can see a step with ``walk_o.valid`` set and no valid slot. When
the last step is decided, the tail is set to the boundary, and the rows behind it
are released at the end of the next cycle. ``thread_block_o`` stays high while
that step is on ``walk_o``. The interface chapter (Recovery) gives the cycle in
which rename of the thread resumes.

The walker does not step a thread in a cycle in which a mispredict with a
checkpoint of that thread is decided, even when a head event of the same cycle
then drops the mispredict. It releases the thread and serves it again from the
same pointer, so the walk loses no entry and ends at most one cycle later. An
idle walker picks the next waiting thread from registered state, so no thread
steps in a cycle in which a restore cancels the walk of the thread picked.

A thread with a checkpoint restore sets its tail in F and releases its rows at
the end of F+1, and ``thread_block_o`` is high in F only.

Redirect log and thread control
-------------------------------

Every thread has a redirect log of four correct targets, in program order. A
taken mispredict removes the entries its flush kills and appends its own. A full
flush empties the log, and commit of the branch pops it. ``thread_block_o`` is
high while the log is full. The entries a mispredict keeps are counted from the
registered head of the log, before the pop of the same cycle. This is exact
because the popped entry belongs to a committing branch, which is older than
any branch completing in that cycle, and the ``LogPopNotTrimmed`` assertion
checks it.

``thread_block_o[T]`` is high while T is parked or stopped, while its commit
limit is set, in its flush cycle, while its last walk step is on ``walk_o``,
while its log is full and while a kill of it is pending.

A retiring WFI or a park write parks a running thread. A parked thread is woken
by its interrupt input or a wake write, and in-flight micro-ops of a parked
thread keep retiring. A start write to a stopped thread, or to one with a kill
pending, is held until the thread is stopped and the flush of its last kill is on
``flush_o``. ``RedirectResume`` with the start pc follows in the next cycle. A
kill and a start written together therefore stop the thread and start it again.
A park or wake written with a held start, or while it is held, acts on the
started thread, so the start can leave it parked. A kill written later cancels a
held start. A park or wake written with a kill, or while a kill is pending,
acts on the thread as it stands when no start is held, and the kill's flush then
stops it.

Timing
------

The commit choice is the latest signal of the cluster, because it waits for the
head window of every thread. It is kept off the long paths of recovery and of
the row release as follows:

* Recovery builds its flushes, redirects, restore, checkpoint release, commit
  limits, walk requests and log push as if no head event were chosen. The
  commit event of the cycle only gates them in front of their registers.
* The walker, and the truncation it drives, do not depend on the commit choice,
  and the walker's read port does not depend on the completion checks.
* The trim of the redirect log does not wait for the pop.
* The reorder buffer moves the tail on a truncation in the same cycle and
  releases the rows behind it one cycle later from registered state, so the
  owner bits and the free-row count start from flops.
* The head rows are registers, updated from the commit count and from a row
  allocated in the same cycle.

The synthesis chapter gives the figures of the cluster.

Assertions
----------

Every unit carries concurrent assertions through the ``ysmt_assert.svh``
macros. The main ones are:

============================  ================================================================
Assertion                     Checks
============================  ================================================================
``RowOwnedOnce``              Every ring slot in use names a row owned by its thread at the
                              right position, so no row has two owners
``NoRowLeak``                 Rows owned equal the rows the rings cover, the row the head
                              has left and the rows waiting for release after a truncation
``HeadRowsMatchRing``         The registered head rows equal the ring entries under the head
``CompletionMatchesEntry``    Every completion not killed in its cycle names a live entry
``CommitInOrder``             Each commit starts where the thread's last commit ended
``CommitWithinLimit``         No commit passes the commit limit
``SerializeAlone``            A serializing micro-op commits alone
``WalkerNotPastTarget``       The walker never steps past its boundary
``RetargetToOlder``           A retarget only moves the boundary to an older entry
``FlushWithRedirect``         A flush and its redirect are valid together
``NoValidInReset``            No valid output while ``rst_ni`` is low
============================  ================================================================

Unit test
---------

The unit testbench (``dv/unit/rob``) drives the whole cluster. It stands in for
rename (thread choice from ``thread_block_o``, R1 and R2 stages, room from
``rob_tail_room_o`` and ``rob_free_rows_o``, checkpoints), the execution units
(completions on the proper ports at random latencies, exceptions, refetches,
mispredicts, completions of killed micro-ops in the flush cycle), the register
file, and the register block (park, wake, kill, start) and interrupt lines. Its
model keeps a queue of expected entries per thread and checks every retire slot,
register release and register-file read in order, every flush, redirect, store
rewind, restore and checkpoint release, every walk step against the killed
entries, row reuse, the stopping rules and the commit limit, and the head wait
bound above. Each run resets the cluster once in mid-traffic and dispatches in
the first cycle after every reset. Run it from the top of the repository:

.. code-block:: sh

   bash scripts/unit.sh rob
   YSMT_UNIT_DEFINES="+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8 +define+YSMT_FP_SPARE=8" \
     YSMT_UNIT_BUILD=build/unit_small bash scripts/unit.sh rob

You can pass extra arguments to the simulation in ``YSMT_UNIT_ARGS``, for example
``+cycles=5000``, or ``+debug_from=N`` to print completions, dispatches and
flushes from cycle N. Every test prints its progress and ends with ``N passed, N
failed`` in its log, ``build/unit/rob_<test>_<seed>.log``.

================  ====  ===================================================================
Test              Seed  Traffic
================  ====  ===================================================================
``steady``        11    Few flushes, short latencies
``mispredict``    23    Dense branches, a third mispredicted, half with checkpoints
``nocheckpoint``  37    Mispredicts without checkpoints, so every one is walked back
``exceptions``    41    Exceptions, refetches and interrupts
``control``       53    Kills, starts, parks, wakes, serializing micro-ops and WFI
``pressure``      67    Long latencies that fill the reorder buffer
``control``       79    As above with ``+static=1``, which drives ``mode_static_i`` high
``headrace``      83    Head events decided in the cycle of an ALU/BR completion
``headrace``      89    As above on another seed
================  ====  ===================================================================

All nine runs pass at 20,000 cycles in the full build, with assertions on. The
testbench ties ``replay_apply_i`` low, so the miss throttle is not exercised by
the unit test.
