Load-store unit interface
=========================

The load-store unit (``ysmt_lsu``) executes the loads, stores and fences of a
four-thread RV64 core out of order and keeps the memory accesses of every
thread within the RVWMO memory model. Each thread has its own load queue and
store queue of 16 entries. A load runs through a three-cycle pipeline and takes
its data from the cache or from an older store of its own thread. A store
writes the cache only after it has committed. The core and the L1 data cache
are outside the block.

The block has one clock (``clk_i``, 320 MHz) and one active-low asynchronous
reset (``rst_ni``). Every port is sampled or driven on the rising edge of
``clk_i``. The types named below are packed structs and enums of the package
``ysmt_lsu_pkg``, which does not import the engine's package, and the field
tables give them in declaration order, most significant field first.
Addresses are 56-bit physical byte addresses. The block has no address
translation, no device (non-cacheable) accesses and no atomic operations.

Cycle names
-----------

You will see these names in the timing rules.

========  ====================================================================
Name      Meaning
========  ====================================================================
D         The cycle in which a micro-op is dispatched. Its entry is allocated
          at the end of D
A         The first cycle of the load or store pipeline, in which a load or
          store is presented on its port or a parked load is taken from its
          entry
M         A+1. The cache read and the searches of the queues
W         A+2. The cache answer, the load status and the completions
C         The cycle in which a micro-op is committed
F         The cycle in which a flush is presented
Q         The cycle in which a write request is presented to the cache. Its
          answer comes in Q+1
========  ====================================================================

State written at the end of a cycle is seen by every search and decision from
the next cycle on. A rule that says "at the start of cycle t" refers to that
state, and "an event in t" takes effect from t+1 unless the rule says
otherwise.

Parameters
----------

``MemBase`` and ``MemLimit`` are parameters of ``ysmt_lsu``. The others are
constants of the package.

======================  ================  ================================================
Parameter               Value             Meaning
======================  ================  ================================================
``MemBase``             0x0_8000_0000     First byte of the memory range
``MemLimit``            0x1_0000_0000     First byte past the memory range
``NumThreads``          4                 Hardware threads
``LqEntries``           16                Load-queue entries per thread
``SqEntries``           16                Store-queue entries per thread (stores and
                                          fences)
``DispatchWidth``       4                 Memory micro-ops per dispatch
``CommitWidth``         4                 Loads, and stores and fences, per commit
``SeqW``                9                 Sequence number width
``LqIdxW``, ``SqIdxW``  5                 Queue index width (4-bit entry, wrap bit)
``RobIdxW``             8                 Reorder buffer index, echoed in completions
``PregW``               8                 Destination physical register of a load
``PaddrW``              56                Physical address width
``LineBytes``           64                Cache line size
``SlotWait``            8                 Busy load cycles before a slot request
======================  ================  ================================================

Both parameters are 56-bit addresses (``paddr_t``). They must be multiples of
8, with ``MemBase`` below ``MemLimit``, so the highest range ends at
2\ :sup:`56` - 8.

Identity and order
------------------

A micro-op is named by its thread and its sequence number (``seq``), the
engine's count of the thread's micro-ops in program order, modulo 512. Age is
defined only inside a thread. Micro-op a is older than micro-op b of the same
thread when ``(b - a) mod 512`` lies between 1 and 255. Nothing in the block
compares the age of micro-ops of different threads.

Two indices, which the core assigns at dispatch, order the memory micro-ops of
a thread:

* ``lq_idx`` is the number of loads of the thread dispatched before the
  micro-op, modulo 32. A load occupies load-queue entry ``lq_idx mod 16``.
* ``sq_idx`` is the number of stores and fences of the thread dispatched
  before the micro-op, modulo 32. A store or fence occupies store-queue entry
  ``sq_idx mod 16``.

A load's ``sq_idx`` bounds the stores and fences older than it. A store or
fence with index s is older than a load with ``sq_idx`` b when ``(b - s) mod
32`` lies between 1 and 16 (package function ``sq_before``). A store's
``lq_idx`` bounds the loads younger than it. A load with index l is younger
than a store with ``lq_idx`` b unless ``(b - l) mod 32`` lies between 1 and 16
(package function ``lq_before``).

Ports
-----

==================  ===  ===================  ======  ===========  =========================================
Port                Dir  Type                 Bits    Cycle        Description
==================  ===  ===================  ======  ===========  =========================================
``clk_i``           in   ``logic``            1                    Clock
``rst_ni``          in   ``logic``            1       Any          Asynchronous reset, active low (see
                                                                   "Reset")
``dispatch_i``      in   ``lsu_dispatch_t``   91      D            Memory micro-ops of one thread
``load_i``          in   ``lsu_load_req_t``   136     A            Load
``store_i``         in   ``lsu_store_req_t``  190     A            Store
``commit_i``        in   ``lsu_commit_t``     9       C            Loads, stores and fences committed by
                                                                   one thread
``flush_i``         in   ``lsu_flush_t``      4 x 11  F            Element T: flush of thread T
``release_o``       out  ``lsu_release_t``    4 x 10  C+1, or the  Element T: entries of thread T freed in
                                                      cycle after  the previous cycle, registered
                                                      a store is
                                                      freed
``load_status_o``   out  ``lsu_status_t``     14      W            Status of a load presented on
                                                                   ``load_i``
``load_cpl_o``      out  ``lsu_cpl_t``        102     W            Completion of a load presented on
                                                                   ``load_i``
``late_cpl_o``      out  ``lsu_cpl_t``        102     W            Completion of a parked load, in the W
                                                                   of its execution from its entry
``store_cpl_o``     out  ``lsu_cpl_t``        102     W            Completion of a store
``slot_req_o``      out  ``logic``            1       t            The core presents no load in t+2,
                                                                   registered
``careful_o``       out  ``thread_mask_t``    4       W+1 on       Bit T: thread T is in careful mode,
                                                      refetch      registered
``write_error_o``   out  ``thread_mask_t``    4       Q+2          Bit T: a write of thread T was
                                                                   answered ``CacheError``, registered
``dc_read_o``       out  ``dc_read_req_t``    61      M            Cache read of a load, registered
``dc_read_i``       in   ``dc_read_resp_t``   68      W            Answer to the read of the previous
                                                                   cycle
``dc_write_o``      out  ``dc_write_req_t``   128     Q            Cache write of committed stores
``dc_write_i``      in   ``dc_write_resp_t``  4       Q+1          Answer to the write of the previous
                                                                   cycle
``dc_fill_i``       in   ``dc_line_t``        51      Any          A line is now present in the cache
``dc_inval_i``      in   ``dc_line_t``        51      Any          A line has left the cache
==================  ===  ===================  ======  ===========  =========================================

``load_status_o``, ``load_cpl_o`` and ``late_cpl_o`` depend on ``dc_read_i``
of the same cycle. The three completions also depend on ``flush_i`` of the
same cycle, because a micro-op that a flush kills in its W is not completed.
``dc_write_o`` depends on no input of its own cycle.

Dispatch
--------

.. table:: ``lsu_dispatch_t``

   ==========  =============================  ==============================================
   Field       Width                          Meaning
   ==========  =============================  ==============================================
   ``valid``   1                              Micro-ops are dispatched this cycle
   ``thread``  2                              Thread of every slot
   ``slot``    4 x 22 (``lsu_disp_slot_t``)   Slot i, slot 0 oldest
   ==========  =============================  ==============================================

.. table:: ``lsu_disp_slot_t``

   ==========  ==============  ========================================================
   Field       Width           Meaning
   ==========  ==============  ========================================================
   ``valid``   1               The slot carries a micro-op
   ``kind``    2               ``mem_kind_e``: ``MemLoad``, ``MemStore`` or ``MemFence``
   ``seq``     9               Sequence number
   ``lq_idx``  5               Loads of the thread dispatched before it
   ``sq_idx``  5               Stores and fences of the thread dispatched before it
   ==========  ==============  ========================================================

A dispatch carries up to four memory micro-ops of one thread in program order,
valid as a prefix from slot 0. A slot is dispatched when ``valid`` and its own
``valid`` are both high. Loads take load-queue entries, and stores and fences
take store-queue entries, at the end of D. There is no backpressure. The core
holds one credit per entry and dispatches only into free entries (see
"Release and credits"). A load or store can be presented on its port from D+1.

A fence is never presented on a port and gets no completion, because the core
treats it as complete at dispatch. The block follows it from its dispatch and
its commit alone (memory ordering chapter, Fences).

Load port
---------

.. table:: ``lsu_load_req_t``

   =============  =================  ====================================================
   Field          Width              Meaning
   =============  =================  ====================================================
   ``valid``      1                  A load is presented
   ``thread``     2                  Thread
   ``seq``        9                  Sequence number
   ``rob_idx``    8                  Reorder buffer index, echoed in the completion
   ``lq_idx``     5                  Its own load-queue index
   ``sq_idx``     5                  Stores and fences of the thread older than it
   ``dst_class``  2                  ``reg_class_e``: destination class (``RegNone`` for x0)
   ``dst``        8                  Destination physical register
   ``insn``       32                 Instruction word
   ``base``       64                 Value of the base register
   =============  =================  ====================================================

The address is ``base`` plus the sign-extended immediate in ``insn`` bits
31:20. The access size comes from ``insn`` bits 13:12, the extension from bit
14 and the opcode:

=============  =======  ======  ===================================================
Instruction    funct3   Size    Result on ``data``
=============  =======  ======  ===================================================
``LB``         000      1       Sign-extended
``LH``         001      2       Sign-extended
``LW``         010      4       Sign-extended
``LD``         011      8       As read
``LBU``        100      1       Zero-extended
``LHU``        101      2       Zero-extended
``LWU``        110      4       Zero-extended
``FLW``        010      4       NaN-boxed (bits 63:32 are ones)
``FLD``        011      8       As read
=============  =======  ======  ===================================================

``FLW`` and ``FLD`` have the LOAD-FP opcode (0000111), the others the LOAD
opcode (0000011). Each cycle of its pipeline:

.. table:: Load pipeline

   =====  =========================================================================
   Cycle  At the ports
   =====  =========================================================================
   A      ``load_i`` presents the load. The address is computed and checked, and the
          read request is registered at the end of A
   M      ``dc_read_o`` presents the thread, the address and the size, unless the
          load faulted in A. The load searches the store queue and the load queue
          of its thread and decides whether it parks (table below)
   W      ``dc_read_i`` answers. ``load_status_o`` presents the status, and with
          ``LoadHit`` ``load_cpl_o`` presents the completion
   =====  =========================================================================

The first row of the next table that applies gives the outcome. Rows 4 to 7
are decided in M, on the state at the start of M.

.. table:: Outcome of a load

   ===  ===========================================================  ==================  =========================
   Row  Condition                                                    Status              Completion in W
   ===  ===========================================================  ==================  =========================
   1    A flush kills the load in A, M or W                          Any value           None
   2    The address is not a multiple of the size                    ``LoadHit``         Exception, cause 4
   3    The address (the 64-bit sum) lies outside                    ``LoadHit``         Exception, cause 5
        [``MemBase``, ``MemLimit``)
   4    An older fence of the thread has not passed                  ``LoadMiss``        None, parked (fence)
   5    The thread is careful, and an older store of the thread      ``LoadMiss``        None, parked (careful)
        has not been presented or an older load of the thread has
        not completed (memory ordering chapter, Careful mode)
   6    The youngest overlapping older store covers part of the      ``LoadMiss``        None, parked (overlap)
        load's bytes
   7    The youngest overlapping older store covers every byte of    ``LoadHit``         Data of the store
        the load
   8    ``dc_read_i`` answers ``CacheDone``                          ``LoadHit``         Data of the cache
   9    ``dc_read_i`` answers ``CacheError``                         ``LoadHit``         Exception, cause 5
   10   ``dc_read_i`` answers ``CacheMiss``                          ``LoadMiss``        None, parked (miss)
   11   ``dc_read_i`` answers ``CacheBusy``                          ``LoadMiss``        None, parked (busy)
   12   ``dc_read_i`` answers ``CacheConflict``                      ``LoadConflict``    None, nothing kept
   ===  ===========================================================  ==================  =========================

A load that faults in A (rows 2 and 3) makes no cache access (see "Errors").
The read of a load that parks in M (rows 4 to 6) or that forwards (row 7) is
still presented, and its answer is ignored. After ``LoadConflict`` the load's
entry stays allocated and the core presents the load again.

Store search and refetch
~~~~~~~~~~~~~~~~~~~~~~~~

The stores a load searches in M, and the cycle in which a store stops being a
source, are given in the memory ordering chapter (Forwarding). The forwarded
bytes are those of the store's ``data`` in their lane position. The load's
bytes are then shifted down by the address offset within the word and extended
as the instruction table gives.

A load that returns data (rows 7 and 8) completes with ``refetch`` when its
load-queue search in M finds a younger load of its thread on the same line
with a changed mark (memory ordering chapter, Changed marks and the refetch of
the older load). The same chapter (Store search) gives the marks of a load
that faults.

Store port
----------

.. table:: ``lsu_store_req_t``

   =============  =======  ==========================================================
   Field          Width    Meaning
   =============  =======  ==========================================================
   ``valid``      1        A store is presented
   ``thread``     2        Thread
   ``seq``        9        Sequence number
   ``rob_idx``    8        Reorder buffer index, echoed in the completion
   ``lq_idx``     5        Loads of the thread older than it
   ``sq_idx``     5        Its own store-queue index
   ``insn``       32       Instruction word
   ``base``       64       Value of the base register
   ``data``       64       Value of the data register
   =============  =======  ==========================================================

The address is ``base`` plus the sign-extended immediate in ``insn`` bits 31:25
and 11:7, and the size comes from ``insn`` bits 13:12 (``SB``, ``SH``, ``SW``,
``SD``, ``FSW`` and ``FSD``). The low bytes of ``data`` are stored, so ``FSW``
stores bits 31:0.

.. table:: Store pipeline

   =====  =========================================================================
   Cycle  At the ports
   =====  =========================================================================
   A      ``store_i`` presents the store. The address is computed and checked. At
          the end of A the address, the byte mask and the data in lane position are
          written into its entry, or its exception when it faults
   M      The store searches the younger loads of its thread
   W      ``store_cpl_o`` presents the completion
   =====  =========================================================================

In M a store without an exception searches the younger loads of its thread,
and its completion carries ``refetch`` when it finds one that read a stale
value (memory ordering chapter, Store search). A store that faults in A
completes with its exception (see "Errors").

Load status
-----------

.. table:: ``lsu_status_t``

   ==========  =================  ============================================================
   Field       Width              Meaning
   ==========  =================  ============================================================
   ``valid``   1                  A status this cycle
   ``thread``  2                  Thread of the load
   ``seq``     9                  Sequence number of the load
   ``status``  2                  ``load_status_e``: ``LoadHit``, ``LoadMiss`` or ``LoadConflict``
   ==========  =================  ============================================================

Every load presented on ``load_i`` gets exactly one status, in its W, also
when a flush has killed it. A load that executes again from its entry gets
none.

==================  ==========================================================================
Status              Meaning
==================  ==========================================================================
``LoadHit``         The completion is on ``load_cpl_o`` in the same cycle, with the data or
                    with an exception
``LoadMiss``        The load is parked in its entry. It completes later on ``late_cpl_o``,
                    exactly once unless a flush kills it
``LoadConflict``    The block keeps nothing of the load, and the core presents it again
==================  ==========================================================================

The status of a killed load has no meaning, and the core ignores it.

Completions
-----------

.. table:: ``lsu_cpl_t``

   =============  ===============  ====================================================
   Field          Width            Meaning
   =============  ===============  ====================================================
   ``valid``      1                Completion this cycle
   ``thread``     2                Thread of the micro-op
   ``seq``        9                Sequence number of the micro-op
   ``rob_idx``    8                As presented on the port
   ``exception``  1                The micro-op raised an exception
   ``cause``      6                Exception code when ``exception`` is set, else 0
   ``refetch``    1                Run the micro-op again from its own pc
   ``dst_class``  2                ``reg_class_e``: as presented for a load, ``RegNone``
                                   for a store
   ``dst``        8                As presented for a load, 0 for a store
   ``data``       64               The result of a load, 0 for a store and for a
                                   load with an exception
   =============  ===============  ====================================================

``load_cpl_o`` completes the loads presented on the port with status
``LoadHit``, in their W. ``late_cpl_o`` completes the parked loads, in the W of
the execution from their entry that returns data or faults. The two are never
valid in the same cycle, because both come from the one load pipeline.
``store_cpl_o`` completes every store in its W. A completion with an exception
never carries ``refetch``. A load completion with ``refetch`` still carries the
data. Nothing is completed for a micro-op that a flush has killed.

For ``refetch`` the core must run the micro-op again from its own pc. It
empties the thread when the micro-op reaches the head of its reorder buffer
and fetches again from that micro-op.

Parked loads
------------

A parked load waits in its entry with one reason, the row of the outcome table
that parked it last. It leaves the pipeline at the end of that W. In this
chapter a parked load is ready in a cycle after its W at whose start its
reason has cleared:

.. table:: Park reasons

   =====================  =====================================================================
   Reason                 Cleared by
   =====================  =====================================================================
   Fence (row 4)          Every older fence of the thread has passed
   Careful (row 5)        The condition of row 5 no longer holds
   Overlap (row 6)        The store that decided row 6 is performed
   Miss (row 10)          A fill of the load's line in its M or later
   Busy (row 11)          A fill of any line in the load's M or later
   Conflict               Nothing. A load that executes again from its entry and gets
                          ``CacheConflict`` is ready from W+1
   =====================  =====================================================================

A reason can clear while the load is still in M or W, as the memory ordering
chapter gives for each case (table "Events that meet on one entry or line").
The load is then ready from W+1.

In every cycle in which no load is presented on ``load_i``, one ready parked
load enters A, when one is ready. Threads take turns by a rotating pointer that
moves past the thread whose load entered A, and within a thread the oldest
ready load goes first. The load runs through M and W as in the outcome table
(rows 2 and 3 cannot occur again), presents its read on ``dc_read_o`` in M and
gets no status. When it parks again it gets a new reason.

Slot request
~~~~~~~~~~~~

The block counts the cycles that begin with a ready parked load and in which a
load is presented on ``load_i``. The count stops at eight, it restarts at zero
at the end of every cycle that begins with no ready parked load, and it keeps
its value in every other cycle.
``slot_req_o`` is high in cycle t when the count at the start of t is eight
and ``slot_req_o`` was low in the seven cycles before t. It is high for one
cycle at a time, and at most once in any eight cycles.

When ``slot_req_o`` is high in cycle t, the core presents no load in t+2, and
a ready parked load takes that cycle. The parked loads of all threads together
therefore take at most one cycle in eight from the core's loads, no load of
the core is ever answered with ``LoadConflict`` for them, and the oldest ready
parked load of a thread enters A within 40 cycles of becoming the oldest ready
parked load of its thread.

Commit
------

.. table:: ``lsu_commit_t``

   ==========  =====  ===============================================================
   Field       Width  Meaning
   ==========  =====  ===============================================================
   ``valid``   1      A commit this cycle
   ``thread``  2      Thread
   ``loads``   3      Loads committed, 0 to 4, oldest first
   ``stores``  3      Stores and fences committed, 0 to 4, oldest first
   ==========  =====  ===============================================================

One thread commits per cycle. Committed loads are released at the end of C.
Committed stores and fences stay in the store queue until they are performed
(see "Drain"). A committed store or fence is never killed.

Flush
-----

.. table:: ``lsu_flush_t``

   ============  =====  ==============================================================
   Field         Width  Meaning
   ============  =====  ==============================================================
   ``valid``     1      Flush this cycle
   ``all``       1      Every uncommitted micro-op of the thread is killed
   ``boundary``  9      First killed sequence number when ``all`` is low
   ============  =====  ==============================================================

A flush of thread T in F kills every uncommitted micro-op of T when ``all`` is
set, and otherwise every uncommitted micro-op of T whose sequence number s has
``(s - boundary) mod 512 < 256`` (package function ``flush_kills``). In F the
block:

* frees the killed entries of T at the end of F and rewinds T's tails to the
  first killed entry of each queue, so the next load dispatched takes the
  ``lq_idx`` of the first killed load and the next store or fence the
  ``sq_idx`` of the first killed store or fence,
* drops T's killed loads and stores in A, M and W and every parked load it
  kills (the read of a load killed in A or M may still be presented, and its
  answer is ignored),
* reports nothing for a killed micro-op from F on, except the status of a load
  presented on the port.

Each thread has its own element of ``flush_i``, so a thread is flushed at most
once per cycle. Killed entries are never counted on ``release_o``, because the
core takes their credits back when it rewinds its own indices.

Release and credits
-------------------

.. table:: ``lsu_release_t``

   ==========  =====  ==================================================================
   Field       Width  Meaning
   ==========  =====  ==================================================================
   ``loads``   5      Load-queue entries of the thread freed at the end of the
                      previous cycle
   ``stores``  5      Store-queue entries of the thread freed at the end of the
                      previous cycle
   ==========  =====  ==================================================================

The core holds one credit per entry of each queue of each thread, 16 and 16
after reset. It spends one for every load, and one for every store or fence,
that it dispatches, takes back the credits of killed entries at a flush, and
gets the others back on ``release_o``. It may spend a credit from the cycle
after ``release_o`` shows it.

A load is freed at the end of its C, so ``release_o[T].loads`` in C+1 equals
the ``loads`` committed by T in C. A store-queue entry is freed at the end of
the first cycle at whose end it is performed and every older entry of its
thread is free. Entries are therefore freed in program order, and several can
be freed in one cycle, for example when one write performs several stores.
Stores are performed by the answer to their write, and a fence when it passes
(see "Drain").

Careful mode
------------

A thread that reports a refetch runs in careful mode for a while, so that the
refetched micro-op executes without speculation. The states of the mode, the
micro-op it records and its end marker are given in the memory ordering
chapter (Careful mode). No other thread is affected.

``careful_o[T]`` is high in every cycle that begins with thread T armed or
ending. It rises in the cycle after the W of the completion that reports the
refetch, and falls in the cycle after the mode ends. Row 5 of the outcome
table reads ``careful_o`` of the load's M cycle.

Data cache side
---------------

.. table:: ``dc_read_req_t``

   ==========  ==========  ==============================================================
   Field       Width       Meaning
   ==========  ==========  ==============================================================
   ``valid``   1           A read request this cycle
   ``thread``  2           Thread of the load
   ``addr``    56          Byte address of the load
   ``size``    2           ``size_e``: log2 of the access size in bytes
   ==========  ==========  ==============================================================

.. table:: ``dc_read_resp_t``

   ==========  ====================  ====================================================
   Field       Width                 Meaning
   ==========  ====================  ====================================================
   ``valid``   1                     The answer to the read of the previous cycle
   ``answer``  3                     ``cache_answer_e``: ``CacheDone`` (a hit),
                                     ``CacheMiss``, ``CacheBusy``, ``CacheConflict`` or
                                     ``CacheError``
   ``data``    64                    With ``CacheDone``: the aligned 8-byte word that
                                     holds the load's bytes
   ==========  ====================  ====================================================

.. table:: ``dc_write_req_t``

   ==========  =====  ====================================================================
   Field       Width  Meaning
   ==========  =====  ====================================================================
   ``valid``   1      A write request this cycle
   ``thread``  2      Thread of the stores
   ``word``    53     Address of the 8-byte word (address bits 55:3)
   ``mask``    8      Bytes written, bit i for byte i of the word
   ``data``    64     Data, byte i in bits 8i+7:8i, zero outside the mask
   ==========  =====  ====================================================================

.. table:: ``dc_write_resp_t``

   ==========  ====================  ====================================================
   Field       Width                 Meaning
   ==========  ====================  ====================================================
   ``valid``   1                     The answer to the write of the previous cycle
   ``answer``  3                     ``cache_answer_e``: ``CacheDone``, ``CacheMiss``,
                                     ``CacheBusy``, ``CacheConflict`` or ``CacheError``
   ==========  ====================  ====================================================

.. table:: ``dc_line_t`` (``dc_fill_i`` and ``dc_inval_i``)

   ==========  =====  ====================================================================
   Field       Width  Meaning
   ==========  =====  ====================================================================
   ``valid``   1      A fill or invalidation this cycle
   ``line``    50     Address of the 64-byte line (address bits 55:6)
   ==========  =====  ====================================================================

The block presents at most one read and one write per cycle. Reads come from
loads in M. Writes come from committed stores through the drain below.

Cache contract
~~~~~~~~~~~~~~

The cache must behave as follows, and the block relies on every point.

* It answers every read and every write exactly once, in the cycle after the
  request, and presents no answer otherwise.
* It holds one copy of memory for all threads. A write answered ``CacheDone``
  changes memory at the end of its request cycle. A read returns memory as it
  was at the start of its request cycle. A read in the cycle of a write to the
  same line therefore returns the data from before the write, and a read in a
  later cycle than a write answered ``CacheDone`` returns the written data.
* A write answered ``CacheMiss``, ``CacheBusy``, ``CacheConflict`` or
  ``CacheError`` has not changed memory.
* Every ``CacheMiss`` answer, to a read or a write, is followed by a fill of
  the same line, and every ``CacheBusy`` answer by a fill of any line, in the
  cycle of the request or later, so the fill can come before the answer.
* Data written by another agent reaches a line only after an invalidation of
  that line. A read in the cycle of the invalidation or earlier returns the
  data from before.

A fill carries no data. It only wakes waiting loads and stores, which execute
or are sent again, and may be answered ``CacheMiss`` again.

Drain
~~~~~

Committed stores are sent to the cache by the drain, at most one write per
cycle. A store is ready to send in a cycle when, at its start:

* it is committed and not performed,
* it has no write waiting for its answer,
* it does not wait for a fill,
* every older fence of its thread has passed,
* every older store of its thread in the same 8-byte word is performed.

In every cycle in which a store is ready, the drain presents one write. It
serves the first thread at or after a rotating pointer that has a store ready,
and the pointer moves past that thread. The write carries the thread's oldest
ready store merged with the stores that follow it, as the memory ordering
chapter gives (Store order and merged writes). The mask is the union of their
masks, and a byte written by several takes the value of the youngest.

The answer in Q+1 applies to every store of the write:

===================  =============================================================================
Answer               Outcome
===================  =============================================================================
``CacheDone``        The stores are performed at the end of Q+1. Memory changed at the end of Q
``CacheError``       The stores are performed at the end of Q+1 without changing memory (see
                     "Errors")
``CacheMiss``        The stores wait for a fill of the line in Q or later, and are ready from the
                     cycle after it, Q+2 at the earliest
``CacheBusy``        The stores wait for a fill of any line in Q or later, as for a miss
``CacheConflict``    The stores are ready again from Q+2
===================  =============================================================================

One thread's waiting stores never hold back another thread's.

A fence passes at the end of the first cycle at whose start it is committed
and every older store of its thread is performed. It counts as passed from the
next cycle, for the loads and stores younger than it. Older fences do not
enter the condition, so fences committed together with no store between them
pass in the same cycle.

When requests meet
------------------

The meetings of a load, a store, a snoop, a fill and a cache answer on one
load entry or line in the same or adjacent cycles are given in the memory
ordering chapter, in the table "Events that meet on one entry or line". The
table below gives the other meetings.

.. table:: Outcome of other requests on one entry, line or port

   =============================================  =============================================================
   Requests                                       Outcome
   =============================================  =============================================================
   A fill and an invalidation of one line in one  Both apply. The fill wakes, and the invalidation marks
   cycle
   A flush and a dispatch of the same thread in   The flush applies to the dispatched slots too. A slot it kills
   one cycle                                      is not allocated, and the tails end at the first killed slot
   A flush and a commit of the same thread in     The commit applies first, so the micro-ops it commits
   one cycle                                      survive a flush with ``all`` set
   A flush and a drain answer of the same thread  Independent, because committed stores and fences are never
   in one cycle                                   killed
   A flush and a load executing again from its    The load is dropped in A, M or W and never completes, and the
   entry                                          cycle of A is lost
   A flush and a store search or line search in   The search counts the killed load, because it reads the load
   one cycle that finds a load the flush kills    queue as it was at the start of the cycle and the flush frees
                                                  the entry at its end. The store or older load then completes
                                                  with ``refetch`` unless the flush kills it too, which costs a
                                                  refetch and is never wrong
   A flush and a fill, an invalidation or a       Independent. The killed entries are freed at the end of the
   write request in one cycle                     cycle, and the others are woken or marked
   Flushes of two threads in one cycle            Both apply, independently
   Commit of a fence and the answer that          The fence passes at the end of the cycle after both have taken
   performs its last older store                  effect
   A release shown on ``release_o`` and a         Independent. The core spends a released credit one cycle
   dispatch in the same cycle                     after it is shown, so the dispatch takes other entries
   ``slot_req_o`` and no ready parked load in     The cycle stays empty
   t+2 (a flush killed it)
   =============================================  =============================================================

Reset
-----

``rst_ni`` resets the block. It is asserted asynchronously and must be
released synchronously to ``clk_i``, from a reset synchronizer outside the
block. The block has no other reset domain. While ``rst_ni`` is low:

* every queue and every pipeline stage is empty, and no write awaits its
  answer,
* no thread is careful, and the queue tails, the rotating pointers and the
  slot-request count are zero, so the first load and the first store or fence
  of each thread take index 0,
* every output is idle: the valids of ``load_status_o``, ``load_cpl_o``,
  ``late_cpl_o``, ``store_cpl_o``, ``dc_read_o`` and ``dc_write_o``, the
  counts of ``release_o``, and ``slot_req_o``, ``careful_o`` and
  ``write_error_o`` are low,
* the other output fields are zero too, except ``status`` of
  ``load_status_o`` and ``exception``, ``cause`` and ``data`` of
  ``late_cpl_o``, which follow ``dc_read_i`` in every cycle in which their
  valid is low,
* every input is ignored, so no port accepts a transfer, and answers, fills
  and invalidations are dropped.

The first cycle after reset is the cycle that ends with the first rising edge
of ``clk_i`` at which ``rst_ni`` is high. It begins in the reset state, so
every output is still idle in it, and it is otherwise a normal cycle. A
dispatch is accepted in it, and a load or store can be presented from the
cycle after its dispatch. Flushes, fills and invalidations in that cycle find
nothing to act on. The cache must not answer in that cycle, because no request
was made.

A reset in mid-traffic discards every entry, committed stores not yet
performed included, so the core must be reset with the block, and its credits
return to 16 and 16 per thread. The cache must send no answer after the reset
for a request made before it.

What the core must guarantee
----------------------------

The block relies on the following, and every point has an assertion in the
block. A run that breaks one of them is outside this specification.

#. Dispatch uses only free entries, within the credits. The slots of a
   dispatch are valid as a prefix, and their kinds are ``MemLoad``,
   ``MemStore`` or ``MemFence``.
#. The indices continue from the thread's tails. The loads of a dispatch take
   consecutive ``lq_idx`` values from the thread's load tail, the stores and
   fences consecutive ``sq_idx`` values from its store tail, and every slot's
   other index is the count at its place in program order. Sequence numbers
   rise in program order, and a thread's uncommitted micro-ops span less than
   256 sequence numbers.
#. A load or store is presented only for an entry dispatched in an earlier
   cycle and not killed, with the same thread, ``seq``, ``lq_idx`` and
   ``sq_idx``. A store is presented once. A load is presented once, and again
   only after ``LoadConflict``. A fence is never presented.
#. ``insn`` of a load is one of the nine loads of the instruction table, and
   ``insn`` of a store one of ``SB``, ``SH``, ``SW``, ``SD``, ``FSW`` and ``FSD``.
#. No load is presented in the second cycle after a cycle with ``slot_req_o``
   high.
#. A commit names only completed micro-ops of its thread, in program order.
   A load or store commits from the cycle after its completion, and only when
   that completion has no exception and no ``refetch``. A fence commits from
   the cycle after its dispatch. At most four loads and four stores and fences
   commit in one cycle.
#. A commit in the cycle of a flush of its thread with ``all`` low commits
   only micro-ops older than the boundary.
#. The cache keeps its contract, with an answer only in the cycle after a
   request and a fill after every ``CacheMiss`` and ``CacheBusy``.

Errors
------

.. table:: Errors and their outcome

   ================================  ==================================================================
   Case                              Outcome
   ================================  ==================================================================
   Misaligned load or store          Completion in W with cause 4 (load) or 6 (store)
   Address (the 64-bit sum) outside  Completion in W with cause 5 (load) or 7 (store), unless the
   [``MemBase``, ``MemLimit``)       access is also misaligned
   Cache read error                  Load completion with cause 5, in W of the execution that read it
   Cache write error, after commit   The write is dropped. Its stores count as performed for release,
                                     wakes, fences and store order, and ``write_error_o[T]`` is high
                                     in Q+2, because the store can no longer fault precisely. Loads
                                     that forwarded from the stores keep their values
   Input outside the guarantees      Not possible with a correct core or cache. Each is caught by an
   above                             assertion, and the block's behaviour after it is not defined
   ================================  ==================================================================

A load or store that faults in A makes no cache access and takes part in no
search. A faulting store writes no address into its entry, so it is never
sent to the cache, and the core's trap flush later kills it.

Joining the engine
------------------

The block follows the engine's conventions for a micro-op's identity, flushes
and load status. Joined with the engine, A is the engine's S+2, so the status
and a hit's data come in the engine's S+4. The engine would need three changes:

* Its store index and store credits must count fences, because a fence takes a
  store-queue entry here.
* Its REFILL completion port must take ``refetch``, because a load that
  executes again from its entry can find a changed younger load.
* ``slot_req_o`` in cycle t must mask the engine's LD select in t, so that no
  load reaches ``load_i`` in t+2.

Note that the engine counts credits for stores alone and takes back one store
per cycle (``sq_release_i``). A join also needs load-queue credits per thread
and the counts of ``release_o``.
