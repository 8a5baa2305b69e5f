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
by a running thread and within its allowances, and without a group every count
is zero. The mode and the share registers keep their reset-time values and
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
   ``partition_minimum``     A thread that has run since reset is allowed in     83 s        ``MinimumAllowed``
                             every cycle at least what it lacks of its minimum
                             (at most four units), whatever the other threads
                             hold
   ========================  ==================================================  ==========  ========================

The time column gives the process time that SymbiYosys reports for each
proof, which is the CPU time of Yosys and the solver (``make formal``, 158 s
for the five proofs). It was measured at a load average of about 40 on eight
cores, where the proofs took seven to eleven minutes of wall-clock time each.
On such a load ``partition_minimum`` passes the runner's default limit of
300 s, so ``FORMAL_TIMEOUT`` must be raised when the machine is shared.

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
from, the R2 stage holds zero counts when it is empty, and the pool covers
what every thread holds plus the unmet minimums of the threads running since
reset.

The twins are concurrent assertions in the checkers ``ysmt_props_issue_queue``,
``ysmt_props_select``, ``ysmt_props_cone`` and ``ysmt_props_partition`` of
``dv/props``. ``dv/props/ysmt_props_schedule_bind.sv`` binds the first three
into every issue queue, every select block and the schedule cluster, and the
partition checker carries its own bind, so they run in every top-level test. They check all entries of the full-size queues
instead of one watched micro-op. ``CapHeld`` allows for share writes and the
miss throttle: occupancy above a cap that held for a cycle must not grow.
``MinimumAllowed`` applies while the shares have not changed since reset and
the thread has run since reset, and for the register pools it is bounded by
the free registers that the free list offers.
