Schedule
========

The schedule cluster (``ysmt_schedule``) holds dispatched micro-ops until their
sources are ready, picks one micro-op per issue port per cycle, presents it on
``issue_o`` in the following cycle and drives the eight wakeup buses. It is built
from four instances of one issue queue (``ysmt_issue_queue``, with a select block
``ysmt_select`` per port), the wakeup bus unit (``ysmt_wakeup``) and the issue
registers (``ysmt_issue_stage``).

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
folds the wakeup buses of the dispatch cycle into the source ready bits, so the
queue does not compare new entries against the buses.

Select
------

Each port selects independently in cycle S, from the registered state of its queue
and ``div_idle_i``. The rules are:

1. An entry requests the port when it is valid, bound to the port, not yet
   issued and has both sources ready. A divide also needs ``div_idle_i`` of its
   thread high and no divide of its thread issued in the previous cycle.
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
so dependent ALU micro-ops issue back to back. The poison
field of every bus is zero until the replay unit exists.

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

An issued entry that carries poison bits is kept instead of being freed. This
only happens once the replay unit sets poison. The replay unit can also mask
entries from select with a poison mask per thread (``poison_mask_i``), which is
tied to zero in this cluster.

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
the path from a ready flop back to a ready flop arrives at 1439 ps, with 1651 ps
of slack at 3.125 ns. In the engine the ALU buses also reach the other three
queues and rename, which adds fanout buffering to the bus segment of the loop.

Verification
------------

The unit testbench in ``dv/unit/issue_queue`` drives random dispatch, wakeup,
divider and flush traffic, with a reset in mid-traffic, into one queue and
compares every grant, every wakeup and the occupancy outputs with a reference
model of the rules above. It also checks the progress bound, that every
dispatched micro-op is issued exactly once or killed, and that back-to-back
issue occurs. A directed cluster test checks the bus latencies, back-to-back
issue across IQ0 and IQ1, and that a flush at every stage of a delayed or late
wakeup keeps it off the bus. Run both with:

.. code-block:: sh

   dv/unit/issue_queue/run.sh
   YSMT_NUM_THREADS=2 dv/unit/issue_queue/run.sh

Every run ends with a line ``N passed, N failed``. The queue tests count one test
per named seed (1, 7, 42, 4242 and 20261220) and queue, and the cluster test one
per directed case.

The poison bits, the poison mask and the holding of poisoned entries are wired
but not exercised, because every bus carries zero poison until the replay unit
exists.
