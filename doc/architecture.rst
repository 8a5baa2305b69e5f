Architecture
============

The engine renames, schedules and replays micro-ops for a four-thread RV64
out-of-order core. It takes decoded micro-ops from the front end, renames them
onto 256 integer and 192 FP physical registers, holds them in a 256-entry
reorder buffer shared by the four threads, and issues them from four issue
queues to seven execution ports. The front end, the register file, the
execution units and the LSU are outside the engine. Their timing at the ports
is given in the interface chapter.

.. code-block:: text

   front end (4 thread channels)
       |
   [thread choice] -> R1 -> R2 / dispatch ---> reorder buffer (64 rows x 4)
                       |        |                 ^            |
                  map tables  IQ0 IQ1 MQ FQ       |         commit (C)
                  free lists    |  select (S)     |            |
                  checkpoints   v                 |      retire port (C+2)
                         issue registers (S+1)    |
                                |                 |
           ALU0 ALU/BR ALU1 MDU LD STA FP --> completions (9 ports)

Clusters and units
------------------

The top ``ysmt_engine`` contains only wiring. It holds three clusters and the
register block.

.. table:: Units

   ========================  ========================  ==============================================
   Cluster                   Unit                      Job
   ========================  ========================  ==============================================
   ``ysmt_rename_dispatch``  ``ysmt_dispatch``         Chooses the thread to rename, admits a prefix
                                                       of its group, binds each micro-op to a port
   \                         ``ysmt_rename``           Two rename stages, dependences inside the
                                                       group, busy-table read
   \                         ``ysmt_map_table``        One map per thread and class
   \                         ``ysmt_free_list``        One per class, candidate buffer and
                                                       allocation masks per checkpoint
   \                         ``ysmt_busy_table``       One per class, ready bit per register
   \                         ``ysmt_checkpoint``       24 map snapshots, at most eight per thread,
                                                       six in static mode
   ``ysmt_commit_recovery``  ``ysmt_rob``              Row pool, per-thread row rings, completion
                                                       status, trace RAMs
   \                         ``ysmt_rob_commit``       Commit choice and commit limits
   \                         ``ysmt_recovery``         Mispredict restore, walk-back, exceptions,
                                                       interrupts, refetch, kill, park, wake, flush
                                                       broadcast, front-end redirect
   \                         ``ysmt_retire``           Retire port and register-file value read
   ``ysmt_schedule``         ``ysmt_issue_queue``      Queue with age matrix, wakeup and select,
                                                       instantiated four times
   \                         ``ysmt_wakeup``           Wakeup buses at the fixed latencies and the
                                                       two late buses
   \                         ``ysmt_issue_stage``      Issue registers of the seven ports, flush
                                                       gating
   ``ysmt_regs``                                       APB registers and counters
   ``ysmt_ram_1r1w``                                   1R1W RAM, behavioural, or register-file
                                                       macros in engine synthesis
   ========================  ========================  ==============================================

Identity and ordering
---------------------

A micro-op is named by its thread and its sequence number, the position in
the thread's logical queue in the reorder buffer (eight bits and a wrap bit).
Age is compared only inside a thread. The physical reorder buffer index travels
with the micro-op so that completions write the buffer directly, and every
completion also carries thread and sequence, which the engine checks.

A flush is "thread T, sequence B and younger". The full flushes of an
exception, interrupt, refetch or kill use the head of T as B, so a store that
has been committed but not yet shown on the retire port survives. Every unit
that holds a micro-op (the groups in R1 and R2, queue entries, issue registers
and delayed wakeups) applies the same rule in the broadcast cycle.

Pipeline
--------

.. table:: Pipeline of one micro-op

   ==========  ======================================================================
   Cycle       Work
   ==========  ======================================================================
   R1 - 1      The thread for R1 is chosen from registered state
   R1          Group read, map read with R2 bypass, allocation, admission, accept count
   R2          Busy-table read with wakeup bypass. Dispatch at the end of the cycle
   S           Select, the earliest in the cycle after R2
   S+1         Issue register presents the micro-op on its port
   C           Commit, up to four micro-ops of one thread
   C+1         Register-file read of the written values
   C+2         Retire port
   ==========  ======================================================================

.. table:: Wakeup latencies

   ==================================  ======================  ===========================
   Producer                            Wakeup bus driven in    First dependent selected in
   ==================================  ======================  ===========================
   ALU, branch, jump                   S                       S+1
   FP moves and sign injection         S+1                     S+2
   Multiply                            S+2                     S+3
   Load, hit assumed                   S+3                     S+4
   Divide, load refill (completion c)  c+1                     c+2
   ==================================  ======================  ===========================

Divides and load refills complete on their own ports (DIV and REFILL), so a late
result never competes with the fixed-latency results of the MDU and LD ports.

Rename and dispatch
-------------------

One thread is renamed per cycle. The choice for the next cycle is made from
registered state: the eligible thread with the fewest micro-ops in flight wins,
with a rotating pointer for ties. A thread is eligible only when the first
micro-op of its presented group fits its allowances, so a thread that would
admit nothing never holds the rename slot. An age guard limits the wait of a
thread under its ROB minimum. Once it has been passed over at ``RENAME_AGE``
consecutive choices (16 after reset), it goes ahead of the threads that are
not aged. Its counters are updated from the previous cycle's choice, so the
guard adds only a priority on registered flags to the choice.

Admission takes the longest prefix of the group that fits. Allowances are
computed a cycle ahead from registered counts, minus what the groups in R1 and
R2 have already taken, so every unit up to a limit can be used and no share
arithmetic sits in R1. Every resource is counted exactly: free registers per
class, reorder buffer room, entries of each issue queue, store-queue credits
and one checkpoint per group.

Nothing of a group is visible before dispatch. The map table, the allocation
masks, the checkpoint snapshot, the reorder buffer row and the queue entries
are all written at the end of R2, so a flush of the thread squashes its groups
in R1 and R2 and returns their registers directly.

Physical registers
------------------

Each free list is a bit vector with a registered buffer of up to eight
candidates. Up to four of the lowest free registers are moved into the buffer
each cycle, found from the registered vector alone, and up to four are taken
from the buffer head. The rate at which a thread gets registers therefore never
depends on which registers other threads hold. Any number of registers can be
freed in one cycle.

Every active checkpoint owns an allocation mask per class, holding the
registers its thread has dispatched destinations into since the checkpoint.
A restore frees the mask. Registers freed by a restore or a walk-back are also
cleared from every remaining mask, so no register is freed twice.

Store-queue credits
-------------------

The LSU has a store queue of ``SqEntries`` entries per thread. The engine gives
every store its queue index at dispatch, in program order, and never has more
stores of a thread dispatched than the LSU has released plus ``SqEntries``. A
flush rewinds the index to that of the first killed micro-op, which the reorder
buffer keeps for every entry. Because the index is given in program order, the
oldest store always has its entry, and the queue cannot deadlock.

Reorder buffer and commit
-------------------------

The buffer is 64 rows of four entries. A row belongs to one thread at a time,
and each thread keeps a ring of its rows indexed by bits 7:2 of the sequence.
Commit serves one thread per cycle and retires up to four entries. A
committable head that has been passed over for three cycles wins the next
commit. A mispredicted branch ends its commit group, and every flush sets a
commit limit for its thread until recovery is complete.

Timing
------

The engine runs on one clock at 320 MHz. The synthesis chapter gives the flow,
the figures and what they leave out. The first table lists the changes made to
reach or keep timing and size, and the second the paths that are not timed
with their reason.

.. table:: Timing and size changes

   ======================  ==================================  ==================================================
   Unit                    Change                              Reason
   ======================  ==================================  ==================================================
   ``ysmt_free_list``,     The allocation masks are set from   The per-slot form put four AND-OR terms on each
   ``ysmt_rename``         two register vectors of the group   of the 6,144 mask bits. The integer free list
                           (every register, and those after    drops from 76,801 to 71,010 cells at the same
                           the branch) and two checkpoint      slack, with the same function.
                           vectors (the thread's and the new
                           one)
   ``ysmt_ram_1r1w``       Arrays over 4,096 bits are          The checkpoint snapshots and the trace RAMs
                           register-file macros in engine      would otherwise be 53,056 flops with their read
                           synthesis                           multiplexers.
   ``ysmt_recovery``       The commit event only gates the     The commit choice passed the walker, the
                           flushes, restore, checkpoint        truncation and the row release of the reorder
                           release, commit limits, walk        buffer in one cycle, the worst path of the
                           requests and log push in front of   engine. A restore decided in the cycle holds the
                           their registers                     walker for that cycle.
   ``ysmt_recovery``       The walker picks its thread from    The ALU/BR completion check passed the pick, the
                           registered state, and a restore     ring look-up and the entry read of the walker
                           only stops the step                 in one cycle.
   ``ysmt_recovery``       The redirect log trim counts from   The pop comes from the commit choice. The popped
                           the registered log head             entry is older than any completing branch, so
                                                               the trim always keeps it.
   ``ysmt_rob``            Rows past a truncation are          The 64-row release and the free-row count start
                           released one cycle after the tail   from flops. A row is free one cycle later, which
                           moves, from the registered          only delays admission.
                           truncation
   ``ysmt_rob``            The head rows of every thread are   Takes the ring look-up off the start of the
                           registers                           commit choice.
   ``ysmt_replay``         The decay step and the throttle     The counts settle only after the flush and cancel
                           compare the issue and replay        checks of the issue registers. With the 16-bit
                           counts of the cycle with margins    level update and the threshold compare behind
                           computed from registers (threshold  them, the throttle missed by 308 ps in the
                           and decay less the level and the    schedule cluster run. The register paths of the
                           issue counter)                      cluster now have 766 ps or more. The function and
                                                               the cycle timing are unchanged.
   ======================  ==================================  ==================================================

.. table:: Timing exceptions

   ===============================  ========================================================
   Path                             Reason
   ===============================  ========================================================
   From ``rst_ni``                  The reset is released synchronously to ``clk_i`` and is
                                    timed as an input. Before placement its net is ideal, and
                                    removal at the slow corner is reported but not judged.
                                    The layouts check recovery and removal at both corners.
   Register-file macro pins         The macro libraries have one corner, which is used with
                                    the slow-corner standard cells.
   ===============================  ========================================================

Unit chapters
-------------

Each cluster has a chapter of its own, and synthesis has another:

* "Rename and dispatch" describes the thread choice, admission, the shares,
  the map tables, the free lists, the busy tables and the checkpoints.
* "Commit and recovery" describes the reorder buffer, completions, commit, the
  miss throttle, recovery, the walk-back and thread control.
* "Schedule" describes the issue queues, select, wakeup, the issue timing and
  selective replay.
* "Synthesis and timing" gives the synthesis runs, the timing and the layout.
