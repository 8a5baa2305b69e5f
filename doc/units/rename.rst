Rename and dispatch
===================

The rename cluster (``ysmt_rename_dispatch``) picks one thread per cycle, takes
up to four micro-ops of that thread from the front end, renames them in two
stages and dispatches them to the reorder buffer and the issue queues at the end
of the second stage. It is built from these units:

========================  ====================================================
Unit                      Job
========================  ====================================================
``ysmt_dispatch``         Thread choice, admission, serialization, port binding
``ysmt_partition``        Allowances from the physical limits and the shares,
                          store credits
``ysmt_rename``           R1 map reads and allocation, R2 ready bits,
                          checkpoint and dispatch
``ysmt_map_table``        Integer and FP map per thread
``ysmt_free_list``        One per class: free registers, allocation masks,
                          per-thread register counts
``ysmt_busy_table``       One per class: ready bit and poison bits per register
``ysmt_checkpoint``       24 map snapshots in a 1R1W RAM
========================  ====================================================

Pipeline
--------

A group of thread T moves through three cycles.

=========  ============================================================================
Cycle      What happens
=========  ============================================================================
t          T is chosen for the next cycle, from registered state and ``fe_valid_i``
R1 = t+1   The group is read, its longest fitting prefix is admitted and
           ``fe_accept_o[T]`` returns the count. Sources and old destinations are
           read from the map with a bypass from the R2 group, new registers are
           taken from the free lists, and dependences inside the group are resolved
R2 = t+2   Source ready bits are read from the busy tables with a bypass from this
           cycle's wakeup buses. ``dispatch_o`` is valid. At the end of the cycle the
           map, the busy bits, the allocation masks, the checkpoint snapshot, the
           ROB and the queues are all written
=========  ============================================================================

Nothing of a group is visible anywhere before the end of R2. A flush of T in any
cycle zeroes ``fe_accept_o[T]``, drops T's group in R2 from ``dispatch_o`` and
returns its new registers to the free lists on the same edge. Groups of other
threads are not touched.

Thread choice
-------------

A thread is eligible for the next cycle when the front end presents a group for
it, ``thread_block_i`` is low, no flush of it is in progress, no serializing
micro-op of it is in flight, and its next micro-op fits its own allowances for
the next cycle. For the thread in R1 the next micro-op is the first one not
taken this cycle. When R1 takes the whole group, the next micro-op is not
known yet, and the thread is eligible while every resource that the taken
group needed has room (its queues, register classes, store credits and the
ROB). The guess is wrong only when the next micro-op needs something the group
did not, and then that cycle admits nothing. From the next cycle the first
micro-op is presented, so the thread is not chosen again until it fits. A
lone thread therefore renames in every cycle even when some resource it does
not use is full.

When an allowance cuts the R1 group short (a resource, not the branch or
serialization rules), the thread is not eligible for the next cycle. It records
what the rest of the presented group needs of every resource and becomes
eligible again once its registered allowances cover that, or after three
cycles. Without this, a thread bound by one issue queue would take the rename
slot in almost every cycle for the single entry that its port frees, and starve
the other threads. The bound keeps a thread whose cap is smaller than its group
renaming. In ``mt_eligibility_fq`` (``make test``) the integer thread keeps 59.2%
of the rename rate it has alone while three FP threads wait for FQ room, where
it kept 32.1% without the wait.

Among the eligible threads the one with the fewest micro-ops in flight wins
(``rob_count_i`` plus its micro-ops in R1 and R2). Ties go to the first thread at
or after a rotating pointer, which moves past every winner. The order of threads
is kept in one preference matrix. In static mode (``mode_static_i``) the matrix
holds the pointer order alone, so the choice is round-robin among the eligible
threads, and eligibility depends only on the thread's own allowances.

The admitted length of the R1 group is known late in the cycle, after the
allowance compares, and the eligibility of every thread and the preference
matrix both depend on it. The unit therefore works out for every length from
0 to ``Width`` whether ALU1 leads the ALU order after a group of that length
(the shared order in dynamic mode, the R1 thread's own order in static mode),
which decides whether a thread's next ALU micro-op needs IQ0 or IQ1, and how
the difference of micro-ops in flight of every pair compares with the length.
The admitted length, one bit per length in ``admit_length``, then only selects
among these. The next micro-op of each thread is fitted to both ALU queues,
and the leading port selects between the two results.

Age guard
---------

The age guard implements the rule of the same name in the interface chapter.
It is built so that the choice itself only gains a priority on flags that are
ready early in the cycle. The choice path from the R2 partition state and
from ``fe_group_i`` to ``sel_thread_q`` is the worst path of the engine, so the
guard never reads the choice of the same cycle.

=================  ==========================================================================
Signal             Meaning
=================  ==========================================================================
``under``          Micro-ops in flight, with the R1 group, below ``rob_minimum_i``. The
                   difference is taken from registers and only compared with the R1 count
``passable_q``     ``eligible & under`` of the previous cycle's choice
``passed``         ``passable_q`` of every thread but ``sel_thread_q``, so the thread was
                   passed over at the previous choice
``age_q``          Consecutive passes up to the choice two cycles back, 9 bits, saturating
``aged_q``         ``age_d`` (passes up to the previous choice) reaches ``rename_age_i - 1``
``aged``           ``aged_q & passed``, the thread has been passed over at the last
                   ``rename_age_i`` choices
``older_q``        ``age_d`` of one thread above that of another, for every pair
=================  ==========================================================================

``aged`` enters the preference matrix. An aged thread is preferred to one that
is not, and of two aged threads the older is preferred, equal ages by the
pointer, in both modes. The rest of the matrix is unchanged. Two threads that
are both aged were both passed over at the previous choice, so their ages grew
by one together and ``older_q``, compared a cycle earlier, still orders them.
Two threads have equal ages when neither is older than the other, so equality
needs no flops of its own. Because ``aged`` and the order come from flops and the
registered choice, the change adds one AND-OR term behind the comparison of
micro-ops in flight, and the 9-bit comparisons end in flops. ``under`` is the only new logic that waits for the R1 count, and it ends
in the ``passable_q`` flop.

``ysmt_rename_dispatch`` gives the ROB minimum in force, the ``SHARE(T,0)``
minimum or the static quarter, on ``rob_minimum_i``. ``rename_age_i`` comes from
``RENAME_AGE`` in ``ysmt_regs``. The value read in a cycle sets ``aged_q`` for the
next one, which is why a write applies to choices from the second cycle after
its access phase. A limit of zero keeps ``aged_q`` low, and the choice is then the
one without the guard.

A thread under its ROB minimum passes through ``age_d`` values 1 to A before it is
aged. After that only an aged thread at least as old can be chosen ahead of it,
and that thread restarts at zero, so it is chosen after at most
``NumThreads - 1`` more choices. Ages never go past A + 3, so the ninth bit
keeps them from saturating and aged threads compare by their true age.
``AgeWithinBound`` checks ``age_d <= rename_age_i + NumThreads - 1`` in every
cycle, once the limit has been steady for eight cycles. ``AgedGoesFirst`` checks
that the winner is aged whenever an eligible thread is, and ``AgedOldestFirst``
that no eligible aged thread is older than an aged winner.

The reset limit of 16 gives a bound of 19 passes. It is far above the three
passes that the rotating pointer allows, so the guard stays out of the way of
threads that take turns normally, and every target is still met.
The table gives the top-level tests (``make test``) run with the guard at its
reset value.

==================================  ================================  ============
Test                                Figure                            Target
==================================  ================================  ============
``mt_rename_bandwidth``             4.000 micro-ops per cycle         3.5 or more
``mt_fairness_identical``           Largest deviation 0.59%           Within 5%
``fairness_missing_dynamic``        Others keep 100.1%                85% or more
``fairness_missing_static``         Others keep 99.4%                 85% or more
``mt_double_flush_last_reg_s22``    Longest wait of a thread below    No target
                                    its minimums, 9 cycles
==================================  ================================  ============

In the last ``make test`` run without the guard the longest wait in
``mt_double_flush_last_reg_s22`` was 344 cycles, and the other four figures were
4.000, 0.37%, 101.0% and 99.4%. The reference of the thread choice in the
rename cluster test models the guard and checks the bound in every wait. Its
``choice age`` cases run it with a ROB minimum of 32 and limits of 1, 2, 3, 16,
255 and 0, and of 1, 2 and 3 in static mode. ``choice age write`` changes the
limit in mid-traffic, through 1, 2, 3, 255, 4, 2, 0, 1, 3 and 16.

Admission
---------

R1 compares the group's running counts with allowances of 0 to 4 per resource,
registered one cycle earlier by ``ysmt_partition``. Each allowance is the
smaller of a physical allowance and a share allowance, both computed from
registered occupancy minus what the groups in R1 and R2 already took, with no
fixed reserve.

===================  ====================================================================
Resource             Physical allowance for the next cycle
===================  ====================================================================
Integer, FP regs     Candidates in the free list's buffer after this cycle, capped at 4
ROB                  4 when a free row remains after placing the R2 and R1 groups and
                     the share allows a new row, otherwise the room left in the
                     thread's tail row
Each issue queue     ``queue_free_i[q]`` minus the R2 and R1 writes to q, 0 to 4. The R2
                     counts are registered as zero when R1 admits nothing, so
                     the subtraction needs no R2 valid bit
Store credits        ``SqEntries`` minus stores dispatched and not released, minus the
                     thread's stores in R2 and R1, 0 to 4
Serialization        The thread has an empty ROB and nothing in R1 or R2
===================  ====================================================================

The prefix also ends before a second branch or jump, before a serializing
micro-op in any slot but the first, and after a serializing micro-op in slot 0.

Shares
------

The share allowance applies the allocation rule of the interface chapter to
the seven resources of every thread. ``ysmt_partition`` computes it in two
parts so that the R1 group enters only at the end:

#. From registers, for every thread U and resource R: the occupancy ``held``
   (the status count plus U's group in R2; the register counts already hold
   it), the units U keeps from the pool (``held`` raised to its minimum when U
   is running) and U's shortfall below its minimum. For every thread T this
   gives the room under its cap and the room in the pool after every other
   thread's kept units, both saturated to 0..8.
#. Late, from the R1 group's counts: T's own group is subtracted from both
   rooms. Another thread's group reduces T's pool room only by the part of it
   that exceeds that thread's shortfall, because the shortfall was already
   kept for it.

The ROB occupancy is four units per row held, from ``rob_count_i`` and
``rob_tail_room_i``, and a group takes four units when it opens a row. The
effective minimum and cap are the share registers, a quarter of every pool in
static mode, and a miss-throttled thread uses its minimum as its cap. The
thread state comes from ``thread_state_i``, so a parked or stopped thread keeps
nothing beyond what it holds.

Ports are bound in R1. The k-th ALU micro-op of a group goes to the k-th port of
an order of ALU0, ALU1 and ALU/BR, wrapping after three. Branches, jumps and
serializing micro-ops go to ALU/BR. A micro-op with a front-end exception is
renamed without a destination and goes to ``PortNone``.

In dynamic mode the order is sorted by ``alu_port_load_i`` plus the
micro-ops of any class bound to each port in the R2 group and in the R1 group
as admitted, ties in the order ALU0, ALU1, ALU/BR. One order is shared by every thread, so the loads of
all threads decide where a thread's micro-ops go.

In static mode every thread keeps its own order, a rotation of ALU0, ALU1,
ALU/BR that starts at ALU0 after reset. When a group is admitted, its thread's
rotation advances by the number of ALU micro-ops admitted, modulo three. A
thread's ALU micro-ops therefore take the three ports in turn, and their
binding depends only on that thread's own micro-ops.

Both kinds of order are registered. R1 selects the thread's own order with the
registered thread index, in parallel with the group read, so admission of the
same cycle waits for neither. The rotation is kept in both modes, so a switch
to static mode takes effect with the next group.

Map tables
----------

Each thread has an integer map of x1 to x31 and an FP map of f0 to f31. x0 is
not stored and always reads physical register 0. At reset thread T maps x(i) to
``1 + 31*T + i - 1`` and f(i) to ``32*T + i``. Three writers can act in one
cycle, always on different threads: dispatch (later slots win), a walk-back step
(the oldest entry of the step wins) and a checkpoint restore (the whole thread).

The engine holds the maps of every thread. ``HeldThreads`` is lowered only for
the reduced layout of the synthesis chapter, and a thread numbered
``HeldThreads`` or above then keeps its reset map and ignores its writes.

Free lists
----------

A free list is a bit vector of available registers and a buffer of up to eight
candidates. Every cycle a tree finds the four lowest available registers of the
registered vector, and as many as fit are moved into the buffer. R1 takes up to
four registers from the head of the buffer. The number offered in a cycle is
therefore at least ``min(4, F - n)``, where F is the number of free registers in
the previous cycle and n the number taken in it, wherever the free registers lie.
Any number of registers can be freed in a cycle, since frees are ORed into the
vector. A register in the buffer counts as free.

An allocation mask per checkpoint and class holds the registers that the
checkpoint's thread dispatched into since the checkpoint was taken. Each
dispatched register is added to every active mask of its thread. The registers
of slots after the branch also go into the new checkpoint's mask, and those of
earlier slots do not. Every freed register (commit, walk-back, restore, squash)
is cleared from every mask, and a mask is cleared when its checkpoint is
released.

``int_regs_o[T]`` and ``fp_regs_o[T]`` count the destinations of T in flight,
from allocation in R1 to their release by commit, walk-back, restore or squash.
The free list keeps the owning thread of every register for this. A restore is
subtracted one cycle after its registers are freed.

Busy tables
-----------

A busy table holds a ready bit and ``PoisonW`` poison bits per register. A
register is marked busy when it is dispatched and ready at the end of a cycle in
which a bus of its class carries its tag. All registers are ready after reset.
The poison bits are written from the buses and read in R2 but not used yet.

Checkpoints
-----------

A branch or jump in R2 takes the lowest free checkpoint when one is free and its
thread holds fewer than eight, or fewer than ``StaticCheckpointsPerThread`` (six)
in static mode, which ``mode_static_i`` selects. The snapshot is the thread's map as it stands
after the branch's own slot (504 bits) and is written to the RAM on the dispatch
edge, together with the branch's sequence number from ``rob_alloc_i``. A
checkpoint is released by ``cp_release_i``, by ``restore_i``, by a flush of its
thread that kills its branch, and by any flush with ``all`` set.

A restore reads the RAM in the cycle of ``restore_i`` and writes the thread's map
at the end of the next cycle. The allocation mask is freed in the cycle of
``restore_i``. Rename of the thread can resume in the cycle after that.

Interfaces
----------

==========================  ===  ===================================================
Port                        Dir  Use
==========================  ===  ===================================================
``fe_valid_i``,             in   Front-end groups, one per thread
``fe_count_i``,
``fe_group_i``
``fe_accept_o``             out  Micro-ops taken in R1, zero for every other thread
``thread_block_i``          in   Threads that must not be renamed
``rob_count_i``,            in   Registered ROB occupancy, counting groups dispatched
``rob_free_rows_i``,             up to the previous cycle
``rob_tail_room_i``
``rob_alloc_i``             in   Sequence numbers of the slots of ``dispatch_o``
``queue_free_i``,           in   Registered queue occupancy, free entries per queue and
``queue_count_i``,               entries per thread
``alu_port_load_i``
``mode_static_i``,          in   Static mode and the share registers
``shares_i``
``thread_state_i``          in   Thread states, so that only running threads keep their
                                 minimums
``miss_throttled_i``        in   Miss throttle per thread from the commit cluster
``wakeup_i``                in   Wakeup buses, marking registers ready
``flush_i``                 in   Flushes, squashing R1 and R2 and killing checkpoints
``commit_release_i``        in   Old registers freed by commit
``walk_i``                  in   Walk-back step, written to the map and freed
``restore_i``               in   Checkpoint restore of a mispredicted branch
``cp_release_i``            in   Release of a correctly resolved branch's checkpoint
``sq_rewind_i``,            in   Store index rewind on a flush, drained stores
``sq_release_i``
``dispatch_o``              out  The R2 group, valid only when not flushed
``int_regs_o``,             out  Destinations in flight per thread
``fp_regs_o``
==========================  ===  ===================================================

The cluster relies on these rules of its neighbours, and asserts most of them:

* ``cp_release_i`` and ``restore_i`` name only active checkpoints. A release that
  arrives after a flush killed the checkpoint is an error, because the
  checkpoint can already belong to another branch.
* A restore and a walk-back step never act on the same thread in one cycle, and
  neither acts on a thread whose group is in R2.
* ``thread_block_i[T]`` is high in the cycle of a restore of T and for the whole
  of a walk-back of T, up to and including its last step.
* A wakeup bus never carries a register that is dispatched in the same cycle.

Verification
------------

The units carry concurrent assertions for their handshakes and invariants. The
ones a verifier should know are:

==========================  ============================================================
Assertion                   Property
==========================  ============================================================
``AllocOnlyFree``           Every register handed out was free, checked against a shadow
                            free set that is updated only by allocations and frees
``FreeMatchesShadow``       Vector and buffer together hold exactly the shadow free set,
                            so nothing is lost or duplicated in the buffer
``NoDoubleFree``            No freed register was already free
``MaskNeverFree``           No allocation mask holds a free register
``IntMappedNotFree``,       No register in a map or in the dispatched group is free, so a
``FpMappedNotFree``         register is exactly one of free, mapped or awaiting release
``AtMostEightPerThread``    Checkpoints per thread
``AcceptWithinCount``       ``fe_accept_o[T]`` never exceeds ``fe_count_i[T]``
``AgeWithinBound``          No thread under its ROB minimum is passed over in more than
                            ``rename_age_i + NumThreads - 1`` consecutive choices
``AgedGoesFirst``           An aged eligible thread is never passed over for one that is
                            not aged
``TakeWithinCap``           A group never takes a unit of a resource past the cap its
                            allowance was computed with
``NoDispatchInFlushCycle``  No group of a flushed thread is dispatched
==========================  ============================================================

Two testbenches exercise the cluster. Run them from the repository root:

.. code-block:: text

   bash scripts/unit.sh free_list
   bash scripts/unit.sh rename

The free-list test builds the integer and FP lists in the full and the
two-thread configuration. On six named seeds it runs random allocation, free,
checkpoint, restore and release traffic with resets in mid-traffic, drains the
pool back to back down to the last register, frees many registers in one cycle,
and frees twelve registers at the top, the bottom, in the middle and strided
across the pool before taking them four per cycle. Its model, written in the
testbench, checks the free set, every candidate, the per-thread counts and the
offered count rule above in every cycle.

The cluster test runs one thread with back-to-back groups and flushes taken
while the next groups sit in R1 and R2, then four threads with random
mispredicts (with and without a checkpoint), exceptions at the head, checkpoint
exhaustion and walk-backs, each on five seeds. It checks every dispatched source,
old destination, ready bit and store index against its own map model, and after
a drain that every register has returned and the counts are zero. A bandwidth
case checks that one thread of independent ALU micro-ops renames at least 780
micro-ops in 200 cycles in the full configuration (it reaches 800). The
two-thread configuration has only eight spare registers per class, so there the
case only reports its rate.

A reference of the thread choice runs in every case. In each cycle it reads
the eligible threads of ``ysmt_dispatch`` and checks that each of them presents
a group, is neither blocked nor flushed, and has no serializing micro-op in R1,
R2 or the reorder buffer. It predicts the chosen thread from the rule above,
counting the micro-ops in flight as ``rob_count_i`` plus ``fe_accept_o`` of this
cycle and of the previous one, with its own rotating pointer. The prediction
must be the thread in R1 in the next cycle, and no other thread may have
micro-ops accepted. The testbench does not model the allowances, so in the
random cases a thread that meets these conditions is taken as eligible when the
unit says so.

Three cases drive micro-ops of class ``UopNone`` without registers, so that no
allowance can bind. In them the eligible threads must be exactly those that
present a group, and every thread's group size is drawn from one to four.

==================  ===========================================  ===================================
Case                Stimulus                                     Must be reached
==================  ===========================================  ===================================
choice ties         Every thread, front end idle 40% of cycles   A tie settled by the pointer after
                                                                 each thread has won
choice in flight    Commits held for 20 cycles in every 50       A choice that changes when the group
                                                                 in R1 has one micro-op less, and
                                                                 one for the group in R2
choice static       Static mode, front end idle 40% of cycles    A choice where the rotation differs
                                                                 from the fewest in flight
==================  ===========================================  ===================================

Every other case drives shares that never bind (minimum zero, cap the pool). The
``shares`` case runs every thread under uneven shares (thread 0 has an eighth of
each pool as minimum and half of it as cap, the others a thirty-second as
minimum and an eighth or a sixteenth of the pool as cap). In every cycle it checks
that no thread holds more integer registers, FP registers or ROB rows than its
cap, and that the free units of each of these resources still cover the unmet
minimums of all threads. It fails when no thread reaches one of these caps, and
each thread must rename at least 100 micro-ops in the 3,000 cycles. The testbench has no issue queues, so it does not check the
queue shares.

In every case a group that opens a reorder buffer row must find one in the
free rows of the previous cycle, less the rows opened by the two groups taken
before it. A group that fits in its thread's tail row needs no free row. The
``reorder buffer rows`` case fills the buffer with commits held, and its
groups of four micro-ops keep every tail row full. The ``reorder buffer tail``
case runs one thread of short groups of ``UopNone`` micro-ops, fills the
buffer and then lets commits through in about one cycle in four, so the thread's
groups follow each other into its last free row with partly filled tail rows.
It must reach 100 back-to-back groups taken while at most one free row was
left for them.
