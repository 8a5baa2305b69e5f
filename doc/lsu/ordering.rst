Memory ordering
===============

The load-store unit executes the loads and stores of a thread out of order
and keeps every thread within RVWMO. It does so with four mechanisms that act
inside one thread: store-to-load forwarding from the thread's own unperformed
stores, the store search that catches a load which read before an older
store's address was known, changed marks that catch two loads of the thread
which read one line out of order, and fences that hold younger loads and
stores. Careful mode guarantees that a thread whose micro-op was refetched
makes progress. Everything else in RVWMO holds by construction, because a
store writes the cache only after it commits and the cache performs it for
every thread at once.

Every fence is treated as ``fence rw,rw``. The A extension, acquire and
release annotations and device accesses are outside the block, so the rules
of RVWMO that concern them do not arise.

Forwarding
----------

In M a load compares its word and byte mask with the stores of its own
thread that are older than its ``sq_idx``, whose address was written by the
end of the previous cycle and which have not performed. The youngest
overlapping one is the source. When it covers every byte of the load, its
data are forwarded in W. When it covers part of the load, or more than one
store supplies bytes, the load parks until that store performs. A store stops
being a source when its performed state is registered, which is at the end of
the cycle in which its write is answered done (the cycle after the request).
Until then the load forwards, which is correct because the store is older
than the load and no other write to the line can be requested in between.
From the next cycle the load reads the cache, which may already hold another
thread's later write to the same bytes.

Stores of other threads are never searched. A store becomes visible to other
threads only when the cache performs it, at the same moment for all of them,
so the machine is multi-copy atomic. A thread may see its own store early, as
RVWMO allows.

Store search
------------

A load may read the cache while an older store of its thread has no address
yet. When that store's address is written at the end of its A cycle, the
store searches in M the younger loads of its thread (younger than its
``lq_idx``) that have a reading or performed mark registered by the end of
the previous cycle. A load that overlaps the store and did not take those
bytes from this store or a younger store has read a stale value, and the
store completes with refetch. The core then empties the thread when the
store reaches its head and runs it again from the store.

A load carries its reading mark from the end of its M cycle until it returns
data, when the mark becomes the performed mark. The mark is cleared at the
end of W when the load parks, misses or conflicts, and a load that parks in M
(for a fence, careful mode or a partial overlap) never gets it. A parked load
is not flagged, because it searches the store queue again when it executes
again. A load in W whose answer is a miss, busy or conflict still has its mark
in that cycle, so a store search in that cycle flags it and the store is
refetched, which costs time and is never wrong.

Changed marks and the refetch of the older load
-----------------------------------------------

Two loads of a thread to the same bytes must return values in coherence
order, even when the younger one executed first. Every load that has a
reading or performed mark carries a changed mark. A snoop of its line sets
it: another thread's drain write request (whatever the cache answers), an
invalidation or an eviction. The writer's own loads are not marked by its
writes, because the store search and forwarding already order them.

The snoop of cycle c marks, by the end of c, every load with a reading or
performed mark registered at the start of c, and also the load in M in
cycle c. That load reads the data from before the write, because a read and a
write request in the same cycle are ordered read first, and it gets its
reading mark only at the end of c, so the snoop must compare it separately. A
load in M in cycle c+1 or later reads the new data and sees the marks
registered at the end of c.

A load that returns data in W (a cache hit or a full forward, on the load
port or the late completion port) searches in M the younger loads of its
thread on the same 64-byte line that have a changed mark and a reading or
performed mark. When it finds one, the younger load may hold a value older
than the one the performing load returns, so the performing load completes
with refetch, and the younger load is killed and runs again after it. The
search must include younger loads that are still between M and W: with a
write request in the younger load's M cycle and the older load's M in the
next cycle, the younger load is in W, marked and not yet performed. The
mark is on a line, not a word, so a write to another word of the line can
cause a refetch that was not needed.

Fences
------

A fence takes a store-queue entry at dispatch and passes once it has
committed and every older store of its thread has performed. A load younger
than a fence that has not passed parks in M with the fence reason. Stores
younger than a fence are not sent before it passes. Because an older load
commits before the fence does, and a store drains only after it commits,
every access before the fence has performed when an access after it reads or
writes. This orders every pair across the fence, loads and stores alike, in
real time.

The fence reason is a condition on the queue state, evaluated every cycle on
every parked entry, and is not an event. A load that parks in M in cycle c
because of a fence that passes at the end of c is ready in c+1.

Store order and merged writes
-----------------------------

The drain sends the committed stores of a thread in program order within
each 8-byte word. A store is sent while an older store of its thread is
unanswered or parked only when the two do not share a word, and a thread's
next write to a word goes out at the earliest in the cycle after the answer
to its previous write to that word. Stores to different words may therefore
perform out of program order, which RVWMO allows when no fence lies between
them.

The oldest ready store of a thread is merged with the contiguous committed
stores after it in the same word. The run stops at the first entry that is
not a committed store to that word, so it never crosses a fence. The merged
stores become visible together, each one overwritten at once by the next, so
no other thread can observe a state that program order forbids.

Careful mode
------------

A refetch could meet the same interleaving again when the thread runs the
micro-op a second time. When the LSU reports a refetch on a micro-op of
thread T, T enters careful mode and the LSU records the micro-op. While T is
careful, a load of T parks in M until every older store of T has its address
(written by the end of the previous cycle) and every older load of T has
completed, with its data or with an exception. This is also a condition
evaluated every cycle.

Careful mode has three states per thread, shown on ``careful_o`` as high in
both careful states.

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

A flush that kills neither the recorded micro-op nor the end marker leaves
the state as it is. The block cannot know at a flush whether a load or store
will follow it, so careful mode stays on until the next one the thread
dispatches has completed. A completion in a flush cycle for a micro-op that the
flush kills records nothing.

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
   Load then store (any address)    A store writes the cache only after it commits, and
                                    every older load has returned its value by then
   Load then store, same address    As above, and the load never forwards from a
                                    younger store
   Store then store, other address  Needs a fence, which orders the drain
   Address, data and control        A dependent micro-op waits for its operands. A
   dependencies                     store's address and data are written together in
                                    A, so a load forwards only data that are final,
                                    and a store performs only after its branches have
                                    resolved and it has committed
   Progress                         Every committed store is sent and answered, and
                                    every miss or busy answer is followed by a fill
   Stores visible to all at once    The cache performs a store for every thread in one
                                    cycle, and no thread forwards from another
   ===============================  ===================================================

Decisions
---------

The models needed the following rules, which the plan left open. Each is
stated here once. The outcome of every meeting of two events on one entry in
the same or adjacent cycles is given in the table after the list.

#. The load-queue search of a performing load covers younger loads that are
   reading as well as those that have performed.
#. A snoop marks the load in M in its cycle as well as the registered reading
   and performed loads.
#. A fill in the request cycle or in the answer cycle of a miss or busy
   answer wakes the waiter, for a load (its M or W cycle) and for a drain
   write in flight. A done answer for a store that a load waits for on a
   partial overlap, in the load's M or W cycle or later, wakes the load.
#. Careful mode keeps the oldest refetched micro-op, moves its end marker
   when a flush kills it before it performs, and ignores completions that
   the flush of the same cycle kills.
#. The drain merges a contiguous run of committed stores to one word and
   sends the next write to that word only after the previous answer.

.. table:: Events that meet on one entry (cycle c is the first event)

   ============================================  ===========================================
   Meeting                                       Outcome
   ============================================  ===========================================
   Store in M in c, load in M in c               The load sees the store's address (written
                                                 at the end of c-1) and forwards from it or
                                                 parks. The store's search does not see the
                                                 load
   Store in A in c, load in M in c               The load does not see the store and reads
                                                 the cache. The store's search in c+1 sees
                                                 the load (marked at the end of c) and the
                                                 store completes with refetch
   Load in M in c, store in M in c+1             The store's search sees the load and
                                                 flags it unless it took the store's bytes
   Older load in M in c+1, younger load in M     The older load's search sees the younger
   in c                                          load (in W, reading) and its changed mark
                                                 if the mark was set in c
   Snoop in the load's M cycle                   The load reads the old data and is marked
                                                 changed at the end of c
   Snoop in the load's W cycle                   The load is marked changed at the end of c
                                                 (it was marked reading at the end of M)
   Fill in the load's M or W cycle, answer miss  The load parks ready, with no further fill
   or busy
   Invalidation or eviction between M and W      As a snoop: the load keeps its data and is
                                                 marked changed
   Fence passes, older store writes its          The load parks in M with the reason and is
   address or older load performs in the         ready in c+1, because the reason is
   load's M cycle                                evaluated again every cycle
   Waited store answered done in the load's M    The load parks ready
   or W cycle (partial overlap)
   Write request and read of one line in c       The read returns the data from before the
                                                 write. Another thread's load in M is marked
                                                 changed. The writer's own load in M
                                                 forwards from the store, which is not yet
                                                 performed
   Write requested in c and answered done in     The read returns the new data. A load of
   c+1, read in c+1                              the writer's thread still forwards from the
                                                 store in c+1 and reads the cache from c+2
   Fill in the request or answer cycle of a      The write is sent again without a further
   drain write answered miss or busy             fill
   Flush in c and a completion in c for a        Nothing is recorded, careful mode included
   killed micro-op
   ============================================  ===========================================
