Schedule
========

The schedule cluster (``ysmt_schedule``) holds dispatched micro-ops until their
sources are ready, picks one micro-op per issue port per cycle, presents it on
``issue_o`` in the following cycle and drives the eight wakeup buses. It is built
from four instances of one issue queue (``ysmt_issue_queue``, with a select block
``ysmt_select`` per port), the wakeup bus unit (``ysmt_wakeup``), the issue
registers (``ysmt_issue_stage``) and the replay unit (``ysmt_replay``).

Queues
------

=====  =======  =================  ===============================================
Queue  Entries  Ports              Extra payload
=====  =======  =================  ===============================================
IQ0    24       ALU0, ALU/BR       pc and predicted next pc
IQ1    24       ALU1, MDU          none
MQ     32       LD, STA            store index
FQ     24       FP                 none
=====  =======  =================  ===============================================

Every entry holds its bound port, thread, sequence number, ROB index, class,
instruction word, two source tags with their classes, a ready bit and
``PoisonW`` poison bits per source, and the destination tag and class. A source
of class ``RegNone`` is ready when it is written.

A queue takes up to four writes per cycle, one for every dispatch slot whose port
belongs to it. The slots are written into the lowest free entries in slot order.
The sequence number and ROB index come from ``rob_alloc_i``. Rename already
folds the wakeup buses and the applied load status of the dispatch cycle into
the source ready and poison bits, so the queue does not compare new entries
against the buses.

Select
------

Each port selects independently in cycle S, from the registered state of its queue
and ``div_idle_i``. The rules are:

1. An entry requests the port when it is valid, bound to the port, not yet
   issued, has both sources ready and carries no poison bit that the poison mask
   of its thread covers. A divide also needs ``div_idle_i`` of its thread high
   and no divide of its thread issued in the previous cycle.
2. For each thread, the oldest requesting entry is its candidate. An age matrix
   orders the entries of one thread. New entries are younger than every entry of
   their thread, and earlier slots of a group are older than later ones.
3. A rotating pointer per port picks among the candidates, starting at the
   pointer's thread. After every grant the pointer moves to the thread after the
   winner. It resets to thread 0.

A thread whose candidate stays eligible is therefore granted within
``NumThreads`` cycles, however many entries the other threads hold. The two
ports of a queue never grant the same entry, because every entry is bound to one
port at dispatch.

Wakeup
------

A source becomes ready at the end of the cycle in which a bus of its class
carries its tag. The buses are driven as follows.

=====  ======  =========================================  =========
Index  Bus     Producer                                   Driven in
=====  ======  =========================================  =========
0      ALU0    ALU0 grant                                 S
1      ALU/BR  ALU/BR grant                               S
2      ALU1    ALU1 grant                                 S
3      MUL     MDU grant of a multiply                    S+2
4      LD      LD grant, hit assumed                      S+3
5      FP      FP grant                                   S+1
6      DIV     Completion on ``cpl_i[7]`` in cycle c      c+1
7      REFILL  Completion on ``cpl_i[8]`` in cycle c      c+1
=====  ======  =========================================  =========

Only a producer with a destination drives a bus, so stores and most branches
drive none. A dependent of an ALU micro-op selected in S can be selected in S+1,
so dependent ALU micro-ops issue back to back.

A source woken by a bus takes the bus's poison bits. The ALU buses carry the
poison of the granted entry, the FP bus the bits its issue register still
holds, and the LD bus only the load's own bit. The MUL, DIV and REFILL buses
carry none.

Issue timing
------------

========  ======================================================================
Cycle     Event
========  ======================================================================
S         The entry is granted and drives its zero-latency bus
S+1       The issue register presents the micro-op on ``issue_o``
End S+1   The entry is freed
S+2       The freed entry is counted in ``queue_free_o``
========  ======================================================================

Two kinds of issued entry are not freed at the end of S+1. An entry whose
micro-op carries the bit of a miss or conflict applied in S+1 returns to waiting,
because its port valid is lowered and the source with the bit is busy again. A
load in MQ is kept, issued, until its status is applied in S+5. A hit or a miss
frees it then, and a conflict returns it to ready, so it can be selected again
from S+6.

Flushes
-------

A flush of thread T with boundary B (``flush_i[T]``, cycle F) acts as follows.

* Every entry of T that the flush kills is invalidated at the end of F, and its
  credit appears in ``queue_free_o`` in F+1.
* Select in F does not look at the flush, so a killed entry can still win its
  port in F. It is then not presented and drives no bus, and the port issues
  nothing in F+1. The pointer moves as for any grant.
* The issue register drops a micro-op that a flush in F kills while it is being
  presented in F.
* Delayed wakeups (MUL, LD, FP) and late wakeups (DIV, REFILL) carry thread and
  sequence number. They are dropped at every stage, including the cycle in which
  they would reach the bus, so a killed producer never marks a register ready.

Rename must not dispatch a group of T in a cycle in which ``flush_i[T]`` is
valid. The queue drops such a group and reports an assertion failure.

Occupancy outputs
-----------------

All three outputs are registered and describe the entries at the start of the
cycle.

=======================  ======================================================
Output                   Value
=======================  ======================================================
``queue_free_o[q]``      Entries of queue q that are not valid
``alu_port_load_o[p]``   Valid entries bound to ALU port p that have not been
                         granted (index by ``port_e``: ALU0, ALU/BR, ALU1)
``queue_count_o[t][q]``  Valid entries of thread t in queue q
=======================  ======================================================

Replay
------

The LD bus assumes that every load hits. The replay unit corrects the
speculation when the LSU reports a miss or a bank conflict on
``load_status_i`` in S+4. It keeps a record of every load that is presented on
the LD port, with thread, sequence number, ROB index and poison bit, from S+1 to
S+4. A record is dropped when a flush kills its load. In S+4 the record is
checked against the status, and the status of a live load is registered and
applied in S+5 (``replay_apply_o``), unless a flush of that cycle kills the load.

The poison bit of a load is ``W mod 3``, where W = S+3 is the cycle of its LD bus
and the count starts at 0 in the first cycle after reset. Three bits are
enough, because a bit is live from W until its status is applied in W+2.

.. table:: Effect of an applied status with bit k

   ========================  =============================  =================================
   State                     ``LoadHit``                    ``LoadMiss``, ``LoadConflict``
   ========================  =============================  =================================
   Queue sources             Bit k is cleared               Sources with bit k become busy,
                                                            with their poison cleared
   Busy tables               Bit k is cleared               Registers with bit k become busy,
                                                            with their poison cleared
   Select                    No change                      Every entry with bit k is masked
   Issue registers (S+1)     Bit k is cleared               A micro-op with bit k is dropped
   The load's MQ entry       Freed                          Freed on a miss, ready again on a
                                                            conflict
   ========================  =============================  =================================

The clear and the cancel also apply to the values written at the end of the
same cycle: the sources woken by a bus of that cycle, the sources written by
dispatch and the issue registers written by select. Poison is carried by the
issue registers and by the first stage of the MUL and LD delay lines, and only
the bit applied in S+1, so a micro-op dropped in S+1 also drops its delayed
wakeup and never drives its FP bus. A load that misses leaves MQ and wakes its
dependents with its REFILL completion.

A dropped micro-op counts as one replayed issue of its thread, and so does every
applied conflict. The counts are read in ``THREAD_REPLAYED`` and in
``status_o.replayed``. They also raise the thread's replay level, which sets
the replay throttle as the interface chapter describes.

The poison mask of thread T is all ones while T is throttled, which keeps
every entry of T with a live bit from select, and it has bit k in every thread
while a miss or conflict with bit k is applied. The mask is formed from
registers only, so it does not lengthen the select loop. It does not wait for
the flush check of the applied load, which is harmless because only that
load's cone carries its bit, and the same flush kills the cone.

Timing
------

The loop from the ready bits through request, per-thread oldest, rotating pick,
grant, destination tag mux, bus and tag compare back to the ready bits must close
in one cycle. Only the divider mask and the per-thread poison mask (both
registered) are ANDed into the request. Flush kills, occupancy counts and the
payload mux hang off the loop and do not feed it.

The loop is measured by ``make synth`` on IQ0 alone, inside a harness that
feeds its ALU0 and ALU/BR wakeup buses back from its own grants. The synthesis
chapter gives the flow, the figures and what they leave out. Before placement
the path from a ready flop back to a ready flop arrives at 1435 ps, with 1655 ps
of slack at 3.125 ns, with the replay clear, cancel and poison mask in place
(``make synth-ysmt_issue_queue``). In the engine the ALU buses also reach the other three
queues and rename, which adds fanout buffering to the bus segment of the loop.

Verification
------------

The unit testbench in ``dv/unit/issue_queue`` drives random dispatch, wakeup,
divider and flush traffic, with a reset in mid-traffic, into one queue and
compares every grant, every wakeup and the occupancy outputs with a reference
model of the rules above. The testbench also stands in for the replay unit and
rename. Loads on the LD bus take the bit of their cycle, a status is applied
two cycles later (half of them hits, a quarter misses, a quarter conflicts),
and each thread is throttled now and then. The model carries the poison of
every source, clears and cancels it, holds issued entries and loads as the
replay table above gives, and drops the delayed wakeups of dropped micro-ops.
The test also checks the progress bound, that every dispatched micro-op is
freed exactly once or killed, and that back-to-back issue occurs.

A directed cluster test checks the bus latencies, back-to-back issue across
IQ0 and IQ1, and that a flush at every stage of a delayed or late wakeup keeps
it off the bus. It answers every load presented on the LD port with a status in
S+4 and a miss with a REFILL completion three cycles after its status is
applied, and it reads sources at dispatch as rename does. The replay cases
are these.

.. table:: Replay cases of the cluster test

   ===========================================  ============================================
   Case                                         Checks
   ===========================================  ============================================
   Poison bit of the load wakeup                Bit of four loads in a row and its reuse,
                                                ``replay_apply_o`` of each hit
   Poison along a chain, cleared on hit         ALU bus poison along a chain, and a later
                                                miss with the same bit spares the chain
   Dispatch in the shadow (hit, miss)           Dispatch in S+3, S+4 and S+5 of a load
   Dependents on every port (three statuses)    Dropped issues on every port, no FP or MUL
                                                bus, reselection, replayed counts, credits
   Flush of a held load (S+2 to S+6)            Ignored status, no refill wakeup, credits
   Sequence number reused after a flush         The killed load's status is not applied to
                                                the new load with its number
   Throttled thread (three statuses)            Rule 12 timing, the other thread unchanged
   Throttle set and released                    Throttle in the cycle after the conflict,
                                                release by the decay
   ===========================================  ============================================

Run both with:

.. code-block:: sh

   bash scripts/unit.sh issue_queue
   YSMT_UNIT_DEFINES=+define+YSMT_NUM_THREADS=2 bash scripts/unit.sh issue_queue

Every run ends with a line ``N passed, N failed``. The queue tests count one test
per named seed (1, 7, 42, 4242 and 20261220) and queue, and the cluster test one
per directed case. Both print named cover counts, and a count that stays at zero
fails its seed or the cluster's cover test.

The queue test does not check the poison that a queue puts on the wake output
of a delayed port, which only the wakeup unit reads. The cluster test does not
cover a micro-op issued before its thread's throttle was set. Replay is also
exercised by the top-level tests ``replay_*`` and by the random tests with
misses and conflicts.
