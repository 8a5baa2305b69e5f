Load-store unit architecture
============================

The load-store unit is built from six units under a top that contains only
wiring. Every thread has a load queue and a store queue of 16 entries each,
held in flops because both are searched by address every cycle. Loads run
through a three-cycle pipeline (A, M, W), stores through a pipeline of the same
shape, and committed stores leave through the drain, one cache write per cycle.
Port timing, the outcome of every request and the cache contract are given in
the interface chapter. This chapter describes how the block is built.

.. code-block:: text

   dispatch, commit, flush ---> ysmt_lsu_alloc ---> release_o
                                  |  alloc, commit, free
                                  v
   load_i ----> ysmt_lsu_load_pipe <----> ysmt_lsu_load_queue <--- fill, invalidate,
                 A | M | W          issue, mark,   (4 x 16)         write of the drain
                   |   |            finish, pick
                   |   +-- forward search, data --> ysmt_lsu_store_queue (4 x 16)
   store_i ---> ysmt_lsu_store_pipe -- entry write -->      ^    |
                 A | M | W  -- load search -->              |    v
                                                    ysmt_lsu_drain ---> dc_write_o

Units
-----

.. table:: Units

   ==========================  =============================================================
   Module                      Job
   ==========================  =============================================================
   ``ysmt_lsu_alloc``          Queue pointers per thread, dispatch into entries, commit
                               marking, flush kill and tail rewind, credit release
   ``ysmt_lsu_load_queue``     Load entries, snoop marks, park reasons and wakeups, the
                               store's search of younger loads, the load's search of younger
                               changed loads, pick of a parked load, slot request
   ``ysmt_lsu_store_queue``    Store entries, same-word and age matrices, forwarding search and
                               forwarded data, oldest unpassed fence and oldest store not yet
                               presented
   ``ysmt_lsu_load_pipe``      Address, checks, cache read, park decision, forward merge,
                               result format, status and completions
   ``ysmt_lsu_store_pipe``     Address, checks, entry write, search of younger loads,
                               completion, careful mode of every thread
   ``ysmt_lsu_drain``          Choice of the write, merging, cache answers, fences passing,
                               performed stores, write errors
   ``ysmt_lsu``                Wiring
   ==========================  =============================================================

Every module includes ``ysmt_assert.svh`` and checks its own handshakes and
invariants with the assertion macros. The checks of the core's preconditions
(dispatch into free entries, the span of sequence numbers, loads and stores for
live entries, supported instructions, a free cycle after a slot request, commit
of completed entries only, a fence committed after its dispatch) are placed in
the unit that sees the input. The top checks that a load or store commits only
after a completion without exception or refetch, because it alone sees the
completions and the commits. It finds the entry of a completion by its
sequence number.

Internal interfaces
-------------------

All internal types are packed structs of ``ysmt_lsu_pkg``.

.. table:: Signals between units

   ====================  ==========================  ==================  ==========================================
   Signal                Type                        From, to            Content
   ====================  ==========================  ==================  ==========================================
   ``lq_alloc``          ``lq_vec_t`` per thread     alloc, load queue   Entries written at dispatch, with
                                                                         ``lq_alloc_data`` (wrap bit, seq, sq_idx)
   ``sq_alloc``          ``sq_vec_t`` per thread     alloc, store queue  Entries written at dispatch, with
                                                                         ``sq_alloc_data`` (wrap bit, fence, seq,
                                                                         lq_idx)
   ``lq_free``           ``lq_vec_t`` per thread     alloc, load queue   Entries freed at commit or by a flush
   ``sq_commit``         ``sq_vec_t`` per thread     alloc, store queue  Entries committed this cycle
   ``sq_free``           ``sq_vec_t`` per thread     alloc, store queue  Entries killed or released
   ``lq_head``           ``lq_idx_t`` per thread     alloc, load queue   Oldest entry, for oldest-first picks
   ``sq_head``           ``sq_idx_t`` per thread     alloc, store queue  Oldest entry, for oldest-first picks
                                                     and drain
   ``load_issue``        ``load_issue_t``            load pipe, queue    Load entering A, with the static fields
                                                                         of a port load
   ``load_mark``         ``load_mark_t``             load pipe, queue    End of M: park reason and store waited
                                                                         for, or reading with the forward source
   ``load_finish``       ``load_finish_t``           load pipe, queue    End of W: performed, fault, miss, busy,
                                                                         retry (port) or requeue (entry)
   ``replay``            ``load_replay_t``           queue, load pipe    Picked ready parked load with its entry
   ``store_search``      ``store_search_t``          load pipe, queue    Forwarding search of the load in M
   ``store_match``       ``store_match_t``           store queue, pipe   Youngest older overlapping store, full or
                                                                         partial cover
   ``line_search``       ``line_search_t``           load pipe, queue    Line of the load in M for the changed
                                                                         check of younger loads
   ``load_search``       ``load_search_t``           store pipe, queue   Word and mask of the store in M
   ``store_write``       ``store_write_t``           store pipe, queue   Address, mask, data or fault at the end
                                                                         of A
   ``hold_fence``,       ``lq_vec_t`` per thread     load queue, pipe    Fence and careful conditions of every
   ``hold_careful``                                                      entry
   ``fence``,            ``sq_point_t`` per thread   store queue         Oldest unpassed fence and oldest store
   ``addrless``                                                          not presented, from the current state
   ``same_word``,        ``sq_vec_t`` per entry      store queue, drain  Pairs of stores in one word, and pairs
   ``older``                                                             in age order
   ``drain_send``        ``store_group_t``           drain, store queue  Entries of the write presented this
                                                                         cycle
   ``drain_answer``      ``store_group_t``           drain, store queue  Entries of the write answered this cycle
   ``fence_pass``        ``sq_vec_t`` per thread     drain, store queue  Fence that passes this cycle
   ``store_performed``   ``sq_vec_t`` per thread     drain, load queue   Stores and fences performed at the end of
                                                                         this cycle
   ``careful_o``         ``thread_mask_t``           store pipe, queue   Careful mode per thread
   ====================  ==========================  ==================  ==========================================

Load entries
------------

An entry is allocated at dispatch and freed when its load commits or a flush
kills it.

.. table:: ``load_entry_t``

   ================  ==========================================================
   Field             Meaning
   ================  ==========================================================
   ``valid``         Allocated
   ``wrap``          Wrap bit of the load's ``lq_idx``
   ``seq``           Sequence number
   ``sq_idx``        Stores and fences of the thread dispatched before it
   ``rob_idx``       Echoed in the late completion
   ``dst_class``     Destination class
   ``dst``           Destination register
   ``addr``          Byte address, written when the load first enters A
   ``size``          Log2 of the access size
   ``zero_extend``   Unsigned load
   ``fp``            FP load (``FLW`` is NaN-boxed)
   ``mask``          Byte lanes of the load in its word
   ``state``         ``LoadIdle``, ``LoadFlight``, ``LoadParked`` or ``LoadDone``
   ``reason``        Park reason (miss, busy, overlap, fence, careful)
   ``woken``         The event of a miss, busy or overlap reason has come
   ``reading``       From the end of M to the end of W of an execution that did
                     not park in M
   ``performed``     Returned data
   ``changed``       Another thread wrote the line, or it was invalidated, while
                     the load was reading or performed
   ``forwarded``     The data came from a store of the thread
   ``source``        ``sq_idx`` of that store
   ``wait_store``    Store entry of an overlap reason
   ================  ==========================================================

.. table:: Load entry states

   ==============  ============================================================
   State           Meaning
   ==============  ============================================================
   ``LoadIdle``    Dispatched, not yet presented, or given back after a
                   conflict answer to a port load
   ``LoadFlight``  In A, M or W
   ``LoadParked``  Waiting for its reason to clear
   ``LoadDone``    Completed with data or with an exception
   ==============  ============================================================

Two flags per entry record a fill of the load's line and a fill of any line
while the load is in flight, so that a miss or busy answer in W is woken by a
fill that came in M or W.

Store entries
-------------

An entry is allocated at dispatch, written by the store pipeline at the end of
A, committed from the commit port and freed once it and every older entry of
its thread are performed.

.. table:: ``store_entry_t``

   ===============  ===========================================================
   Field            Meaning
   ===============  ===========================================================
   ``valid``        Allocated
   ``wrap``         Wrap bit of its ``sq_idx``
   ``fence``        The entry is a fence
   ``seq``          Sequence number
   ``lq_idx``       Loads of the thread dispatched before it
   ``committed``    Committed
   ``addressed``    Presented on the store port
   ``faulted``      Misaligned or out of range: never searched, never sent
   ``word``         Address of the 8-byte word
   ``mask``         Bytes written
   ``data``         Data in lane position, zero outside the mask
   ``state``        Drain state
   ===============  ===========================================================

.. table:: Drain states

   ===================  ======================================================
   State                Meaning
   ===================  ======================================================
   ``StoreWait``        Not sent, or sent again after a conflict or a fill
   ``StoreSent``        Write presented, answer due in the next cycle
   ``StoreMiss``        Waiting for a fill of its line
   ``StoreBusy``        Waiting for any fill
   ``StorePerformed``   Done or error answer, or a fence that passed
   ===================  ======================================================

The store queue also keeps a 16 by 16 same-word matrix per thread. When a store
writes its address, it compares its word with the other presented stores of
the thread and sets its row and column. The drain reads the matrix instead of
comparing words, and the matrix is cleared for an entry when it is allocated or
freed.

Pipelines
---------

.. table:: Load pipeline

   =====  ========================================================  ==============================================
   Stage  Work                                                      Registered at the end
   =====  ========================================================  ==============================================
   A      Port load: 64-bit add of base and offset, alignment       M record, ``dc_read_o``, entry state
          and range compare. Free port: the picked parked load      ``LoadFlight`` and the port load's static
          takes the stage with its stored address                   fields
   M      Forwarding search of 16 stores, youngest-older pick by    Entry mark (park, or reading with the forward
          circular priority from ``sq_idx``; line compare with 16   source and the changed mark of this cycle),
          loads for changed marks; fence and careful conditions     W record with the search results
   W      16-to-1 forward mux, byte merge with the cache word,      Entry outcome (performed, fault, parked miss or
          shift, sign or zero extension, NaN box, status and        busy, idle, requeued)
          completion
   =====  ========================================================  ==============================================

.. table:: Store pipeline

   =====  ========================================================  ==============================================
   Stage  Work                                                      Registered at the end
   =====  ========================================================  ==============================================
   A      64-bit add, alignment and range compare, lane mask and    Entry address, mask, data or fault; same-word
          data shift                                                matrix row and column; M record
   M      Word and mask compare with the 16 loads of the thread     W record with the refetch flag
          younger than ``lq_idx`` that are reading or performed
   W      Completion with exception or refetch                      Careful mode
   =====  ========================================================  ==============================================

A flush is compared with the micro-op in every stage. A killed micro-op writes
nothing into its entry and completes nowhere, but a port load still presents
its status.

Drain
~~~~~

Each cycle the drain classifies the entries of every thread from the current
state. A store waits when it is committed, in ``StoreWait`` and not faulted. It
is blocked by an older unperformed store in the same word (same-word matrix) or
by an older unpassed fence. The oldest waiting, unblocked store of a thread is
chosen, and the committed stores to its word that follow it without a gap join
it. Any other entry (a fence, another word, an uncommitted store) ends the run.
For every byte lane the youngest store of the group that writes the lane gives
the byte. Threads with a store are served from a rotating pointer. The write is
presented in the same cycle, and the group is registered for the answer in the
next cycle. The oldest unperformed entry of a thread passes at the end of the
cycle when it is a committed fence.

Every "older" and "oldest" of the drain is read from a 16 by 16 age matrix per
thread in the store queue, written at dispatch: an entry is younger than every
allocated entry and than the entries dispatched before it in the same cycle.
The picks are then AND-OR terms of flops, and no pointer arithmetic lies on the
path to ``dc_write_o``.

Timing at 3.125 ns
------------------

.. table:: Paths of one cycle

   ===========  ================================================================  =====================================
   Path         Content                                                           Registered
   ===========  ================================================================  =====================================
   A            64-bit add, alignment and range compare, or the pick of a parked  M record, cache read request
                load and its entry
   Load M       Word compare with 16 stores, youngest-older pick by circular      Entry mark, W record
                priority from ``sq_idx``, line compare with 16 loads
   Load W       16-to-1 forward mux, byte merge with cache data, shift and sign   Outputs to the core; entry outcome
                extension
   Store M      Word and mask compare with 16 loads younger than ``lq_idx``       Refetch flag
   Snoop        Line compare of the write and the invalidation with 64 loads      Changed marks
   Drain        Oldest waiting store per thread, merge, lane priority, thread     Sent state, answer group
                pick
   ===========  ================================================================  =====================================

Two paths are longer than the plan's, because the interface chapter asks for
them. The pick of a parked load is combinational, so that a ready load takes
the first free cycle of the port, and the A stage of a re-executed load begins
with the pick and the read of its entry. The write is presented in the cycle
its store becomes ready, so the snoop compare of the 64 load entries follows
the drain's choice in the same cycle.

``make synth-lsu`` (Yosys and OpenSTA with the ASAP7 slow- and fast-corner
libraries, before placement, with the input and output budgets of
``syn/lsu/constraints.sdc``) meets 3.125 ns with setup, hold, recovery and
removal checked at both corners. The worst setup slack is 90 ps, from
the read data on ``dc_read_i`` to the completions. Register-to-register paths
keep 327 ps, inputs to registers 105 ps and the path to ``dc_write_o`` 396 ps.
The netlist has 175,775 cells and 19,976 flops. The block
has not been placed or routed, so these figures carry no wire delay.

Parked loads and the slot request
---------------------------------

A parked load is ready when its reason has cleared: a wakeup event for miss,
busy and overlap, and the fence or careful condition evaluated again every
cycle on the current queue state. A load that parked in M is not ready in its
W cycle. In every cycle with no port load, the oldest ready load of the first
thread at or after a rotating pointer enters A, and the pointer moves past that
thread.

One counter for the whole port counts the cycles that begin with a ready load
and find a port load, up to eight, and restarts when a cycle begins with no
ready load. ``slot_req_o`` is high when the count is eight and no request was
made in the seven cycles before.

Careful mode
------------

The store pipeline holds the careful state of each thread, because it sees all
three completion ports.

.. table:: Careful states

   ===================  ============================================================
   State                Meaning
   ===================  ============================================================
   ``CarefulOff``       No refetch outstanding
   ``CarefulArmed``     A refetch was reported; the oldest reported sequence number
                        is recorded
   ``CarefulFlushed``   A flush killed the recorded micro-op; waiting for the next
                        load or store of the thread to be dispatched
   ``CarefulTracking``  Waiting for that load or store to complete
   ===================  ============================================================

The ordering chapter calls ``CarefulOff`` Normal and ``CarefulArmed`` Armed,
and names ``CarefulFlushed`` and ``CarefulTracking`` together Ending.

A completion with refetch moves any state to ``CarefulArmed``. Any other
completion of the tracked micro-op, with an exception too, ends the mode, and a
flush that kills it goes back to ``CarefulFlushed``. A load or store dispatched
in the cycle of a flush that leaves it alive counts as dispatched after that
flush. While a thread is careful, its loads wait until every older store has
been presented and every older load has completed.
