Synthesis and timing
====================

``make synth`` synthesizes five units on their own and then the whole engine,
and times every netlist at 320 MHz (3.125 ns). Every run reads the design with
``read_slang -D SYNTHESIS``, maps it with Yosys and ABC (delay target 3125 ps)
onto the ASAP7 RVT slow-corner libraries, and times it with OpenSTA against
``syn/constraints.sdc``. The runs do not belong in CI. The results are placed
in ``build/syn``, one folder per unit and ``build/syn/engine`` for the engine.

Every input except the clock arrives 625 ps after the clock edge, and every
output must be valid 625 ps before the next edge. The reset is not timed,
because it is unbuffered before placement. ``make synth`` fails when a run was
not made (missing tool, library, report section, or a run over its time limit)
or has negative slack.

Engine run
----------

``make synth-engine`` runs ``syn/synth_engine.sh``, which synthesizes
``ysmt_engine`` with the hierarchy kept (``read_slang --keep-hierarchy``). Every
unit instance stays a module of its own in the netlist, so the statistics and
the path report name the units by instance. Because the units are mapped one at
a time, no logic is merged across a unit boundary, which matches a layout that
is built unit by unit.

The script defines ``YSMT_RAM_MACROS``, and ``ysmt_ram_1r1w`` then places every
array over 4,096 bits in ASAP7 register-file macros. The choice is made only
here. Simulation, lint and the unit runs keep the behavioural array, so no
simulation model of the macros is needed. The macro is picked by depth and
repeated across the width.

.. table:: RAMs mapped to register-file macros

   ======================================  ============  ======================  ======
   RAM                                     Array         Macro                   Count
   ======================================  ============  ======================  ======
   Checkpoint snapshots                    24 x 504      ``fakeregfile_32x46``   11
   Trace RAM of each reorder-buffer bank   64 x 160      ``fakeregfile_64x64``   3 x 4
   ======================================  ============  ======================  ======

The macro is written and read on the rising edge and gives its data 218 ps
after the clock. It is assumed to keep its output while ``ren_in`` is low, as
the behavioural array does. The macro library does not say what a read of the
address being written returns, while the behavioural array returns the old
data. The macro libraries have one corner, which is used with the slow standard
cells.

The run has a limit of three hours (``SYNTH_ENGINE_LIMIT`` in seconds). When it
is exceeded, or when Yosys or OpenSTA fail, the target writes "not run" and the
reason to ``build/syn/engine/report.txt`` and exits non-zero. The report gives
the totals, the worst paths and the cells of every unit.

.. table:: Results of ``make synth-engine``

   ==================================  ==================
   Figure                              Result
   ==================================  ==================
   Cells, standard cells and macros    621,783
   Register-file macros                23
   Flops                               53,447
   Area, macros included               80,243 um^2
   Worst slack, register to register   -2035 ps
   Worst slack, input to register      -1073 ps
   Worst slack, register to output     1257 ps
   Worst slack, input to output        845 ps
   Total negative slack                -763,324 ps
   Synthesis run time                  6,347 s
   Synthesis peak memory               2,139 MiB
   Timing run time                     1,333 s
   Timing peak memory                  2,731 MiB
   ==================================  ==================

The run took 6,347 s of synthesis on a machine shared with other jobs (load
about 20 on eight cores), so Yosys had well under one core. It was made before
selective replay, the per-thread shares and the allocation-mask change were
merged, so you should run ``make synth-engine`` again to get the figures of the
current design.

.. table:: Ten worst register-to-register paths, ``make synth-engine``

   ====  ===========  ====================  ==============================  ==========================================
   No.   Slack (ps)   From                  To                              Units crossed, in order
   ====  ===========  ====================  ==============================  ==========================================
   1     -2035        ``u_rob/head_q``      ``u_rob/free_rows_q``           rob, rob_commit, recovery, rob
   2     -1317        ``u_rob/head_q``      ``u_rob/owner_valid_q``         rob, rob_commit, recovery, rob
   3     -1005        ``u_rob/head_q``      ``u_recovery/walk_q``           rob, rob_commit, recovery, rob, recovery
   4     -860         ``u_rob/head_q``      ``u_rob/tail_q``                rob, rob_commit, recovery, rob
   5     -844         ``u_rob/head_q``      ``u_rob/sq_next_q``             rob, rob_commit, recovery, rob
   6     -532         ``u_rob/head_q``      ``u_recovery/walk_ptr_q``       rob, rob_commit, recovery
   7     -500         ``u_rob/head_q``      ``u_recovery/log_seq_q``        rob, rob_commit, recovery
   8     -500         ``u_rob/head_q``      ``u_recovery/log_target_q``     rob, rob_commit, recovery
   9     -381         ``u_rob/head_q``      ``u_recovery/limit_valid_q``    rob, rob_commit, recovery
   10    -309         ``u_rob/head_q``      ``u_recovery/walk_pending_q``   rob, rob_commit, recovery
   ====  ===========  ====================  ==============================  ==========================================

Every path is listed once per pair of start and end registers, and every unit
named here is inside ``u_commit_recovery``. 1,487 of the 5,000 worst register
endpoints miss the clock. All ten paths start at the head pointers of the
reorder buffer and pass the commit choice. Among those 5,000 endpoints the only
other pairs of start and end unit are the reorder buffer to commit (112 ps of
slack) and the checkpoints to the two free lists (886 ps), so no path from the
wakeup buses, the load status, commit into rename or the allowances into
admission is among them.

The worst register-to-register path runs through four units of the commit
cluster in one cycle.

.. table:: Worst engine path, ``make synth-engine``

   ======================================  ============  ==========================================
   Unit                                    Leaves at     Work
   ======================================  ============  ==========================================
   ``u_rob``                               1109 ps       Head rows from the ring, completion
                                                         status of the head window
                                                         (``win_complete_o``)
   ``u_rob_commit``                        2241 ps       Commit choice and commit event
                                                         (``event_o``)
   ``u_recovery``                          3605 ps       Truncation of the thread (``trunc_seq_o``)
   ``u_rob``                               5126 ps       Row release of the truncation over 64
                                                         rows and the free-row count
                                                         (``free_rows_q``)
   ======================================  ============  ==========================================

The 40 worst endpoints are the free-row count and the row owner bits of the
reorder buffer, which the truncation clears. The commit cluster has since been
changed to take the commit choice off this path, as listed in the timing table
of the architecture chapter, and the commit cluster run below gives its
figures.

The report lists the cells, area and flops of every unit instance. The run
that gave the table below was started before the allocation-mask change, so
its free lists are the earlier form (the integer one has 71,010 cells in the
later form, in its unit run).

.. table:: Cells per unit, ``make synth-engine``

   ===========================================  ========  ===========  =======  ======
   Unit instance                                Cells     Area (um^2)  Flops    Macros
   ===========================================  ========  ===========  =======  ======
   ``u_commit_recovery.u_rob``                  163,749   22,119       14,314   12
   ``u_rename_dispatch.u_int_free_list``        76,632    9,769        7,275    0
   ``u_rename_dispatch.u_fp_free_list``         59,115    7,489        5,483    0
   ``u_schedule.u_iq0``                         58,653    7,732        6,112    0
   ``u_schedule.u_mq``                          43,797    5,883        4,462    0
   ``u_rename_dispatch.u_map_table``            43,681    4,896        2,016    0
   ``u_rename_dispatch.u_int_busy_table``       34,037    3,575        1,024    0
   ``u_schedule.u_iq1``                         30,050    4,060        3,044    0
   ``u_schedule.u_fq``                          28,096    3,792        3,009    0
   ``u_rename_dispatch.u_fp_busy_table``        26,079    2,722        768      0
   ``u_rename_dispatch.u_rename``               24,602    2,648        889      0
   ``u_commit_recovery.u_recovery``             11,205    1,638        2,055    0
   ``u_rename_dispatch.u_dispatch``             4,704     555          128      0
   ``u_commit_recovery.u_retire``               4,858     637          562      0
   ``u_regs``                                   3,612     556          817      0
   ``u_schedule.u_issue_stage``                 2,960     471          758      0
   ``u_rename_dispatch.u_checkpoint``           2,818     1,280        291      11
   ``u_commit_recovery.u_rob_commit``           1,772     243          246      0
   ``u_schedule.u_wakeup``                      1,356     177          194      0
   Whole engine                                 621,783   80,243       53,447   23
   ===========================================  ========  ===========  =======  ======

The queue rows include their select units. The areas include the macros.

The reorder buffer is the largest unit. It keeps about 46 bits for each of its
256 entries in flops. The completion status is written by nine completion ports
and stays in flops. The recovery fields (destinations, checkpoint, store-queue
index and kind, 37 bits) are written only at dispatch, one entry per bank, and
read by commit and the walk-back. They could move to two 1R1W RAMs per bank,
but the registered read would add a cycle to commit and to the walk-back.

Commit cluster run
------------------

You can time the commit cluster alone with the engine flow:

.. code-block:: sh

   SYNTH_TOP=ysmt_commit_recovery make synth-engine

The report is placed in ``build/syn/engine_ysmt_commit_recovery/report.txt``,
and the inputs of the cluster arrive 625 ps after the clock edge, as in every
run. The table gives the cluster before the timing changes of the architecture
chapter and after each of them. Each row is a run of the command above on the
design with the changes of that row and the rows above it.

.. table:: Results of ``SYNTH_TOP=ysmt_commit_recovery make synth-engine``

   ==============================  ===========  ===========  ==========================================
   Design                          Register to  Input to     Worst path
                                   register     register
   ==============================  ===========  ===========  ==========================================
   Before the changes              -2168 ps     -1538 ps     ``u_rob/head_q`` to ``u_rob/free_rows_q``
                                                             through rob, rob_commit, recovery, rob,
                                                             5258 ps
   Commit event off the recovery   -589 ps      -1176 ps     ``cpl_i`` to ``u_rob/free_rows_q``,
   paths, log trim without the                               4267 ps
   pop
   Row release of the truncation   120 ps       69 ps        ``cpl_i`` to ``u_recovery/walk_q``,
   from registers                                            3022 ps
   Registered head rows            435 ps       -34 ps       ``cpl_i`` to ``u_recovery/walk_q``,
                                                             3125 ps
   Walker thread picked from       404 ps       747 ps       ``u_rob/head_q`` to
   registers                                                 ``u_rob_commit/commit_release_o`` through
                                                             rob, rob_commit, rob, rob_commit, 2687 ps
   ==============================  ===========  ===========  ==========================================

The worst paths of the second to fourth rows start at an input, and the others
are register to register. With the commit event taken off the recovery
paths, the worst register-to-register path of the second row
(``u_rob/head_q`` to ``u_rob/free_rows_q``, 3680 ps) no longer passes the commit
choice, and the registered row release removes it. The path from the ALU/BR
completion to the walker is not changed by the registered head rows, so the
difference between the third and fourth rows on it is the spread of the
mapping from run to run. The last row meets 3.125 ns with 404 ps to spare. Its
worst path is the commit read of the chosen thread into the commit record, and
the worst input path (747 ps of slack) runs from ``dispatch_i`` to the free-row
count.

Unit runs
---------

The issue queue is synthesized as IQ0 (24 entries, ALU0 and ALU/BR) inside the
harness ``ysmt_syn_iq0_loop``, which feeds the ALU0 and ALU/BR wakeup buses back
from the queue's own grants. The wakeup and select loop of the schedule chapter
then ends on the queue's ready flops. The free list is the integer one. You can
run one unit with ``bash syn/synth_unit.sh ysmt_dispatch``, and the table below
is written to ``build/syn/summary.rst``.

.. table:: Results of ``make synth``, unit runs

   ====================  =======  ================  ==================================================
   Unit                  Cells    Worst slack (ps)  Critical path
   ====================  =======  ================  ==================================================
   ``ysmt_issue_queue``  59,782   676               ``poison_mask_i`` to ``select_o``, 1824 ps
   ``ysmt_dispatch``     4,765    821               ``fe_group_i`` to ``r1_int_alloc_o``, 1679 ps
   ``ysmt_free_list``    71,010   860               ``release_i`` to ``thread_regs_q``, 2231 ps
   ``ysmt_rob_commit``   1,831    4                 ``head_i`` to ``log_pop_o``, 2496 ps
   ``ysmt_recovery``     11,665   1042              ``cpl_branch_i`` to ``trunc_seq_o``, 1458 ps
   ====================  =======  ================  ==================================================

The path times include the 625 ps input delay. The worst paths of all five
units run from an input, so they depend on the budget of the neighbouring unit
more than on the unit itself. The free-list row was measured with
``make synth-ysmt_free_list`` after the allocation masks were changed to two
group vectors (76,801 cells before). The recovery row was measured with
``make synth-ysmt_recovery`` after the commit cluster changes of the
architecture chapter (11,177 cells and 314 ps of slack before).

.. table:: Wakeup and select loop of IQ0

   ====================================  ==========  =========
   Path                                  Arrival     Slack
   ====================================  ==========  =========
   Ready flop to ready flop              1439 ps     1651 ps
   Longest register to register          1526 ps     1565 ps
   ====================================  ==========  =========

The longest register-to-register path runs from the thread bits through select,
the granted poison and the bus to a poison flop.

Size of the free list and IQ0
-----------------------------

The figures in this section come from ``make synth-breakdown``, which stops
Yosys before technology mapping and counts the generic gates of each source
line, and from the cell types in ``build/syn/<unit>/stat.txt``. Generic gates
are not cells, but their shares show where a unit's logic lies.

The integer free list has 256 registers and 24 checkpoints. After mapping it
holds 7,019 flops, 6,144 of which are the allocation masks. Every mask bit is
cleared when its register is freed, cleared with its checkpoint, and set from
the dispatched group, which takes about three cells per bit. With the buffers
that spread the freed vector and the checkpoint selects over 256 bits (9,973
BUFx2 cells), the masks make up about half of the unit. The rest is shared
between the owner look-up of the twelve release ports for the per-thread counts
(twelve 256-to-1 multiplexers of two bits), the one-hot decoders of the
releases and the buffer, the tree that finds the four lowest free registers,
and the restore read of one mask.

The masks cannot move to a 1R1W RAM, because every cycle clears the freed
registers from all 24 of them. They are inherent to a design that frees a
restored checkpoint's registers in one cycle. Two smaller forms exist:

* Setting the masks from two vectors of the group instead of a checkpoint mask
  per slot gives the same function. This is done, and it took the unit from
  76,801 to 71,010 cells at the same slack.
* The owner look-up goes away if every release carries its thread, which commit
  and recovery know. That changes the release type of both units and has not
  been done.

A form without masks would keep, for each register, the thread and sequence
number of the micro-op that took it, and a restore would free the registers of
the thread that are younger than the branch. That holds 2,816 bits instead of
6,144, but puts 256 sequence compares in the restore cycle and needs its own
verification.

IQ0 has 24 entries. Before mapping, 28 % of its generic gates are the payload
multiplexer that moves the granted entry to each of the two ports, 31 % write
the four dispatch slots into the entries (of which 12,288 gates the PC and
predicted next PC), 15 % are the wakeup tag and class compares and 7 % are the
flops of the payload. The PC and the predicted next PC (128 of about 213 payload
bits) are read only when a branch issues. They can move to RAM. The trace RAMs
of the reorder buffer already hold both for every entry, and a read by
``rob_idx`` in the select cycle would take them out of the queue, at the cost of
a second read port. The other payload bits are read by every issue, and a RAM
for them would need four write ports, one per dispatch slot. The tag compares
and the age matrix are inherent to the function.

Layout plan
-----------

The stock OpenROAD flow takes a block whole up to 40,000 cells. The engine has
621,783 cells, more than fifteen times that, so it cannot be laid out whole. The plan that the cell count implies
is a layout unit by unit, with every unit a block of its own run from one
config and one SDC, and the clusters and the top assembled from the finished
blocks. The engine run keeps the hierarchy for this reason, and its unit table
gives the size of each block.

The reorder buffer, both free lists, IQ0, MQ and the map table are over 40,000
cells on their own. These units are laid out at reduced sizes, with fewer
threads and spare registers (the two-thread build with eight spare registers
of ``make lint``), or split further, until their flop arrays move to RAM as
described above. The register-file macros are placed inside the checkpoint and
reorder-buffer blocks.

Limits of the estimates
-----------------------

These are estimates before placement. The clock is ideal with no uncertainty,
there are no wires or wire load, the flops were mapped but not sized, the
output ports carry no load and the inputs are driven ideally, hold time and the
reset recovery checks are not looked at, and only the slow corner is timed. In
the unit runs the ALU buses feed only IQ0. In the engine run they reach the
other queues and rename as well, but still without wires.
