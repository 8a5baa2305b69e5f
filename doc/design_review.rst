Design review
=============

The plan of the engine was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it (cases 1 to 12). A second
review of the plan followed, from the requirements and the plan alone (cases
13 to 18), and the RTL of the rename and commit clusters was then reviewed in
the same way (case 19). Every case below held, and the design carries the fix. The last column names the test or
run that covers the case, or says why no test covers it. The tests are
listed in the verification chapter and run by ``make test``.

The age guard of the rename choice and the ``VERSION`` and ``RENAME_AGE``
registers were added later and reviewed the same way, from the requirements and
the interface chapter alone, without the RTL (cases 20 to 27). Cases 20 to 23
were faults of the interface chapter, and the chapter and the guard now carry
their fixes. Cases 24 to 27 held.

The choice rule of the guard is checked for every limit from 1 to 255 by a
model of the choice with four threads, and with two, whose eligibility, ROB
minimum, micro-ops in flight and mode change freely at every choice. A
SymbiYosys proof by induction (``formal/age_guard_rule.sby``, run by ``make
formal``) holds the bounds for every limit at once, and an exhaustive search
from reset (``dv/unit/rename/age_guard_search.c``, run by
``dv/unit/rename/age_guard.sh`` in the unit test ``rename``) gives the largest
run for each limit. The assertion ``AgedOldestFirst`` of the dispatch unit
checks the RTL against the rule in every simulation.

.. table:: Age guard rule for each limit A

   =======  ===========  ===========  ===========  ===========  ====================
   Threads  Limits       Mode         Passes in a  Counted      Method
                                      row          cycles in a
                                                   row
   =======  ===========  ===========  ===========  ===========  ====================
   4        1 to 255     Either       At most      At most 3    Proof by induction
                                      A + 2
   4        1 to 24      Either       A + 2        3            Search
   4        1 and 2      Static       3            3            Search, the guard
                                                                changes choices
   4        3            Static       3            3            Search, the guard
                                                                changes no choice
   4        4 to 255     Static       3            None         Search, no thread
                                                                is aged
   2        1 to 255     Either       A            1            Search
   2        1 to 255     Static       1            At most 1    Search, the guard
                                                                changes no choice
   =======  ===========  ===========  ===========  ===========  ====================

The bounds of the interface chapter are A + 3 passes, three counted cycles and
three other threads in static mode (A + 1, one and one in the two-thread
build), so every limit meets them. The search of four threads in either mode
grows with the cube of the limit, so the script stops at 24. A longer run of
the same search gave A + 2 and 3 for every limit up to 43. In static mode the
search starts from reset and keeps static mode on, which leaves out the first
choices after a write of ``MODE`` (case 23). A copy of the search with the
earlier rule, in which the first aged thread at or after the pointer wins,
breaks the static bound and the counted bound at a limit of 2.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A mispredicted branch at the head completes while wrong-path entries
       behind it are complete. Commit retires them in the cycle the mispredict
       is taken, or while the thread waits for the walker, and frees registers
       that the restored map still uses. A kill races commit the same way.
     - High
     - A mispredicted branch ends its commit group. Every flush sets a commit
       limit for its thread, at the boundary (the head for a full flush), until
       recovery is complete.
     - ``head_mispredict_cp``, ``head_mispredict_nocp``,
       ``mt4_walker_shared`` (walker busy for another thread), unit test
       ``rob`` (commit limit, kills with completed entries)
   * - 2
     - A group of the thread in R1 and R2 when a mispredict is taken had
       written the map at the end of R1 and dispatched after the flush, so
       wrong-path micro-ops issued into freed registers and a checkpoint
       leaked per mispredict.
     - High
     - Map, allocation masks, checkpoint, reorder buffer and queues are all
       written at the end of R2, with an R2 to R1 map bypass. A flush squashes
       its thread's groups in R1 and R2 and frees their registers directly.
     - ``back_to_back_mispredict_cp``, ``back_to_back_mispredict_nocp`` (free
       register count back to its reset value after drain)
   * - 3
     - A checkpoint taken in R2 became active a cycle after the next group had
       OR-ed its allocations into the active masks, so those registers leaked
       on a mispredict until rename deadlocked.
     - High
     - Masks are updated at dispatch, after the new checkpoint is active. The
       allocations of the branch's own later slots go into the new mask.
     - ``back_to_back_mispredict_cp``, ``mispredict_long_run``
   * - 4
     - A wrong-path load, multiply or FP micro-op selected in the flush cycle
       kept its delayed wakeup. Its register was reallocated to another thread,
       and the stale wakeup marked that thread's register ready too early.
     - High
     - Delayed wakeups carry thread and sequence and are killed by flushes.
       Issue registers gate killed micro-ops.
     - Cluster test of the schedule unit test (a flush at every stage of each
       delayed wakeup keeps it off its bus), assertion ``NoKilledIssue``, and
       ``mt_flush_select_s11`` to ``s13``, in which flushes kill ready loads,
       multiplies and FP micro-ops before issue and another thread receives
       the freed registers within 16 cycles. The exact cycle of the case
       cannot be forced from the ports
   * - 5
     - A free-list bank's registered candidate was still the granted register
       in the next cycle, so two threads received the same register. Admission
       counted free registers that a bank could not give in one cycle.
     - High
     - Replaced by the candidate buffer of case 18, which is refilled from the
       registered vector only. Admission counts the buffer.
     - Unit test ``free_list``, assertion that no register is allocated while not
       free, ``last_free_registers``
   * - 6
     - A replay-throttled thread's load needed the LD wakeup bus at S+5 in the
       cycle another thread's load used it at S+3, so a wakeup was lost.
     - High
     - Throttled loads still use the S+3 bus with a poison bit. Select masks
       entries of a throttled thread that carry a live poison bit.
     - ``replay_throttle_apb_hit``, ``replay_throttle_apb_miss`` and
       ``replay_throttle_apb_conflict`` (thread 1 throttled over APB, its
       loads followed two cycles later by loads of thread 0, counted by the
       reference model). The exact cycles cannot be forced from the ports
   * - 7
     - A load flagged for refetch was reported as a trap on the retire port, so
       the retire stream disagreed with the ISA reference.
     - High
     - A refetch puts nothing on the retire port.
     - ``load_store``, whose four full flushes in seed 1 are all refetches
       (the LSU model flags one when an older store changes a load's value),
       compared with Spike
   * - 8
     - Commit took the thread with the longest completed prefix, so a thread
       with one committable entry waited while others streamed, and its wait
       revealed their occupancy in static mode.
     - High
     - A committable head passed over for three cycles wins. Static mode uses
       round-robin for commit and the walker.
     - Unit test ``rob`` (passed-over bound), ``serial_commit_wait_dynamic``
       and ``serial_commit_wait_static``, in which a thread of CSR accesses
       waits at most 7 cycles from completion to retire against three
       streaming threads (4 alone) in dynamic mode and 5 in static mode. The
       walker's order in static mode is not measured apart
   * - 9
     - With one divider, four threads with a ready divide waited up to three
       divide latencies, past the progress bound.
     - High
     - The MDU holds one divide per thread and reports divider-idle per thread.
     - ``div_behind_mul``, ``mt4_div_progress``, ``mt4_muldiv``
   * - 10
     - Admission computed unmet minimums and their sums in R1, about 3.7 ns,
       and port binding added a serial choice over four slots.
     - High
     - Allowances are registered a cycle ahead. ALU port order is precomputed.
     - The share tests run the registered allowances. Synthesis at 320 MHz is
       reported in the synthesis chapter
   * - 11
     - The miss throttle opened for about five cycles after each refill of a
       dependent-miss chain, and the missing thread grew to fill the memory
       queue.
     - Medium
     - The throttle is held for 16 cycles after a missed head load completes.
     - ``fairness_missing_dynamic`` and ``fairness_missing_static``. The share
       checker also requires ``miss_throttled`` six cycles after a missed load
       reaches the head, in every test. The reorder buffer unit test
       checks the 16-cycle hold
   * - 12
     - With one select cycle of shadow, a random mix with 20% misses replays
       about 7 to 12% of issues, near the 10% target.
     - Medium
     - With misses only and the reset values (threshold 24, decay 16), a
       thread's replayed issues exceed one in 16 of its issues by at most its
       replay level, which passes 24 by at most the dropped issues of two
       cycles. Applied conflicts are not limited.
     - ``replay_rate_four_threads`` (four random programs, 20% of loads
       missing, reset values of the throttle registers)
   * - 13
     - A full flush taken right after a store commits ("everything of T") made
       the LSU drop the store, which it learns of only from the retire port two
       cycles later.
     - High
     - Every flush carries a boundary, the head for a full flush. The LSU keeps
       every store older than the boundary.
     - ``store_flush_close``, which reaches a full flush three cycles after
       the commit of a store 40 times (cover point ``store_flush_next``). By
       the recovery timing of the interface chapter that is the earliest a
       full flush can follow a commit, one cycle after the store's retire
       slot, so no flush can fall before the retire slot
   * - 14
     - Divides and load refills shared the MDU and LD completion ports with
       fixed-latency results, which can keep the port busy every cycle, so a
       thread's divide could wait forever.
     - High
     - Divides and refills complete on their own ports (DIV and REFILL).
     - ``div_behind_mul``
   * - 15
     - The LSU could not refuse a store, so a finite store queue overflowed
       while the oldest retired store missed.
     - High
     - Store-queue credits. Admission gives each store its queue index in
       program order, and a flush rewinds the index.
     - ``store_stream_credits`` (the LSU model has 16 entries per thread and
       fails on overflow)
   * - 16
     - A thread that could admit nothing was still chosen for rename, because
       it had the fewest micro-ops in flight, and starved the others.
     - High
     - A thread is eligible only when its next micro-op fits its allowances. A
       thread whose group an allowance cut short waits until the rest fits,
       for at most three cycles.
     - ``mt_eligibility_fq`` measures the integer thread's rename rate while
       another thread waits for FQ room. The thread keeps 59.2% of its rate
       alone against the test's own 50% check
   * - 17
     - A fixed one-group reserve in the allowances made small shares unusable
       and hung a thread whose cap was four.
     - High
     - Allowances subtract the exact counts of the groups in R1 and R2.
     - ``last_free_registers`` for the global pools, ``share_small_caps_mt4``
       (a cap of four IQ0 entries reached) and
       ``static_peaks_isolation`` (every quarter reached but IQ1, where thread 0
       peaks at 4 of 6)
   * - 18
     - Free-list banks gave one register per cycle each, so a thread's rename
       rate revealed where other tenants' registers lay.
     - High
     - A candidate buffer of up to eight registers, refilled from the whole
       vector, gives four registers per cycle wherever they lie.
     - Unit test ``free_list`` (bandwidth independent of placement)
   * - 19
     - Review of the RTL: a mispredict or a correct resolution whose ALU/BR
       completion arrived in the cycle a head event of the same thread was
       decided was still taken, so a flush, redirect and checkpoint release of
       a killed branch appeared before the trap.
     - Medium
     - A head event decided in the completion cycle counts as a full flush
       already taken.
     - Unit test ``rob`` with the ``headrace`` traffic mix
   * - 20
     - Minimum guarantee of a third thread, dynamic mode, ``RENAME_AGE`` of 3.
       Thread 0 stays eligible below its minimums with one micro-op in
       flight. Aged thread 3 wins (counted), aged thread 1 wins (counted),
       thread 1 then wins with none in flight (not counted), and aged threads
       2 and 3 win again (counted), because the uncounted cycle let thread 3
       age a second time. Thread 0 is chosen only after four counted cycles,
       against the four-cycle guarantee if an uncounted cycle is skipped.
     - Medium
     - The interface chapter states that a cycle won by a thread with no more
       micro-ops in flight restarts the count, which is how the share block
       counts. The guard now chooses the aged thread with the largest age, so
       thread 3, chosen while thread 0 waits, stays younger than thread 0 and
       cannot win again. At most three counted cycles fall in one wait for
       every limit, with or without the restart (search and proof above).
     - The share block's minimum check in every top-level test, under the
       restarting count, and the search and proof of the rule. The sequence
       itself is not forced by a test
   * - 21
     - ``RENAME_AGE`` of 2, static mode. Ages are 0, 1, 1 and 2 for threads 0
       to 3 and the pointer is at thread 1. Aged thread 3 wins, then threads 1
       and 2, which were passed twice, win ahead of thread 0 although the
       pointer is at it, then thread 3 again. Thread 0 is passed four times,
       so the static guarantee of at most three other threads fails. Dynamic
       mode fails the same way. A limit of 1 keeps the bound of three.
     - Medium
     - Among aged threads the one with the largest age wins, and equal ages go
       to the pointer. Threads 1 and 2 are then younger than thread 0, which
       is chosen after three passes. A thread chosen while another waits
       cannot be chosen again before it, so the static bound holds for every
       limit, and ``RENAME_AGE`` accepts every value. The order of the aged
       threads is registered one cycle ahead, off the choice path.
     - The search and proof above, ``AgedOldestFirst`` in every simulation,
       and unit test ``regs`` (every value accepted). Unit test ``rename``
       runs the limits 1, 2 and 3 in both modes against a reference of the
       rule. Its static cases check eligibility one way only, because a
       choice that the guard reorders can fill a thread's quarter, and the
       test does not model the allowances
   * - 22
     - ``RENAME_AGE`` of 0. The interface chapter gives the bound of A + 3
       passes for every A, but a limit of 0 turns the guard off, so a thread
       with more micro-ops in flight waits for its own micro-ops to drain, for
       example for the 300 cycles of a missing load.
     - Low
     - The interface chapter states the bound for a limit other than 0.
     - The share block checks the bound only while the limit in force is
       not 0. The unit test ``rename`` checks it in every wait with a limit
       other than 0 at every choice
   * - 23
     - ``MODE`` written from dynamic to static. Ages are not reset by the
       write, so a thread aged at the last dynamic choice is chosen at the
       first static one ahead of the eligible thread at the pointer. The
       statement that the guard never changes a static choice with a limit
       of three or more fails in the first choices after the switch.
     - Low
     - The interface chapter excepts the first choices after a write of
       ``MODE`` that turns static mode on, because ages are kept across it.
     - ``age_guard_static_switch`` and ``age_guard_static_switch_shares``,
       which turn static mode on while a thread nears the age limit and back to dynamic mode 200 cycles later, under
       limits of 4 and 1, and must reach the cover point ``static_aged`` under
       the limit of 4. ``age_guard_static_switch`` does not reach it and is a
       known failure (see the verification chapter), and
       ``age_guard_static_switch_shares`` reaches it. The
       share block checks the age guard's bound across every switch, and the
       static bound of the minimum check three cycles higher until every
       thread aged before the switch can have been chosen
   * - 24
     - Flush of the aged thread and of the winner. A flushed aged thread is
       not eligible at the next choice, so its age restarts and so does its
       bound. A winner that loses its group to its own flush in R1 was still
       chosen, so the aged thread was passed over at that choice, and the
       bound in choices still holds.
     - None
     - Not needed
     - ``age_guard_mispredict_hog_a4``, where the winners flush on every
       branch
   * - 25
     - Park of the aged thread, and park and wake of another thread whose
       minimum is lent. A park makes the aged thread ineligible, so its age
       restarts. At a wake the lender may be refused until it drains. It is
       then not eligible, and its age restarts. Its ROB minimum is the share
       register's, not the lent room, so lending changes no age.
     - None
     - Not needed
     - ``share_lent_wake`` with the share block's age check
   * - 26
     - A write of ``RENAME_AGE`` in mid-traffic, and limits of 1 and 255. Ages
       are kept across the write, so a thread is passed over at most
       max(old, new) + 3 times around it. A limit of 1 ages a thread after one
       pass. With 255 the bound is 258 passes. Ages are held in 9 bits, so they
       never saturate and two aged threads always compare by their true age.
     - None
     - Not needed
     - Unit test ``rename`` with the limits 1 and 255, and
       ``age_guard_limit_writes``, which writes the limits 1, 3, 2, 255, 0, 4
       and 16 while a thread is passed over and must reach the cover point
       ``age_write_aged``. The share block checks max(old, new) + 3 around
       each write, and from the first choice under the new limit the larger
       of the new limit and the passes already made, plus three
   * - 27
     - The wait of up to three cycles after a cut group. The cut thread was
       chosen, so its age is already zero, and its wait delays no other
       thread's age. A cycle in which no thread is eligible restarts every age.
     - None
     - Not needed
     - The share block's age check in every top-level test

Load-store unit
---------------

The plan of the load-store unit was reviewed in the same way before design
work, from the requirements and the plan alone. One review worked through
ordinary operation and races, the other through limits, errors and the
budgets (cases L1 to L9). Every case held, and the plan and the interface
chapter of the load-store unit carry the fix. The last column names the test
or model run that covers the case. The tests are listed in
``dv/lsu/tests.list`` and run by ``make test``.

The review also checked and found to hold a load after a store to the same
word in every relative timing, forwarding from the youngest older store that
skips performed stores, message passing with and without fences, multi-copy
atomicity with no forwarding between threads, load-then-store and dependency
ordering, the wrap of indices and sequence numbers, and the timing of A, load
M, load W, store M and the snoop compare at 3.125 ns.

.. list-table:: Review findings of the load-store unit
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A load of a careful thread parked in M but stayed marked as issued.
       An older store to the same bytes then flagged it in its search and
       reported a refetch again, so the interleaving repeated after every
       refetch and the thread never finished.
     - High
     - A store flags only loads that are reading or have read a value. A
       load leaves the reading state when it parks, misses or conflicts.
     - ``l1_careful_load_before_store``, in which a load reaches M before
       an older aliasing store whose address comes late, and the thread
       completes. Pipeline model
   * - L2
     - A fence passed, an older store got its address or an older load
       performed in the M cycle of a load that then parked for that fence or
       for careful mode. No later event reached the load, and its thread hung.
     - High
     - The fence and careful reasons are conditions on the state of the
       queues, evaluated again for every parked load in every cycle.
     - Pipeline model with fence and careful parks.
       ``l2_fence_careful_clear_in_m`` (fences and careful threads with
       short delays, so the clearing event falls in a load's M)
   * - L3
     - A load that missed and executed again found a younger load of its
       thread marked changed, but the late completion had no refetch, so the
       two loads retired out of coherence order.
     - High
     - The late completion carries exception and refetch.
     - ``l3_corr_older_miss_write``, in which the older of two reads misses
       and another thread writes the line between them, and ``litmus_corr``.
       Ordering model (coherence of committed loads, misses included)
   * - L4
     - Another thread's store was answered done in the cycle an older load
       read the new data in M. The changed mark of the younger load, set on
       the answer and registered, came a cycle late, and the older load was
       not refetched.
     - High
     - Changed marks are set from the cycle of the write request. A read in
       that cycle returns the data from before the write, as the cache
       contract of the interface chapter states.
     - Pipeline model. ``l4_write_request_vs_read_m``, whose writers' requests
       fall in every cycle relative to the older load's M
   * - L5
     - Careful mode ended at the first flush after the refetch report,
       although a younger mispredict made that flush. The refetched store
       then ran again without protection, and the refetch could repeat
       without bound.
     - Medium
     - Careful mode ends only after a flush that kills the recorded micro-op,
       once the first load or store dispatched after that flush has
       performed.
     - ``l5_refetch_young_mispredict``, with a younger mispredict between
       the refetch report and the refetch flush, and
       ``target_refetch_progress``. Pipeline model (bounded refetch reports
       between two mispredicts)
   * - L6
     - A write answered with an error dropped the store without counting it
       as performed, so its entry, every younger store of the thread, its
       fences and a load parked on it waited for ever.
     - High
     - An error answer performs the store for release, wakes, fences and
       store order, and the thread's write error output pulses.
     - ``l6_write_error_parked_load`` (write errors under traffic, with
       loads parked on partial overlaps of the failing stores) and
       ``err_write_error``
   * - L7
     - Parked loads took the load pipeline by answering a new load with a
       conflict. Sixteen loads woken by one fill took sixteen slots in a
       row, and the conflicts counted as replays of the thread that presented
       the new loads, which could then be throttled.
     - Medium
     - A slot request, at most one in eight cycles for all threads together,
       makes the core leave a load cycle empty. No load is answered with a
       conflict for a parked load.
     - ``l7_isolation_parked_loads``: one thread with many parked loads
       against a thread that presents a load in every cycle, with no conflict
       answer and at most one empty cycle in eight
   * - L8
     - Eight byte stores into one word drained at one write every two
       cycles, because a store may not follow an unanswered store to the same
       word, so the thread's store queue filled.
     - Medium
     - The drain merges the oldest ready store with the stores of its thread
       that follow it in the same word, with no fence between them, into one
       write.
     - ``l8_drain_subword`` (byte stores into one word) and
       ``l8_drain_sequential`` (sequential 8-byte stores)
   * - L9
     - The plan's store index counts fences and the engine's does not, the
       engine's REFILL port takes no refetch, and the engine has no slot
       request.
     - Low
     - The interface chapter of the load-store unit states the changes a
       join with the engine needs.
     - None in the load-store unit. Stated in the interface chapter
       (Joining the engine)
