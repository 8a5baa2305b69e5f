Interface
=========

The engine has one clock (``clk_i``, 320 MHz) and one active-low asynchronous
reset (``rst_ni``). Every port is sampled or driven on the rising edge of
``clk_i``. The types named below (``fe_uop_t``, ``issue_t`` and so on) are packed
structs of the package ``ysmt_pkg``, and the field tables give them in
declaration order, most significant field first.

Cycle names
-----------

You will see these names in the timing columns.

========  ==============================================================
Name      Meaning
========  ==============================================================
R1        The cycle in which a group is taken from the front end
R2        The cycle after R1. The group is dispatched at its end
S         The cycle in which a micro-op is selected in its issue queue
S+1       The cycle in which it is presented on its issue port
C         The cycle in which a micro-op is committed
C+2       The cycle in which it appears on the retire port
F         The cycle in which a flush is broadcast
========  ==============================================================

Parameters
----------

=========================  =======  =============================================
Parameter                  Value    Meaning
=========================  =======  =============================================
``NumThreads``             4        Hardware threads
``Width``                  4        Micro-ops renamed per cycle
``NumIntPregs``            256      Integer physical registers
``NumFpPregs``             192      FP physical registers
``RobEntries``             256      Reorder buffer entries, 64 rows of four
``SeqW``                   9        Sequence number width (8-bit position, wrap)
``NumCheckpoints``         24       Map checkpoints, at most 8 per thread (6 in
                                    static mode)
``SqEntries``              16       LSU store-queue entries per thread
``SqIdxW``                 5        Store index width (4-bit entry, wrap)
``LoadStatusDelay``        3        Load status arrives in S+4
=========================  =======  =============================================

A build with ``+define+YSMT_NUM_THREADS=2 +define+YSMT_INT_SPARE=8
+define+YSMT_FP_SPARE=8`` gives two threads, 71 integer and 72 FP physical
registers. This size is used by the formal runs.

Identity of a micro-op
----------------------

A micro-op is named by its thread and its sequence number. The sequence
number counts the micro-ops of one thread in program order, modulo 512. Age
is defined only inside a thread. Every issued micro-op, completion and load
status carries thread and sequence number, and the engine checks them against
its reorder buffer.

A flush of thread T with boundary B kills every micro-op of T whose sequence
number s satisfies ``(s - B) mod 512 < 256``. That is, B and everything younger
is killed and everything older survives. The function ``seq_killed`` of
``ysmt_pkg`` gives the rule.

Front-end channel
-----------------

There is one channel per thread.

=====================  ===  ==========  ================================================
Port                   Dir  Width       Description
=====================  ===  ==========  ================================================
``fe_valid_i[T]``      in   1           A group is presented
``fe_count_i[T]``      in   3           Micro-ops in the group, 1 to 4
``fe_group_i[T][i]``   in   fe_uop_t    Micro-op i of the group, slot 0 oldest
``fe_accept_o[T]``     out  3           Micro-ops taken from the front of the group
``redirect_o[T]``      out  redirect_t  Fetch redirect
=====================  ===  ==========  ================================================

The engine takes ``fe_accept_o[T]`` micro-ops from the front of the group in
the same cycle (R1). The value depends on ``fe_valid_i``, ``fe_count_i`` and
``fe_group_i`` of that cycle, and is never larger than ``fe_count_i[T]``. In the
next cycle the front end presents the rest of the group, extended with later
micro-ops if it wishes. The front end may change or drop a group that has not
been taken in any cycle. Nothing is held for it, and a cycle in which the chosen
thread presents no group is a lost rename cycle. At most one thread has a
non-zero accept count in a cycle.

The first micro-op taken in R1 can be selected in R2+1 and presented on its
issue port in R2+2.

.. table:: ``fe_uop_t``

   ==============  ===========  ====================================================
   Field           Width        Meaning
   ==============  ===========  ====================================================
   ``pc``          64           Address of the instruction
   ``insn``        32           Instruction word
   ``pred_npc``    64           Predicted next pc (pc + 4 when not a taken branch)
   ``uop_class``   uop_class_e  Execution class, see below
   ``src1_class``  reg_class_e  Class of source 1 (``RegNone`` when unused)
   ``src1``        5            Architectural source 1
   ``src2_class``  reg_class_e  Class of source 2
   ``src2``        5            Architectural source 2
   ``dst_class``   reg_class_e  Class of the destination (``RegNone`` when none)
   ``dst``         5            Architectural destination
   ``branch``      1            Conditional branch or jump (takes a checkpoint)
   ``serialize``   1            Serializing micro-op (CSR access, fence, ECALL, WFI)
   ``wfi``         1            WFI
   ``exception``   1            Front-end exception (the micro-op does not execute)
   ``cause``       6            Exception code when ``exception`` is set
   ==============  ===========  ====================================================

An integer destination x0 is the same as no destination. An integer source x0
reads physical register 0, which always holds zero.

.. table:: Execution classes and ports

   ===============  ==========================================  ==============
   ``uop_class``    Micro-ops                                   Issue port
   ===============  ==========================================  ==============
   ``UopAlu``       Integer ALU operations                      ALU0, ALU/BR or ALU1
   ``UopBranch``    Branches, jumps, AUIPC, CSR accesses        ALU/BR
   ``UopMul``       Multiplies                                  MDU
   ``UopDiv``       Divides and remainders                      MDU
   ``UopLoad``      Integer and FP loads                        LD
   ``UopStore``     Integer and FP stores                       STA
   ``UopFp``        FP moves and sign injection                 FP
   ``UopNone``      Executes nowhere, completes at dispatch     none
   ===============  ==========================================  ==============

A serializing micro-op of any class other than ``UopNone`` is bound to ALU/BR.
A ``UopNone`` micro-op (FENCE and WFI, for example) goes to no port, whether it
serializes or not. A store must not be marked serializing.

The other ``UopAlu`` micro-ops of a group are bound in R1. The k-th of them
goes to the k-th port of an order of ALU0, ALU1 and ALU/BR, wrapping after
three. In dynamic mode one order is shared by all threads. The order used in
R1 of cycle c+1 puts the ports in rising order of the micro-ops bound to each
(on ALU/BR, branches, jumps and serializing micro-ops as well): those waiting
for select in the issue queues at the start of c, plus those of the groups in
R1 and R2 in c. Ties go in the order ALU0, ALU1, ALU/BR. In static mode each
thread has its own order (see "Static mode").

A micro-op with ``exception`` set is renamed without a destination and traps
when it reaches the head of its thread. Its class and its ``branch``,
``serialize`` and ``wfi`` flags are ignored, so it takes no store-queue entry,
no checkpoint and no port.

Rename rules seen at the channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One thread is renamed per cycle. The thread is chosen a cycle ahead among the
eligible threads. A thread is eligible when it presents a group, it is running,
no recovery of it is in progress, no serializing micro-op of it is in flight,
its redirect log has room, and the first micro-op of its group fits its own
allowances, which include its shares (see "Shares, modes and throttles").
Among eligible threads the one with the fewest micro-ops in flight wins, and
ties go to a rotating pointer. In static mode the rotating pointer alone
decides. An eligible thread that the age guard marks as aged goes ahead of
both rules (see "Age guard").

When an allowance cuts a thread's group short, the thread waits until its
allowances cover the rest of the group (at most four micro-ops), and for no
more than three cycles, before it is eligible again. It then renames the rest
in one larger group instead of a micro-op per cycle as single entries free up,
so a thread held back by one issue queue leaves the rename slot to the others.

When a thread's whole group is taken, its next micro-op is not presented yet
when the next choice is made. The thread is then eligible when every resource
that the group just taken needed still has room. If its next micro-op needs
something else that has no room, the thread admits nothing in that cycle, and
it is not chosen again until its first micro-op fits.

The engine takes the longest prefix of the group that fits. A prefix ends
before a micro-op that does not fit the free registers of its class, the
reorder buffer, its issue queue, the store queue credits or its shares, and
before a second branch or jump. A serializing micro-op is taken alone and only
when its thread has nothing in flight. The next group of its thread can be
taken from the cycle after its commit (C+1), before its retire slot.

Redirect
~~~~~~~~

``redirect_o[T]`` is valid for one cycle. In that cycle ``fe_accept_o[T]`` is
zero. The front end discards every micro-op it holds for T and, from the next
cycle on, presents the path that starts at ``pc``.

.. table:: ``redirect_t``

   =========  ===============  ====================================================
   Field      Width            Meaning
   =========  ===============  ====================================================
   ``valid``  1                Redirect this cycle
   ``kind``   redirect_kind_e  Reason, see below
   ``pc``     64               First pc of the new path
   =========  ===============  ====================================================

.. table:: Redirect kinds

   ======================  ==========================================================
   Kind                    Sent when
   ======================  ==========================================================
   ``RedirectMispredict``  A mispredict is taken. ``pc`` is the correct target
   ``RedirectTrap``        An exception or interrupt is taken. ``pc`` is the trap vector
   ``RedirectRefetch``     A refetch is taken. ``pc`` is the pc of the refetched micro-op
   ``RedirectStop``        The thread is killed. The front end presents nothing until
                           the next redirect
   ``RedirectResume``      A stopped thread is started. ``pc`` is the start pc
   ======================  ==========================================================

Parking a thread, by a WFI or by software, sends no redirect. The front end keeps
presenting the micro-ops after the WFI, and they are taken once the thread is
woken.

Issue ports
-----------

There are seven issue ports, indexed by ``port_e``.

=====  ======  =====  ==================================================  ===============
Index  Port    Queue  Micro-ops                                           Result written
=====  ======  =====  ==================================================  ===============
0      ALU0    IQ0    ``UopAlu``                                          S+1
1      ALU/BR  IQ0    ``UopAlu``, ``UopBranch``, serializing micro-ops    S+1, see below
2      ALU1    IQ1    ``UopAlu``                                          S+1
3      MDU     IQ1    ``UopMul`` (pipelined), ``UopDiv``                  S+3, DIV port
4      LD      MQ     ``UopLoad``                                         S+4
5      STA     MQ     ``UopStore`` (address and data)                     none
6      FP      FQ     ``UopFp``                                           S+2
=====  ======  =====  ==================================================  ===============

The queue column names the issue queue that holds the micro-ops bound to the
port, so the ``SHARE`` registers of IQ0 limit the micro-ops bound to ALU0 and
ALU/BR, and those of IQ1 the micro-ops bound to ALU1 and MDU.

``issue_o[p]`` presents one micro-op in S+1. The execution unit reads the
register file in that cycle. The result must be readable by the register file
from the cycle after the one given in the last column, because a dependent
micro-op can be presented then. A load hit returns its data by the end of S+4
and a dependent can be presented in S+5. Divides and load misses write their
result no later than the cycle of their late completion.

A serializing divide presented on ALU/BR is executed by the divider, which
lowers ``div_idle_i[T]`` for it as for a divide on MDU, and completes on DIV.
Every other serializing micro-op on ALU/BR has its result written by S+1 and
completes on ALU/BR, except that a multiply or FP micro-op can complete on
ALU/BR or on the port of its class. A load on ALU/BR gets no load status.

.. table:: ``issue_t``

   ===============  ===========  ======================================================
   Field            Width        Meaning
   ===============  ===========  ======================================================
   ``valid``        1            A micro-op is presented
   ``thread``       2            Thread
   ``seq``          9            Sequence number
   ``rob_idx``      8            Reorder buffer entry, echoed on completion
   ``uop_class``    uop_class_e  Execution class (tells a multiply from a divide)
   ``insn``         32           Instruction word, the operation and immediate
   ``pc``           64           pc (ALU/BR only, zero elsewhere)
   ``pred_npc``     64           Predicted next pc (ALU/BR only)
   ``src1_class``   reg_class_e  Source 1 class
   ``src1``         8            Source 1 physical register
   ``src2_class``   reg_class_e  Source 2 class (store data on STA)
   ``src2``         8            Source 2 physical register
   ``dst_class``    reg_class_e  Destination class
   ``dst``          8            Destination physical register
   ``sq_idx``       5            Store index (LD and STA)
   ===============  ===========  ======================================================

A store is presented once, on STA, when its base and its data are both ready.
A divide of thread T, on MDU or ALU/BR, is selected only in a cycle in which
``div_idle_i[T]`` is high. The input is sampled in the select cycle, so a
divide can be presented in the first cycle in which ``div_idle_i[T]`` is low.
The MDU must lower ``div_idle_i[T]`` from the cycle after it receives a divide
of T until the cycle after that divide's late completion, and a multiply can be
presented while divides run. After a flush kills a divide, the MDU may raise
``div_idle_i[T]`` in any cycle from F+1.

The engine never presents a micro-op that a flush has killed, including one
whose flush is broadcast in the same cycle.

Completion ports
----------------

There are nine completion ports of type ``cpl_t``.

=====  =========  ===========================================================
Index  Port       Reports
=====  =========  ===========================================================
0      ALU0       ALU0 results
1      ALU/BR     ALU/BR results, branch resolution
2      ALU1       ALU1 results
3      MDU        Multiplies
4      LD         Load hits
5      STA        Stores
6      FP         FP results
7      DIV        Divides (late)
8      REFILL     Load misses, when the data arrives (late)
=====  =========  ===========================================================

.. table:: ``cpl_t``

   ===============  ===========  ====================================================
   Field            Width        Meaning
   ===============  ===========  ====================================================
   ``valid``        1            Completion this cycle
   ``thread``       2            Thread of the micro-op
   ``seq``          9            Sequence number of the micro-op
   ``rob_idx``      8            As presented on the issue port
   ``exception``    1            The micro-op raised an exception
   ``cause``        6            Exception code
   ``refetch``      1            LD and STA only: run the micro-op again from its pc
   ``mispredict``   1            ALU/BR only: ``target`` differs from ``pred_npc``
   ``target``       64           ALU/BR only: resolved next pc of a branch or jump
   ``dst_class``    reg_class_e  DIV and REFILL: destination class
   ``dst``          8            DIV and REFILL: destination physical register
   ===============  ===========  ====================================================

A completion may arrive in any cycle after the micro-op was presented, and the
result must be in the register file by the end of the completion cycle. A
REFILL completion comes once, no earlier than S+5 of its load, and never for a
killed load. Every
presented micro-op that is not killed completes exactly once, on the port
given above. A DIV or REFILL completion in cycle c wakes the destination's
dependents, which can be selected in c+2.

The DIV and REFILL ports are separate so that a late result never waits for a
free cycle on a port that fixed-latency results keep busy.

Load status
-----------

=====================  ===  ==============  ==========================================
Port                   Dir  Type            Description
=====================  ===  ==============  ==========================================
``load_status_i``      in   load_status_t   Status of the load presented in S+1
``div_idle_i[T]``      in   1               The divider of thread T is idle
``sq_release_i[T]``    in   1               One store of T has left the store queue
=====================  ===  ==============  ==========================================

The LSU presents ``load_status_i`` exactly in S+4 for every load it received in
S+1, killed or not, with thread, sequence number and one of ``LoadHit``,
``LoadMiss`` and ``LoadConflict``. The engine ignores the status of a killed
load. A load killed by a flush in its S+1 is not presented, so it has no
status. The rules by which the engine applies a status, and the decisions taken
when the replay protocol was model-checked, are given in the replay model
chapter.

Replayed issues and the replay throttle
---------------------------------------

A micro-op whose port valid is lowered in its S+1 because it carries the
poison bit of a load whose ``LoadMiss`` or ``LoadConflict`` is applied in that
cycle is a dropped issue. The ``replayed`` count of thread T rises by one for
every dropped issue of T and by one for every ``LoadConflict`` of T that is
applied, because the load is selected again. A ``LoadMiss`` is not a replay of
the load itself. The ``issued`` count rises by one for every micro-op of T
whose port valid is high.

Each thread has a 16-bit replay level, zero after reset. Every replayed issue
of T raises the level of T by one, saturating at 65,535. T also has an issue
counter that adds the micro-ops T presents on the ports in each cycle. When
the counter reaches ``REPLAY_DECAY`` (one when the register holds zero),
``REPLAY_DECAY`` is subtracted from it and the level drops by one unless it is
zero, at most once per cycle. In a cycle with both a drop and replayed issues,
the drop is taken first, so a level of zero still rises by the replayed
issues. T is replay-throttled in cycle c+1 when its
level at the end of c is above ``REPLAY_THRESHOLD``. While T is throttled,
select masks every entry of T that carries a live poison bit (replay model
chapter, rule 12), so nothing of T is dropped on a miss, and the dependents of
a load of T that hits are selected from S+6 instead of S+4. No other thread's
select, timing or entries change. ``status_o[T].replay_throttled`` and
``THREAD_STATE(T)`` bit 3 are high in exactly the cycles in which T is
throttled.

With misses only, the level of T never passes ``REPLAY_THRESHOLD`` by more
than the dropped issues of the cycle in which it passes and of the next one,
because a micro-op selected while T is throttled carries no poison bit. The
replayed issues of T then exceed one in ``REPLAY_DECAY`` of its issues by at
most that level, unless the level saturates. Every applied ``LoadConflict`` is
counted and raises the level also while T is throttled, so the throttle does
not limit conflicts.

Stores and the store queue
--------------------------

Every micro-op carries a store index ``sq_idx``, the count, modulo 32, of the
stores of its thread dispatched before it. A store's index is its own entry in
the LSU store queue, entry ``sq_idx mod 16``. The engine never has more than
``SqEntries`` stores of a thread dispatched and not released. The LSU pulses
``sq_release_i[T]`` once for every store of T that it has written to memory, in
store order. A flush rewinds the index, so the next store dispatched after a
flush takes the index of the first killed store. The LSU must free the entries
of killed stores in the flush cycle.

A store writes memory only after it has been committed. The retire port shows
a commit two cycles late, so a store older than a flush boundary may not have
appeared on the retire port yet when the flush is broadcast. The LSU must keep
every store older than a flush boundary and treat it as committed.

Flush broadcast
---------------

==================  ===  =========  =============================================
Port                Dir  Type       Description
==================  ===  =========  =============================================
``flush_o[T]``      out  flush_t    Flush of thread T
==================  ===  =========  =============================================

.. table:: ``flush_t``

   ============  =====  ======================================================
   Field         Width  Meaning
   ============  =====  ======================================================
   ``valid``     1      Flush this cycle
   ``all``       1      The flush empties the thread (exception, interrupt,
                        refetch, kill). The boundary is then the oldest micro-op
                        in flight
   ``boundary``  9      First killed sequence number
   ============  =====  ======================================================

A flush is valid for one cycle (F). Execution units and the LSU must drop the
killed micro-ops and must not report them from F on. A completion or status of
a killed micro-op that arrives in F is ignored. Flushes of different threads
are independent and can be broadcast in the same cycle. A mispredict flush has
``boundary`` one past the branch, so the branch itself completes normally.

Retire port
-----------

There are four retire slots of type ``retire_t`` and four register-file read
ports that fetch the written values.

===================  ===  ==========  ========================================
Port                 Dir  Type        Description
===================  ===  ==========  ========================================
``retire_o[i]``      out  retire_t    Retired micro-op i, slot 0 oldest
``rf_read_o[i]``     out  rf_read_t   Register read for retire slot i
``rf_read_data_i``   in   64          Value read, same cycle
===================  ===  ==========  ========================================

A group committed in C appears on the retire port in C+2. All valid slots of a
cycle belong to one thread, are consecutive in its program order, and are
packed from slot 0. In C+1 ``rf_read_o[i]`` names the destination register of
slot i, and the testbench register file returns its value on
``rf_read_data_i[i]`` in the same cycle.

.. table:: ``retire_t``

   ==============  ===========  ====================================================
   Field           Width        Meaning
   ==============  ===========  ====================================================
   ``valid``       1            The slot carries a retired instruction
   ``thread``      2            Thread
   ``trap``        1            Exception or interrupt taken here
   ``intr``        1            The trap is an interrupt
   ``cause``       6            Exception or interrupt code when ``trap`` is set
   ``insn``        32           Instruction word
   ``pc``          64           pc of the instruction
   ``npc``         64           Next pc: the architectural successor, the correct
                                target of a mispredicted branch, or the trap vector
   ``rd_class``    reg_class_e  Destination class (``RegNone`` when none or trap)
   ``rd``          5            Architectural destination
   ``rd_wdata``    64           Value written (zero when no destination)
   ``store``       1            The instruction was a store
   ==============  ===========  ====================================================

The slot fields follow the commit-stage checker interface of the χRVFormal
README (section on hooking the commit stage): ``valid``, ``excp`` (here
``trap``), ``inst``, ``pc`` and ``npc``, with the destination and its value for
the register check. A trap slot carries the pc and instruction of the micro-op
that trapped, which did not execute. An interrupt slot carries the pc of the
oldest micro-op of the thread, which did not execute, and the interrupt code
11. A refetch shows nothing on the retire port, because the micro-op runs
again and retires normally.

Commit choice
~~~~~~~~~~~~~

One thread commits per cycle, and the choice made in cycle c commits in
C = c+1. In dynamic mode the thread with the longest committable prefix at its
head wins, a head event (exception, interrupt or refetch) counting as one
micro-op, and ties go to a rotating pointer that moves past every winner. A
thread whose committable head has been passed over at three choices in a row
goes ahead of that rule, and such threads are taken in pointer order. In static
mode the pointer alone decides. A pending kill goes first in both modes.

A completed head counts as committable from the cycle after its completion,
and a head that a commit exposes from the C of that commit. A head that is
committable from cycle c and stays so is committed by C = c+7 in dynamic mode
and by C = c+4 in static mode (c+5 and c+2 in the two-thread build), unless a
kill is pending meanwhile.

Interrupts and trap vectors
---------------------------

====================  ===  =====  ============================================
Port                  Dir  Width  Description
====================  ===  =====  ============================================
``irq_i[T]``          in   1      Interrupt request of thread T, level
``trap_vector_i[T]``  in   64     Trap vector of thread T
====================  ===  =====  ============================================

A pending interrupt is taken when the thread's oldest micro-op is at the head of
the reorder buffer. It wins over an exception of that micro-op. The testbench
must lower ``irq_i[T]`` once it sees the interrupt on the retire port. An
interrupt also wakes a parked thread. ``irq_i`` is registered, so a request
lowered in cycle c can still be taken, or wake its thread, in c.

Recovery
--------

.. table:: Recovery events

   ===================  =====================  =============  ==================  ===================
   Event                Decided                Flush (F)      Redirect            Rename of T resumes
   ===================  =====================  =============  ==================  ===================
   Mispredict, branch   ALU/BR completion, t   t+1, boundary  Correct target      R1 in t+3
   holds a checkpoint                          branch + 1
   Mispredict, no       ALU/BR completion, t   t+1, boundary  Correct target      Two cycles after
   checkpoint                                  branch + 1                         the killed entries
                                                                                  leave ``rob_count``
   Exception            At the head, h         h+3, all       Trap vector         Two cycles after
                                                                                  the killed entries
                                                                                  leave ``rob_count``
   Interrupt            At the head, h         h+3, all       Trap vector         As for an exception
   Refetch              At the head, h         h+3, all       pc of the entry     As for an exception
   Kill                 Register write in W,   W+4, all       Stop                After a start
                        chosen in W+1
   ===================  =====================  =============  ==================  ===================

A head event (exception, interrupt or refetch) is decided in the cycle the
commit logic chooses the thread with that event at its head, and its flush,
redirect and trap slot on the retire port all appear three cycles later.
The flush, ``redirect_o[T]`` and the store-index rewind of a thread are always
valid in the same cycle. A mispredict rewinds the store index to the branch's
own, and a full flush to the head's.

For a kill, W is the cycle after the APB access phase of the ``THREAD_CTRL``
write, so the flush comes in the fifth cycle after the access phase.

The walk-back undoes four micro-ops per cycle. There is one walker, and threads
that need it wait in round-robin order. Only the waiting threads are stalled.
The killed entries leave ``rob_count`` in the cycle after the last walker cycle
of the walk-back (see "Timing of the status counts"), so rename of T resumes
three cycles after that walker cycle. When the last walker cycle passes no
entry, for example in a walk-back that kills nothing, rename of T resumes one
cycle earlier than the table gives.

Thread control
--------------

After reset every thread is running. A retiring WFI parks its thread. Software
can park, wake, kill and start a thread through the registers. A parked thread
is not renamed, lets its micro-ops in flight retire, and keeps its architectural
state. It is woken by its interrupt input or by a wake write. A killed thread is
flushed, walked back and stopped. A start write runs a stopped thread from its
start pc.

A WFI parks its thread from C, the cycle of its commit, so
``status_o[T].state`` shows ``ThreadParked`` two cycles before the WFI's retire
slot. Until the flush of a kill, the state follows the park and wake bits
written with it, and the thread shows ``ThreadStopped`` from that flush on. A
kill written to a stopped thread is taken again, with a flush that kills
nothing and another ``RedirectStop``. A start written with a kill, or to a
thread with a kill pending, waits for that flush, and a park or wake written
with the start then applies to the started thread.

When requests meet
------------------

.. table:: Outcome of requests on one resource in one cycle

   ====================================================  ==========================================================
   Requests                                              Outcome
   ====================================================  ==========================================================
   Completion and flush of the same micro-op             The completion is ignored
   Load status for a killed load                         The LSU still presents it, and it is ignored
   Mispredict of a branch killed by a flush already      Ignored. A full flush counts from the cycle it is
   decided, or decided in the same cycle                 decided, three cycles before its broadcast
   Mispredict and a full flush of one thread decided     The full flush is taken and the mispredict is dropped
   in one cycle
   Mispredict taken while a group of the same thread     Both groups are squashed, their registers are freed, and
   is in R1 or R2                                        ``fe_accept_o[T]`` is zero in that cycle. A group that
                                                         dispatched in the completion cycle is younger than the
                                                         branch and is killed by the flush
   Commit and mispredict of one thread in one cycle      The branch can retire, nothing younger of the thread does
   Two mispredicts of one thread in flight               The older one wins. A walk-back in progress is retargeted
                                                         to the older branch, or ends when the older branch holds
                                                         a checkpoint, which is then restored
   Two threads flushing in one cycle                     Both flushes are broadcast. Walk-backs are served one at a
                                                         time in round-robin order
   A flush of T while another thread takes the last      Independent. The other thread gets the register, and T's
   free register                                         freed registers become free at the end of F
   Interrupt and exception at the head                   The interrupt is taken
   Issue and a flush of the same micro-op in S+1         The port shows nothing
   Two ready divides of one thread                       The older is selected first, the second waits for
                                                         ``div_idle_i``
   Ready micro-ops of several threads for one port       Each thread's oldest ready is a candidate, a rotating
                                                         pointer per port chooses
   ====================================================  ==========================================================

Reset
-----

``rst_ni`` resets every control register of the engine. It is asserted
asynchronously and must be released synchronously to ``clk_i``, from a reset
synchronizer outside the engine. While it is low, every valid output
(``fe_accept_o``, ``redirect_o``, ``issue_o``, ``flush_o``, ``retire_o``,
``rf_read_o``) is low and every input is ignored. The first cycle after reset
is a normal cycle for the front-end channel, and a group presented then is
taken from the second cycle on. The APB port holds ``apb_pready_o`` low while
``rst_ni`` is low and until the first rising edge of ``clk_i`` at which
``rst_ni`` is high, so no access phase completes in reset. An access phase that
falls in reset or before that edge is held with wait states and completes in
the cycle after the edge, and a write takes effect then. After reset the map of
thread T holds integer x1 to x31 in physical registers 31T+1 to 31T+31 and f0
to f31 in physical registers 32T to 32T+31, and every other physical register
is free. A reset in mid-traffic discards everything in flight, so the front
end, execution units and LSU must be reset with the engine.

Status port
-----------

``status_o[T]`` is a ``thread_status_t`` per thread, registered.

==============  =====  ====================================================
Field           Width  Meaning
==============  =====  ====================================================
``state``       2      ``ThreadRunning``, ``ThreadParked`` or ``ThreadStopped``
``rob_count``   9      Reorder buffer entries held, killed entries included
                       until the walk-back has passed them
``iq0_count``   6      IQ0 entries held
``iq1_count``   6      IQ1 entries held
``mq_count``    6      MQ entries held
``fq_count``    6      FQ entries held
``int_regs``    9      Integer destination registers in flight
``fp_regs``     9      FP destination registers in flight
``retired``     32     Instructions retired since reset
``issued``      32     Micro-ops issued since reset
``replayed``    32     Replayed issues since reset
``replay_``     1      The thread is replay-throttled
``throttled``
``miss_``       1      The thread is miss-throttled
``throttled``
==============  =====  ====================================================

The counts follow their events with fixed delays, so you can check them in
every cycle. In the table, K is the number of killed reorder buffer entries of
thread T that the walker has not passed at the end of the flush cycle F. That
is every entry the flush kills, unless T is already walking back. D is the
number of cycles from F+1 in which T's walk-back waits for the shared walker
(zero when no other thread walks back). D counts these cycles:

* the walker cycles of other threads,
* a cycle in which the walker picks a thread whose walk-back a restore cancels
  in that cycle,
* a cycle in which the walker is serving another thread and a restore of that
  thread is decided, after which the walker serves the next waiting thread
  from the following cycle,
* a cycle in which a restore of T is decided. T's walk-back pauses in that
  cycle even when a head event of T chosen in the same cycle drops the
  restore.

A walker cycle steps over up to four entries of one thread, from the youngest,
so a walk-back takes max(1, ceil(K/4)) walker cycles. It takes one also when it
kills nothing (a kill of a thread with nothing in flight, or a mispredict
without a checkpoint with nothing younger), and that cycle counts in the D of
the other waiting threads and moves the round-robin pointer like any other.

.. table:: Timing of the status counts

   ================================  ==========================================================
   Event                             Change of ``status_o[T]``
   ================================  ==========================================================
   Group of n micro-ops taken in R1  ``rob_count`` is n higher from R1+2, after the dispatch
                                     at the end of R2. The destinations of the group count
                                     in ``int_regs`` and ``fp_regs`` from R1+1, because
                                     their registers leave the free list in R1
   Flush of T in R2 of its group     The group is squashed and never counts in ``rob_count``.
                                     Its destinations leave ``int_regs`` and ``fp_regs``
                                     from F+1
   Commit of n entries in C          ``rob_count`` is n lower from C, two cycles before the
                                     group appears on the retire port. The previous
                                     registers of the committed destinations leave
                                     ``int_regs`` and ``fp_regs`` from C+1
   Retire slot in C+2                ``retired`` counts it from C+3. A trap slot is not counted
   Issue port presentation in S+1    ``issued`` counts it from S+2
   Dropped issue in S+1, or          ``replayed`` counts it from the next cycle, S+6 of the
   ``LoadConflict`` applied in S+5   load
   of a load
   Issue queue entry                 ``iq0_count``, ``iq1_count``, ``mq_count`` and
                                     ``fq_count`` count an entry from R1+2 of its group.
                                     It leaves the count in the cycle after it is freed,
                                     S+2 for most micro-ops, S+6 for a load whose hit or
                                     miss is applied in S+5, and F+1 for a killed entry
   Flush with a checkpoint restore   The killed entries leave ``rob_count`` from F+1, and
                                     their destinations leave ``int_regs`` and ``fp_regs``
                                     from F+2, one cycle later
   Flush without a restore           Every killed entry stays in ``rob_count`` until the
                                     walk-back ends, and all leave it together in
                                     F+1+D+max(1, ceil(K/4)). The destinations of each
                                     walker cycle leave ``int_regs`` and ``fp_regs`` two
                                     cycles after it, the last ones in
                                     F+2+D+max(1, ceil(K/4))
   ================================  ==========================================================

A mispredict flush restores a checkpoint when its branch holds one. A branch
takes a checkpoint in R2 when one is free and its thread holds fewer than
eight (fewer than six in static mode, see Static mode). Every other flush, including every flush with ``all`` set, walks back.
A checkpoint is free again, and no longer held by its thread, from t+2 when its
branch resolves correctly on ALU/BR in t, and from F+1 after the flush that
restores it or kills its branch. A flush with ``all`` set kills the branches of
all checkpoints of its thread.

A second flush of a thread that is still walking back moves the walk-back to
the new boundary, which adds its entries to the same walk-back. The walker
cycle of T in the cycle of the second flush still stops at the earlier
boundary, and the walk-back goes on from the next cycle with at least one more
walker cycle, an empty one when the second flush adds no entry. The killed
entries of both flushes then leave ``rob_count`` together in
F+1+D+max(1, ceil(K/4)) of the second flush. When the second
flush is a mispredict whose branch holds a checkpoint, the checkpoint is
restored and the walk-back ends. The killed entries of both flushes then leave
``rob_count`` together in F+1 of the second flush, and every one of their
destinations has left ``int_regs`` and ``fp_regs`` by its F+2.

Registers
---------

The APB slave has 32-bit registers at word addresses. Out of reset
``apb_pready_o`` is high, so every access takes the two APB cycles. It is low
during reset and up to the first clock edge after it (see Reset), and
``apb_pslverr_o`` and ``apb_prdata_o`` are low while it is low. An access to an
unmapped address, or a write to a read-only register, is answered with
``apb_pslverr_o`` and changes nothing. The C header ``sw/ysmt_regs.h`` lists the
same registers.

=============================  ======  ====  ===========================================
Register                       Offset  Type  Fields
=============================  ======  ====  ===========================================
``ID``                         0x000   RO    0x59534D54
``CONFIG``                     0x004   RO    [3:0] threads, [15:8] checkpoints,
                                             [31:16] reorder buffer entries
``MODE``                       0x008   RW    [0] static mode
``REPLAY_THRESHOLD``           0x00C   RW    [15:0] replay throttle threshold
``REPLAY_DECAY``               0x010   RW    [15:0] replay throttle decay
``VERSION``                    0x014   RO    [7:0] minor, [15:8] major release
``RENAME_AGE``                 0x018   RW    [7:0] age limit of the rename choice
``THREAD_CTRL(T)``             0x100   WO    [0] park, [1] wake, [2] kill, [3] start
                               + 32T
``THREAD_STATE(T)``            0x104   RO    [1:0] state, [2] miss throttled,
                               + 32T         [3] replay throttled
``THREAD_START_LO(T)``         0x108   RW    Start pc bits 31:0
                               + 32T
``THREAD_START_HI(T)``         0x10C   RW    Start pc bits 63:32
                               + 32T
``THREAD_RETIRED(T)``          0x110   RO    Retired instructions
                               + 32T
``THREAD_ISSUED(T)``           0x114   RO    Issued micro-ops
                               + 32T
``THREAD_REPLAYED(T)``         0x118   RO    Replayed issues
                               + 32T
=============================  ======  ====  ===========================================

A control write takes effect in the cycle after the APB access phase. Writing
several control bits at once applies them in the order kill, start, park, wake.

``ID`` and ``VERSION`` identify the engine. ``VERSION`` gives major version 1
and minor version 0, so it reads 0x00000100. ``RENAME_AGE`` resets to 16, and a
write to it is accepted for every value of bits 7:0. The age guard describes
its use.

``MODE``, ``THREAD_START_LO`` and ``THREAD_START_HI`` reset to zero,
``REPLAY_THRESHOLD`` to 24 and ``REPLAY_DECAY`` to 16. A write of
``REPLAY_THRESHOLD`` or ``REPLAY_DECAY`` applies from the cycle after the APB
access phase. Bits outside a register's fields read as zero and are ignored on
writes. A read of ``THREAD_CTRL`` returns zero without an error. An address
that is not a multiple of four is unmapped.

Shares, modes and throttles
---------------------------

Every thread holds a minimum and a cap on seven shared resources. A share
register sets both in one write.

==============================  ===========================  ====  ==========================================
Register                        Offset                       Type  Fields
==============================  ===========================  ====  ==========================================
``SHARE(T,R)``                  0x200 + 32T + 4R             RW    [8:0] minimum, [24:16] cap
==============================  ===========================  ====  ==========================================

==  ============  ==========  ================  =====================  ==========================
R   Resource      Pool        Reset minimum     Reset cap              Occupancy of a thread
==  ============  ==========  ================  =====================  ==========================
0   ROB entries   256         32                160                    Four for every ROB row held
1   IQ0 entries   24          3                 15                     ``iq0_count``
2   IQ1 entries   24          3                 15                     ``iq1_count``
3   MQ entries    32          4                 20                     ``mq_count``
4   FQ entries    24          3                 15                     ``fq_count``
5   Integer regs  131         16                83                     ``int_regs``
6   FP regs       64          8                 40                     ``fp_regs``
==  ============  ==========  ================  =====================  ==========================

The register pools are the renaming registers, the physical registers beyond
those that hold the architectural state of the threads. The reset minimum is
an eighth of the pool and the reset cap is the pool less the minimums of the
other threads. In the two-thread build the same rule gives the reset values
from its own pools.

The last column names the field of ``status_o`` that counts the occupancy,
except for the ROB. The reorder buffer is allocated in rows of four entries,
each row owned by one thread, and its entries sit in the bank given by the
low two bits of their sequence number. A thread holds every row from the one
under its head to the one under its tail, so a thread whose oldest micro-op
in flight has sequence number h and whose next micro-op will have sequence
number t holds ``ceil(t/4) - floor(h/4)`` rows, even when it is empty. Its
ROB occupancy is four times that number. A group that fits in the room left
in the thread's tail row takes no ROB units, and a group that opens a new row
takes four.

Allocation rule
~~~~~~~~~~~~~~~

For every resource R, a group of thread T that takes k units of R is admitted
in R1 only when both conditions hold:

* ``occupancy(T,R) + k <= cap(T,R)``
* ``free(R) - k >= unmet(U,R)`` summed over every other thread U that is running,
  where ``unmet(U,R)`` is ``minimum(U,R) - occupancy(U,R)`` when positive and
  zero otherwise, and ``free(R)`` is the pool less the occupancy of all threads

The occupancy in the rule counts every group taken in an earlier cycle,
including the groups still in R1 and R2, which do not show in ``status_o``
yet. Units released in the cycle before R1 can be counted as still held, so
the engine may refuse a unit that was freed one cycle earlier. Parked and
stopped threads reserve nothing, and their minimums are lent to the running
threads. A thread counts as running in R1 of cycle c when ``status_o[T].state``
is ``ThreadRunning`` in cycle c-1. When a thread is woken or started, its
minimum is reserved at once under that rule, and a lender that holds more than
the free pool allows can allocate nothing of that resource until it has drained
to it. Nothing is flushed to return a lent unit.

The rule adds to the physical limits of the rename rules above (free
registers in the candidate buffer, free ROB rows, queue entries and store-queue
credits). It never reserves a fixed amount for a group in flight, so every unit
up to the cap can be used. For example, a thread whose IQ0 cap is four can
still keep four IQ0 entries filled.

Minimum guarantee
~~~~~~~~~~~~~~~~~

A pool covers its minimums when it can hold at once every unit that the
threads hold and the unmet minimums of the running threads, that is, when the
larger of ``occupancy(U,R)`` and ``minimum(U,R)`` summed over the running threads
U, plus the occupancy of the other threads, is at most the pool. The allocation
rule never admits a group that breaks this, so the pools cover their minimums
from reset on. Three events can break it, because they raise the unmet
minimums without freeing anything: a ``SHARE`` write that raises a minimum, a
``MODE`` write, and a wake or start. A pool then covers its minimums again once
the threads have drained enough of it, and the allocation rule keeps it so
until the next such event. In static mode every pool covers its minimums once
every thread is within its quarter, because the quarters of all threads fit in
every pool. In dynamic mode that is not enough: after a write that raises a
minimum, or when a thread whose minimum was lent out is woken, every thread can
be within its cap while the pool does not cover its minimums.

A running thread whose next micro-op fits under its minimum of every resource
that the micro-op needs is never refused for lack of room while those pools
cover their minimums, in both modes and after any write. Such a thread is
eligible in every cycle in which it presents a group, unless a rename rule
holds it: a recovery in progress, a serializing micro-op in flight, a full
redirect log, its store-queue credits, the wait of up to three cycles after an
allowance cut its group short, or, after it took its whole group, a resource of
that group without room. A reorder buffer row freed in the cycle before R1 may
still count as held.

An eligible thread below its minimums is renamed within four cycles. In static
mode the rotating pointer passes at most three other threads before it. In
dynamic mode a cycle is not counted when the chosen thread has no more
micro-ops in flight, because that thread wins the choice, whether it is renamed
or loses its group to its own recovery or to a wrong guess after a whole group.
Such a cycle also restarts the count, so the four cycles are counted cycles in
a row.
The micro-ops in flight are ``rob_count`` plus the micro-ops in R1 and R2, taken
in the cycle of the choice. A thread with more micro-ops in flight than it
takes its rename slot only as an aged thread of the age guard below, and such a
cycle is counted. For every non-zero ``RENAME_AGE``, at most three of these
cycles come in a row, because every other thread is chosen as an aged thread
at most once while the thread waits. The age guard also limits the cycles
that are not counted, so a thread below its minimums has a bound in dynamic
mode as well.

Age guard
~~~~~~~~~

The choice by micro-ops in flight alone would let threads that keep few
micro-ops in flight, for example by mispredicting often, hold a thread with
more micro-ops in flight out of rename until that thread's own micro-ops have
drained. The age guard bounds this wait for every thread under its ROB
minimum. Its limit A is the value of ``RENAME_AGE``. Every value from 1 to 255
is a valid limit, and A of zero turns the guard off.

The guard counts choices. A choice is made in every cycle in which at least
one thread is eligible, and it names the thread for R1 in the next cycle. These
terms apply to one choice:

* A thread is under its ROB minimum when its micro-ops in flight, taken as in
  the minimum guarantee, are fewer than the ROB minimum in force for the R1 of
  that choice. This is the minimum of ``SHARE(T,0)``, or a quarter of the
  reorder buffer in static mode (64 in the full build).
* A thread is passed over when it is eligible, it is under its ROB minimum and
  another thread is chosen.
* The age of a thread is the number of consecutive choices just before this
  one at which it was passed over. A choice at which the thread is chosen, is
  not eligible or is not under its ROB minimum sets its age back to zero, and
  so does a cycle with no choice. After reset every age is zero.
* A thread is aged when A is not zero and its age is A or more.

When at least one eligible thread is aged, the choice is made among the aged
eligible threads only, in both modes. The aged thread with the largest age
wins, and among aged threads of equal age the first at or after the rotating
pointer wins. Micro-ops in flight are not compared among aged threads.
Otherwise the choice is made among all eligible threads by the rules above.
The rotating pointer moves past the chosen thread in both cases.

Two threads have equal ages only when they were first passed over at the same
choice, so the largest age belongs to the thread that has waited longest. Ages
are held in nine bits, one more than the limit, and never reach their largest
value while the bounds below hold, so they compare exactly.

Bounds
^^^^^^

The bounds hold for every limit A from 1 to 255, in the full build and in the
two-thread build. Take a thread X that stays eligible and under its ROB
minimum from one choice on:

.. table:: Bounds of the age guard

   ==============================================  ==================================
   Bound                                           Holds for
   ==============================================  ==================================
   X is passed over in at most A + 3 consecutive   Every A, both modes
   choices (A + 1 in the two-thread build)
   At most three other threads are chosen ahead    Every A, static mode, when static
   of X (one in the two-thread build)              mode has been on since reset
   At most three counted cycles come in a row      Every A, dynamic mode
   (see "Minimum guarantee")
   ==============================================  ==================================

X is aged after at most A passes. From then on, a thread can be chosen ahead
of X only when it is aged with an age at least as large as that of X, so it
was first passed over no later than X. Its age restarts at zero when it is
chosen, below the age of X, and it stays below for as long as X waits. Each of
the other threads is therefore chosen ahead of an aged X at most once, and X
is chosen after at most three more passes (one more in the two-thread build).

Every counted cycle is won by an aged thread. Once a thread has been chosen
while X waits, its age stays below that of X. It can be aged again only after
A more passes, and X is then aged as well and older, so it cannot win. Each
other thread is therefore chosen as an aged thread at most once while X waits,
whatever uncounted cycles lie between, and at most three counted cycles fall
in one wait of X.

In static mode the rotating pointer alone passes at most three other threads
before X. With A of four or more no thread is ever aged there, and with A of
three an aged thread wins only where the pointer would choose it as well, so
the guard never changes a choice. With A of 1 or 2 aged threads can go ahead of
the thread at the pointer, but a thread chosen while X waits cannot be chosen
again before X, so the static bound of at most three other threads still
holds. The exception is a write of ``MODE`` that turns static mode on. Ages
are kept across it, so a thread aged in dynamic mode can still go ahead of the
thread at the pointer in the first choices after the write.

Every micro-op takes a ROB entry, so a thread whose next micro-op fits under
its minimums is under its ROB minimum, and the bounds cover it. Its group is
taken in R1 of the cycle after the choice, unless a rename rule of its own
stops it there (a flush, a block, a group that is no longer presented, or a
wrong guess after a whole group). The age restarts from zero in that case too,
because the thread was chosen.

These events end an age because they make the thread ineligible for at least
one choice: a flush of the thread, a recovery in progress, a park, a kill, a
serializing micro-op in flight, a full redirect log, and the wait of up to
three cycles after an allowance cut the thread's group short. A wake or a
start begins with an age of zero.

Changing the limit
^^^^^^^^^^^^^^^^^^

A write of ``RENAME_AGE`` applies to choices from the second cycle after the
APB access phase, and the choice in the first cycle after it still uses the old
value. Ages are counted whatever the value and are not reset by the write, so a
thread whose age already reaches the new value is aged at the first choice that
uses it. A thread that waits across writes of non-zero limits is passed over
in at most A + 3 consecutive choices, where A is the largest limit in force
during its wait.

Writing shares
~~~~~~~~~~~~~~

``SHARE(T,R)`` reads the stored minimum and cap. Offsets 0x21C + 32T and the
share registers of threads beyond ``NumThreads`` are unmapped. A write whose
minimum exceeds its cap, whose cap exceeds the pool, or that would make the
minimums of all threads for R exceed the pool is answered with
``apb_pslverr_o`` and changes nothing.

A new minimum or cap applies to groups taken in R1 from the second cycle after
the APB access phase of the write. A thread above a new cap keeps what it
holds and allocates nothing of that resource until it has drained below the
cap. Nothing is flushed. A cap of zero stops a thread at its first micro-op
that needs the resource, and a ROB cap below four stops it once its tail row
is full.

Static mode
~~~~~~~~~~~

``MODE`` bit 0 selects static mode. In static mode the minimum and the cap of
every thread are a quarter of every pool (64 ROB entries, 6 IQ0, 6 IQ1, 8 MQ,
6 FQ, 32 integer and 16 FP registers in the full build), and the share
registers keep their values but are ignored. A thread also holds at most
``NumCheckpoints / NumThreads`` checkpoints (6 in the full build, and 8 in the
two-thread build, where the limit of eight per thread is the smaller), so a
branch of a thread below that number always gets a checkpoint. Every choice among threads is
round-robin:

==================  ==============================================================
Choice              Static mode
==================  ==============================================================
Rename              The first eligible thread at or after a pointer that moves past
                    every chosen thread. Micro-ops in flight are not compared
Select              The rotating thread pointer of each port, as in dynamic mode
Commit              The first committable thread at or after a pointer that moves
                    past every committing thread. A pending kill still goes first
Walk-back           Threads waiting for the walker are served in round-robin order,
                    as in dynamic mode
==================  ==============================================================

A thread's eligibility depends only on its own allowances, so no limit and no
priority of a thread depends on another thread's occupancy.

A write of ``MODE`` changes the minimums and caps in force but frees nothing.
A thread that holds more than a quarter of a pool when static mode is turned on
takes no more of it and keeps what it holds until its micro-ops free it, and
until then another thread can be refused part of its static minimum of that
pool (see "Minimum guarantee"). Turn static mode on while the threads are
parked or drained when the minimums must hold from the first choice.

ALU micro-ops are bound to ports by the thread's own rotation over ALU0, ALU1
and ALU/BR, which starts at ALU0 after reset. It advances by every ALU
micro-op that the thread takes in R1, including those of a group that a flush
squashes in R2. The binding of a thread's micro-ops, and therefore the issue
queue they occupy, depends in static mode only on that thread's own micro-ops.

Static mode does not partition select bandwidth. Threads that share a port take
turns at its select, so a thread's micro-ops can wait longer in its own quarter
of a queue while other threads have ready micro-ops for the same port.

Switching the mode takes effect like a share write, for later allocations only.
A thread above its new cap drains and nothing is flushed.

Miss throttle
~~~~~~~~~~~~~

A thread is miss-throttled while the micro-op at the head of its reorder
buffer is a load whose applied status was ``LoadMiss`` and that has not
completed, and for 16 cycles after the last cycle in which that held. The
status counts from the cycle after the replay unit applies it (S+5 of the
load). The load counts as not completed also in the cycle of its REFILL
completion. A missed head load that a full flush kills holds the condition
until the walk-back has passed it, up to the cycle before the killed entries
leave ``rob_count``. A miss-throttled thread uses its minimum as its cap for
every resource, so it cannot grow past its minimums but keeps what it holds. The
throttle is shown in ``status_o[T].miss_throttled`` and in ``THREAD_STATE(T)``
bit 2, one cycle after the cycle that decides it, and it takes effect on the
allowances from the cycle after that. In static mode the minimum equals the
cap, so the throttle changes nothing there.
