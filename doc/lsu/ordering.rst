Memory ordering
===============

The load-store unit executes the loads and stores of a thread out of order
and keeps every thread within RVWMO. A store writes the cache only after it
commits, and the cache performs it for every thread at once. Most rules of
RVWMO follow from that alone. The others are enforced inside each thread by
the mechanisms below.

.. table:: RVWMO rules that the block enforces

   ===============================================  =====================================
   Rule                                             Mechanism
   ===============================================  =====================================
   Load value axiom: a load sees the older stores   Forwarding and the store search
   of its own thread
   Loads to overlapping bytes in program order      Changed marks and the refetch of the
   (rule 2 of preserved program order)              older load
   Stores to overlapping bytes in program order     Store order and merged writes
   (rule 1)
   Fences (rule 4)                                  Fences
   Progress of a thread after a refetch             Careful mode
   ===============================================  =====================================

The A extension, acquire and release annotations and device accesses are
outside the block, so the rules of RVWMO that concern them do not arise.
Accesses are aligned, so two accesses that overlap always lie in one 8-byte
word.

Forwarding
----------

In M a load searches the stores of its own thread that are older than its
``sq_idx``, whose address was written by the end of the previous cycle and
which have not performed. Rows 6 and 7 of the load outcome table (interface
chapter) give the outcome from the youngest overlapping one. Stores of other
threads are never searched.

A store stops being a source when its performed state is registered, at the
end of the cycle in which its write is answered ``CacheDone`` or
``CacheError``. In that cycle a load still forwards from it or parks on it.
After a done answer this is correct, because memory already holds the store's
bytes at the start of the cycle, and a write requested in that cycle changes
memory only at its end. After an error answer the bytes never reach memory
(interface chapter, Errors). From the next cycle the load reads the cache, which may already hold
another thread's later write to the same bytes.

A store becomes visible to other threads only when the cache performs it, at
the same moment for all of them, so the machine is multi-copy atomic. A thread
may see its own store early, as RVWMO allows.

Store search
------------

A load may read the cache while an older store of its thread has no address
yet. In its M cycle the store searches the younger loads of its thread
(younger than its ``lq_idx``) that have a reading or performed mark
registered by the end of the previous cycle. A load that overlaps the store
and did not take those bytes from this store or a younger store has read a
stale value, and the store completes with ``refetch``.

A load carries its reading mark from the end of its M cycle until it returns
data, when the mark becomes the performed mark. The mark is cleared at the
end of W when the load returns no data (a miss, busy, conflict or error
answer). A load that parks in M (for a fence, careful mode or a partial
overlap) or that faulted in A never gets it. A parked load
is not flagged, because it searches the store queue again when it executes
again.

Changed marks and the refetch of the older load
-----------------------------------------------

Two loads of a thread to the same bytes must return values in coherence
order, even when the younger one executed first. Every load that has a
reading or performed mark carries a changed mark, which a snoop of its line
sets. A snoop is a write request of another thread on ``dc_write_o``,
whatever the cache answers, or an invalidation on ``dc_inval_i`` (an eviction
or a write by another agent). The snoop of cycle c sets the mark, by the end
of c, on every load of the line with a reading or performed mark registered
at the start of c. The writer's own loads are not marked by its writes,
because the store search and forwarding already order them. The changed mark
is cleared with the reading mark, when the load enters A and at the end of a W
with a miss, busy or conflict answer. A load that returns data keeps its
changed mark with its performed mark. After an error answer the changed mark is
kept as well, but the load then has neither a reading nor a performed mark, so
no search sees it.

A load that returns data in W (rows 7 and 8 of the load outcome table, on
either completion port) searches in M the younger loads of its thread on the
same 64-byte line that have a changed mark and a reading or performed mark.
When it finds one, the younger load may hold a value older than the one the
performing load returns, so the performing load completes with ``refetch``,
and the refetch flush kills the younger load, which runs again after it. The
mark is on a line, not a word, so a write to another word of the line can
cause a refetch that was not needed.

Fences
------

Every fence is taken as ``fence rw,rw``, whatever its predecessor and
successor sets. A fence takes a store-queue entry at dispatch and passes once
it has committed and every older store of its thread has performed (interface
chapter, Drain, gives the cycle). A load younger than a fence that has not
passed parks in M with the fence reason. Stores younger than a fence are not
sent before it passes. Because an older load commits before the fence does,
and a store drains only after it commits, every access before the fence has
performed when an access after it reads or writes. This orders every pair
across the fence, loads and stores alike, in real time.

The fence and careful reasons are conditions on the queue state, evaluated
again in every cycle for every parked load, and not events. A load therefore
needs no further event when such a reason clears while it is still in M or W.

Store order and merged writes
-----------------------------

The drain sends the committed stores of a thread in program order within
each 8-byte word. A store is sent while an older store of its thread is
unanswered or waits for a fill only when the two do not share a word, and a
thread's next write to a word goes out at the earliest in the cycle after the
answer to its previous write to that word. Stores to different words may
therefore perform out of program order, which RVWMO allows when no fence lies
between them.

The oldest ready store of a thread is merged with the contiguous committed
stores after it in the same word. The run stops at the first entry that is
not a committed store to that word, so it never crosses a fence. The merged
stores become visible together, each one overwritten at once by the next, so
no other thread can observe a state that program order forbids.

Careful mode
------------

A refetch could meet the same interleaving again when the thread runs the
micro-op a second time. When the block reports a refetch on a micro-op of
thread T, T enters careful mode and the block records the micro-op. While T is
careful, a load of T parks in M (row 5 of the load outcome table) when, at
the start of its M cycle, an older store of T has not been presented or an
older load of T has not completed, with its data or with an exception.

Careful mode has three states per thread, and ``careful_o`` is high in Armed
and Ending. The RTL splits Ending into ``CarefulFlushed``, before the end
marker is dispatched, and ``CarefulTracking``, after it (architecture chapter,
Careful mode).

.. table:: Careful mode

   =========  =====================================  ===========================================
   State      Left on                                Next state
   =========  =====================================  ===========================================
   Normal     Refetch reported on micro-op R         Armed, recording R
   Armed      Refetch reported on a micro-op older   Armed, recording the older micro-op
              than the recorded one
   Armed      Flush that kills the recorded          Ending, with the first load or store
              micro-op                               dispatched after the flush as end marker
   Ending     Flush that kills the end marker        Ending, with the first load or store
                                                     dispatched after that flush as end marker
   Ending     Refetch reported                       Armed, recording that micro-op
   Ending     End marker completed without           Normal
              refetch (a load returns its data, a
              store finishes its search, or either
              completes with an exception)
   =========  =====================================  ===========================================

Any other event leaves the state as it is, for example a refetch of a
micro-op younger than the recorded one, or a flush that kills neither the
recorded micro-op nor the end marker. A completion in the cycle of a flush
that kills its micro-op records nothing. A load or store dispatched in the
cycle of a flush and not killed by it counts as dispatched after that flush.
The block cannot know at a flush whether a load or store will follow it, so
careful mode stays on until the next one the thread dispatches has completed.

The refetched micro-op is the first one dispatched after the refetch flush,
so it executes without speculation and cannot be refetched again. When two
refetches are reported before the flush, only the older micro-op is
protected, and the younger one can be refetched once more. Every refetch flush
therefore moves the thread forward, and the number of refetch reports
between two mispredicts is bounded by the length of the program.

What holds by construction
--------------------------

.. table:: RVWMO rules that hold by construction

   ===============================  ===================================================
   Rule                             Reason
   ===============================  ===================================================
   Load then store to overlapping   A store writes the cache only after it commits, and
   bytes (rule 1)                   every older load has returned its value by then.
                                    The load never forwards from a younger store
   Address, data and control        A dependent micro-op waits for its operands. A
   dependencies (rules 9 to 11)     store's address and data are written together in
                                    A, so a load forwards only data that are final,
                                    and a store performs only after its branches have
                                    resolved and it has committed
   Pipeline dependencies (rules 12  A load forwards from a store only after the
   and 13)                          store's A, which waited for the operands that
                                    depend on the older load. A store performs only
                                    after it commits, when every older access has its
                                    address
   Multi-copy atomicity             The cache performs a store for every thread in one
                                    cycle, and no thread forwards from another
   Progress axiom                   Every committed store is sent and answered, and
                                    every miss or busy answer is followed by a fill
   ===============================  ===================================================

Decisions
---------

The table gives the outcome of every meeting of two events on one load entry
or line in the same or adjacent cycles. Cycle c is the cycle of the first
event, and a snoop is as defined in Changed marks. The models fixed the rules
that the plan left open for the meetings of a snoop, a fill or a store's
answer with a load in M or W and of a fill with a drain write, and for the
line search of loads that are still reading. They also fixed the states of
careful mode and the drain's merge with one write in flight per word, which
are stated in their own sections.

.. table:: Events that meet on one entry or line

   ============================================  ===========================================
   Meeting                                       Outcome
   ============================================  ===========================================
   Store in M in c, load in M in c               The load sees the store's address (written
                                                 at the end of c-1) and forwards from it or
                                                 parks. The store's search does not see the
                                                 load
   Store in A in c, load in M in c               The load does not see the store and reads
                                                 the cache. The store's search in c+1 sees
                                                 the load, marked reading at the end of c,
                                                 and flags it when it overlaps and did not
                                                 forward from a younger store. An answer
                                                 without data in c+1 clears the mark only
                                                 at the end of c+1, so the load is flagged
                                                 then as well, which costs a refetch and
                                                 is never wrong
   Older load in M in c+1, younger load in M     The older load's search sees the younger
   in c                                          load (in W, reading) and its changed mark
                                                 when a snoop set it in c
   Snoop in c, load in M in c                    The load reads the data from before the
                                                 write and is marked changed at the end of
                                                 c, although its reading mark is registered
                                                 only then
   Snoop in c, older load in M in c, younger     The older load also reads the data from
   load reading or performed                     before the write. Its search does not see
                                                 the mark set in c, so that snoop causes no
                                                 refetch
   Snoop in c, load in W in c                    The load's answer and completion are not
                                                 affected, and it is marked changed at the
                                                 end of c
   Write request of another thread in c, load    The read returns the written data when the
   in M in c+1                                   write was answered done, and the load is
                                                 not marked
   Write request of the load's own thread and    The read returns the data from before the
   read of one line in c                         write, and the load is not marked. A load
                                                 that overlaps the store forwards from it
                                                 or parks on it (Forwarding)
   Fill in the load's M or W cycle, answer miss  The load parks with its reason already
   or busy in W                                  cleared (interface chapter, Parked loads)
                                                 and needs no further fill. With any other
                                                 answer the fill has no effect on it
   Waited store performed in the load's M or W   The load parks on the partial overlap with
   cycle                                         its reason already cleared
   Fence passes, older store presented or older  The load parks with the fence or careful
   load completes in the load's M or W cycle     reason, which is found cleared when it is
                                                 evaluated again after W
   Fill in the request or answer cycle of a      The write is sent again without a further
   drain write answered miss or busy             fill (interface chapter, Drain)
   ============================================  ===========================================
