Replay models
=============

The load replay protocol and the wakeup and replay pipeline are model-checked
with rumur before the replay unit is written. There are two Murphi models in
``model/``. The message model, ``ysmt_lsu_protocol.m``, follows every load
between the engine and the LSU as port transfers. The pipeline model,
``ysmt_replay_pipeline.m``, follows select, wakeup, poison and replay cycle by
cycle with the tables the replay unit reads and writes. Both run at the
smallest size at which requests collide: two threads, one load port and three
poison bits.

You run both with ``make model``. The script generates C with rumur, compiles
it with ``gcc -O2 -mcx16`` into ``build/model/`` and runs each verifier with two
threads. It prints the states explored, the cover counts and ``PASS`` or
``FAIL`` per model, keeps each log in ``build/model/``, and exits non-zero when
a tool is missing, when rumur reports an error or a deadlock, or when a cover
point is never reached. The target is not part of CI.

Results
-------

.. table:: Results of ``make model``

   ========================  ==========  ============  ========
   Model                     States      Rules fired   Time
   ========================  ==========  ============  ========
   ``ysmt_lsu_protocol``     90,716      681,426       19 s
   ``ysmt_replay_pipeline``  388,965     2,501,379     146 s
   ========================  ==========  ============  ========

Both models pass. The times are those reported by the verifiers. The whole
target, with generation and compilation, took 3 min 9 s on a shared machine.

Message model
-------------

The message model holds two threads of up to two loads each, an MQ of three
entries, one LD port and the LSU. A load can take its address from an older
load of its thread, so a dependent load can reach the LD port in the cycle
in which its producer's status is applied. In every cycle the environment
chooses a flush of either thread or both (any boundary, or all), the status
(hit, miss or conflict) that the LSU presents in S+4, and a refill completion
for any outstanding miss. The LSU side keeps its own pipeline from S+1 to S+4
and its own miss entries, and it marks killed loads from the flush broadcast.

The engine side keeps each load as queued, in flight, missed, refilled or
done, the issue register, a record of every load it presented for S+2 to S+5,
the registered status and the refill wakeup. Select takes each thread's oldest
ready load, and a rotating pointer chooses between threads. The first load of
a thread flushed in F enters MQ at the end of F+3, which is the earliest a
killed sequence number can come back after a mispredict restore. A load is named by
its thread and its position among the thread's loads in flight, which keeps
sequence order without the wrap.

Every transfer is checked against the state of its receiver, so an unexpected
message is an error: a status must match the load the engine presented in S+1,
a status may be applied only to a load in flight, a refill only to a missed
load, a wakeup only to a load in the right state, and the LSU must never hold a
load twice or receive a load whose address is not final.

The message model leaves out every other micro-op class, stores and store
ordering, both throttles, walk-backs longer than a restore, exceptions and
refetch on the LD completion, and MQ entries beyond three.

Pipeline model
--------------

The pipeline model holds two threads and three micro-ops in flight in any mix
of loads, ALU micro-ops (bus in S, up to two sources) and multiplies (bus in
S+2, one source). A micro-op holds a slot from dispatch until it completes or
is killed, and its destination register is named by its slot, so a register
is freed and reused together with its slot. The tables are:

* Queue entries, with thread, class, state and two sources, each with its
  producer tag, ready bit and three poison bits
* The age matrix of each thread
* The busy table, with a ready bit and three poison bits per register
* The LD issue register and the load records of S+2 to S+5, the MDU issue
  register and the multiply wakeup of S+2, and the refill wakeup of c+1, each
  with its own poison bits
* The cycle counter that names the poison bit, the thread priority of select
  and the replay throttle

In every cycle the environment chooses a flush of either thread or both, the
status of the load in S+5, and a refill completion for a missed load, which
can come in the cycle its miss is applied. Between two cycles it can dispatch
micro-ops of either thread into free slots and turn the replay throttle of
thread 1 on or off. Select takes, per port, each thread's oldest entry that is
ready and not masked, and the thread priority alternates every cycle.

The pipeline model leaves out the FP port, whose S+1 bus in S+5 is covered by
the ALU bus of a micro-op selected in S+5 and by the MDU issue register in S+5,
and it leaves out divides, stores, the issue registers of the ALU ports (the
queue entry stands for them), more than one port per class, queue capacity
(three slots in all), dispatch width, shares and rename stalls (dispatch is
unrestricted, so it can only be faster than in the engine), the free list (a
register is freed with its micro-op, earlier than in the engine), the replay
counters (the throttle is a free input, and thread 0 is never throttled), and
the LSU, whose statuses and refills are free inputs.

Checks
------

.. table:: Checks of the two models

   ===============================  ==========  ====================================================
   Property                         Model       Check
   ===============================  ==========  ====================================================
   No micro-op is issued twice      Both        Select asserts that no issue register, delayed
   without a cancel in between                  wakeup or LSU stage still holds the micro-op, and
                                                a register is never woken twice without a cancel
   No micro-op is lost              Both        A dependent must be ready when its producer
                                                completes, a completing micro-op must have read only
                                                completed values, and the progress checks below
   Only a load's cone is reissued   Pipeline    Every source cancelled and every held entry sent
                                                back must depend on the load through its producers
   No stale or killed wakeup        Both        A wakeup must come from a live micro-op in the state
                                                that drives it, and every delayed wakeup must name
                                                a live micro-op of its class
   A poison bit is never reused     Pipeline    The bit taken in S+3 has no carrier left, and every
   while live                                   bit in a source or the busy table belongs to a load
                                                in S+4 or S+5 of that micro-op's cone
   Messages are expected            Message     See the message model
   No deadlock                      Message     Liveness property: from every state, a state is
                                                reachable in which no flush is allowed any more and
                                                both threads are empty. A state whose only successor
                                                is itself is reported as a deadlock
   No deadlock                      Pipeline    Bounded progress counter: after draining starts (no
                                                flush, no dispatch, every status a hit, every miss
                                                refilled at once), a micro-op completes at least
                                                every six cycles. The largest gap found is five
   ===============================  ==========  ====================================================

Each model also has cover points for the collisions it was written for (a hit
in S+5 against a select carrying its bit, a conflict, a refill in the cycle of
the miss, a flush of both threads, a flush of a held entry, a dependent load
dropped on the port, the status of a killed load), and the run fails when one
is never reached.

Decisions for the specification
-------------------------------

The models needed the following rules, which the interface specification
must state. With them, both models pass.

#. **Poison bit.** The replay unit counts cycles modulo 3, starting from 0 in
   the first cycle after reset. A load whose speculative wakeup is driven in
   cycle W takes bit ``W mod 3``, whether or not other loads woke in the cycles
   before. The bit is live from W until the load's status is applied in W+2,
   and is taken again in W+3 at the earliest.
#. **Hit.** A hit applied in S+5 clears bit k in every source, busy-table entry,
   issue register and delayed wakeup. The clear also applies to the values
   written at the end of S+5: the buses driven in S+5 (an ALU micro-op
   selected in S+5, an FP micro-op on its port in S+5), the issue registers
   written by the select of S+5, and the sources read at dispatch in S+5.
#. **Miss and conflict.** For a miss or conflict applied in S+5, the issue stage
   lowers the valid of every port whose micro-op carries bit k (its FP bus is
   not driven either), select masks every entry whose poison has bit k, and
   every source and busy-table entry with bit k becomes busy with its poison
   cleared, again including the values written at the end of S+5.
#. **Dispatch bypass.** The busy-table read at dispatch includes the wakeups,
   clears and cancels of the same cycle. A micro-op dispatched at the end of
   S+4 can therefore be ready with bit k, and the mask of rule 3 keeps it from
   being selected in S+5.
#. **Issued entries.** An issued entry other than a load is freed at the end of
   S+1 unless its micro-op carries the bit cancelled in S+1, in which case it
   returns to waiting. With one load port no entry needs to be held longer,
   because a micro-op selected in S carries at most the bits applied in S and
   S+1, and the one applied in S is cleared or masked in S. A micro-op with a
   live bit is only selected in S+4 of its load. The pipeline model checks
   both facts as invariants.
#. **Load entries.** A load keeps its MQ entry from its select until its status
   is applied in S+5, whatever its poison. A hit frees the entry, a miss frees
   it (the load then waits for its REFILL completion outside MQ), and a
   conflict returns it to ready, so it can be selected again from S+6.
#. **Poison after S+1.** The only pipeline registers that carry poison are the
   issue registers, and only the bit applied in S+1. The multiply wakeup of
   S+2, the load wakeup of S+3 (apart from the load's own new bit) and the
   DIV and REFILL wakeups of c+1 carry no poison bits.
#. **Status of a killed load.** The LSU presents the status in S+4 for every load
   it received in S+1, also when a flush in S+2 to S+4 killed it. The engine
   ignores the status of a load killed by a flush broadcast in S+1 to S+5, the
   flush of S+5 included: no clear, no cancel, no replayed issue and no miss
   throttle. Its bit needs no clear, because every micro-op carrying it is
   younger in the same thread and killed by the same flush. A mismatch
   between a status and the load the engine presented in S+1, or a missing
   status, is an LSU protocol error.
#. **Flush on the port.** A micro-op killed by a flush broadcast in its S+1 is
   not presented (the port valid is low), so the LSU never receives a load
   killed in S+1 and presents no status for it. The engine and the LSU must
   agree on this, because the engine expects a status for exactly the loads it
   presented.
#. **Flush of held state.** A flush in F invalidates at the end of F the killed
   entries of its thread (issued ones included), the issue registers holding
   killed micro-ops (the select of F writes none), their delayed wakeups, the
   replay unit's records of killed loads and the refill wakeups of killed
   loads. A bus driven in F itself by a micro-op that F kills may be gated or
   not. It reaches only micro-ops and registers of the same thread that F
   kills, and a register is marked busy with no poison bits when it is
   allocated again.
#. **Refill.** The REFILL completion of a load comes no earlier than S+5, the
   cycle in which the engine applies its ``LoadMiss``, and once. The LSU never
   presents it for a killed load, including in the broadcast cycle, and the
   engine ignores one that a flush of the same cycle kills.
#. **Throttled thread.** Select masks every entry of a replay-throttled thread
   whose poison is not zero, so its dependents of a load that hits are
   selected from S+6. A miss of its load returns the dependents' sources to
   busy, drops nothing and counts no replayed issue, and the load leaves MQ
   and waits for its refill. A conflict of its load returns the load to ready
   and counts one replayed issue. A micro-op issued before the throttle was
   set is treated as in any thread.

Where the rules are built
-------------------------

.. table:: Units that carry each rule

   =====  ==========================================================================
   Rule   Built in
   =====  ==========================================================================
   1      ``ysmt_replay`` counts cycles with a rotating one-hot register, and
          ``ysmt_wakeup`` puts the bit of the cycle on the LD bus
   2, 3   ``ysmt_issue_queue`` and ``ysmt_busy_table`` clear or cancel the applied
          bit after the buses of the cycle are taken, ``ysmt_issue_stage`` lowers
          the port valid, ``ysmt_wakeup`` drops the FP bus and the first stage of
          the MUL and LD delay lines, and ``ysmt_replay`` drives the poison mask
   4      ``ysmt_busy_table`` reads through the buses and the applied status
   5, 6   ``ysmt_issue_queue`` returns cancelled issued entries to waiting and
          holds a load until its status, matched by thread and sequence number
   7      ``ysmt_wakeup`` resolves the applied bit in S+1 and clears the rest
   8, 9   ``ysmt_replay`` drops the records of killed loads in S+2 to S+4 and the
          applied status in S+5, and records only loads whose port valid is high
   10     Every queue, issue register and delay line drops killed micro-ops at
          the end of the flush cycle
   11     The REFILL wakeup of c+1 reaches a register that the miss made busy in
          S+5, so a refill in S+5 is taken
   12     ``ysmt_replay`` sets every mask bit of a throttled thread
   =====  ==========================================================================

Directed tests
--------------

Each counterexample below was found while the model lacked the rule named in
brackets. Each is approximated by a directed test of the top-level testbench, which
forces the status of loads to given addresses with ``+miss_address`` and
``+conflict_address`` and cannot place micro-ops in exact cycles. Cycle 1 is the cycle in
which the first load is selected (its S), and bit b is the bit of its wakeup
in cycle 4.

#. **Dependent load on the port when its producer misses** (rule 3). Thread 0
   loads A and then B, which takes its address from A. A is selected in 1 and
   wakes B in 4. B is selected in 5, when the LSU presents ``LoadMiss`` for A.
   In 6 the miss is applied and B would be on the LD port. Expected: the LD
   port valid is low in 6, no status for B comes in 9, and B is presented
   again two cycles after A's REFILL completion, with its final address. Seen
   without the rule: the LSU received B with an address that was not final,
   and the engine had B both waiting and in flight.
   The test ``replay_dependent_load_miss`` forces the pointer load of a
   load-to-load chain to miss.
#. **Dependent dispatched in S+4** (rules 3 and 4). Thread 0 load A is selected
   in 1 and wakes in 4, and the LSU presents ``LoadMiss`` for A in 5. A load or
   ALU micro-op B reading A's destination is dispatched at the end of 5 and is
   ready with bit b. Expected: B is not selected in 6 and is selected two
   cycles after A's REFILL completion. Seen without the rule: B was selected
   in 6 and presented in 7 with a source that was no longer valid.
   The test ``replay_dispatch_s4`` makes a load miss and delays its ALU and
   load dependents at rename behind six independent micro-ops.
#. **Hit in S+5 against a wakeup of S+5** (rule 2). Thread 1 load L is selected
   in 1 and wakes in 4 with bit b. Thread 1 ALU micro-op A reading L is
   dispatched at the end of 5. In 6 L's hit is applied and A is selected and
   drives its bus. Thread 0 load N, selected in 4, wakes in 7 with bit b, and
   thread 1 micro-op C reading A is selected in 7. N's ``LoadMiss`` is applied
   in 9. Expected: C is presented once and thread 1's replayed count does not
   change. Seen without the rule: A's register kept bit b after 6, so C was
   sent back by N's miss although it does not depend on N.
   The test ``replay_hit_s5_bus`` runs a load, its ALU dependent and that
   dependent's consumer on both threads, with every thread 0 load missing.
#. **Multiply issue register at the hit** (rules 2 and 7). Thread 1 load L is
   selected in 1 and wakes in 4 with bit b, and multiply M reading L is
   selected in 5. In 6 L's hit is applied while M is on the MDU port. Thread 0
   load N is selected in 4 and wakes in 7 with bit b, and thread 1 micro-op D
   reading M is selected in 8. N's ``LoadMiss`` is applied in 9. Expected: M's
   wakeup in 7 carries no poison, and D is presented once. Seen without the
   rule: M's wakeup carried bit b into 7, where it already named N, so D was
   sent back by N's miss.
   The test ``replay_mul_hit`` does the same with a multiply of the loaded
   value in place of the ALU dependent.
#. **Flush in the select cycle of a multiply or a load** (rule 10). Thread 0
   multiply M (or load L) is selected in 1, and thread 0 is flushed with M (or
   L) killed in 1. Repeat with the flush in 2, and for the load in 3. Thread 1
   allocates the freed destination register P and dispatches a producer X of
   P and a consumer Y of P. Expected: nothing wakes P in 3 (multiply) or 4
   (load), and Y is selected only after X's wakeup. Seen without the rule:
   the killed micro-op's delayed wakeup named a register that was free and
   then allocated to thread 1.
   The test ``replay_flush_select`` mispredicts a thread 0 branch so that a
   multiply and a missing load are killed while thread 1 reuses registers in a
   chain of producers and consumers.
#. **Dependent held across a miss** (rule 5). Thread 1 load L is selected in 1
   and wakes in 4. ALU micro-op A reading L is selected in 5 with bit b. In 6
   L's ``LoadMiss`` is applied while A is on its port. Expected: A's port
   valid is low in 6, A's entry is not freed and returns to waiting, A is
   selected again two cycles after L's REFILL completion and completes once.
   Seen without the rule: A's entry was freed in 6 and A completed on a value
   that L never delivered.
   The test ``replay_held_dependent`` makes a thread 1 load miss with an ALU
   dependent directly behind it.
#. **Status of a killed load** (rule 8). Thread 1 load L is selected in 1 and
   received by the LSU in 2. Thread 1 is flushed with L killed in 5. The LSU
   presents ``LoadMiss`` for L in 5. Expected: the status is ignored in 6,
   with no change to any entry, counter or throttle. Repeat with a mispredict
   restore of an older branch of thread 1 in 3. Rename of thread 1 resumes in
   5, and the first micro-op after the flush, a load L2 with L's sequence
   number, dispatches into MQ at the end of 6, the cycle in which L's status
   is applied. L2 must not be marked missed. Seen
   without the rule: the status was applied to a load that was no longer in
   flight.
   The test ``replay_killed_status`` mispredicts a thread 1 branch onto a load
   that misses, and the load after the restore takes its sequence number.
#. **Loads killed after reception** (rule 8). Thread 1 loads A and B are
   selected in 1 and 2, and thread 1 is flushed entirely in 4. Expected: the
   LSU presents statuses for A in 5 and for B in 6, and the engine ignores
   both. Seen without the rule: an LSU that dropped the statuses of killed
   loads left the engine's record of S+5 without its status.
   The test ``replay_killed_after_reception`` puts two missing thread 1 loads
   behind a branch that waits for a divide, so they are received and then
   killed.

The following tests cover rules that no counterexample needed, at their
boundaries.

#. **Refill in S+5** (rule 11). The LSU presents ``LoadMiss`` for load L in 5
   and the REFILL completion in 6. Expected: L's dependents are woken in 7 and
   selected from 8.
   The test ``replay_refill_s5`` runs with ``+miss_latency=0`` and a load
   that always misses.
#. **Throttled and unthrottled loads two cycles apart** (rule 12). Thread 1 is
   throttled. Its load L is selected in 1 and thread 0's load N in 3, each with
   a dependent. Repeat with L hitting, missing and conflicting. Expected: L's
   dependent is not selected in 5 and 6 and is selected from 7 on a hit, only
   after the refill on a miss, and with no replayed issue of thread 1 except
   L's own reselection on a conflict. N's dependent can be selected from 7.
   The tests ``replay_throttle_hit``, ``replay_throttle_miss`` and
   ``replay_throttle_conflict`` run a load with a dependent on both threads,
   with the thread 1 load hitting, missing or conflicting once, and cannot
   set the throttle, which the replay unit will drive.
#. **Both threads flushed in one cycle** (rule 10). Both threads have a load
   between S+1 and S+5, a held dependent and a missed load waiting for its
   refill, and both are flushed in the same cycle. Expected: nothing of either
   thread issues, wakes or completes after the flush, and the statuses of the
   killed loads are ignored.
   The test ``replay_double_flush`` runs one program on both threads with
   every branch mispredicted and a load missing on each thread.
