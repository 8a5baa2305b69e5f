Synthesis and timing
====================

``make synth`` synthesizes five units on their own, then the whole engine and
then the load-store unit (LSU), and times every netlist at 320 MHz (3.125 ns).
Every run reads the design with ``read_slang -D SYNTHESIS``, maps it with Yosys
and ABC (delay target 3125 ps) onto the ASAP7 RVT slow-corner libraries, and
times it with OpenSTA at the slow corner (SS) and the fast corner (FF) against
``syn/constraints.sdc``, or ``syn/lsu/constraints.sdc`` for the LSU (Load-store
unit). The runs do not belong in CI. The results are placed in ``build/syn``,
one folder per unit, ``build/syn/engine`` for the engine and ``build/syn/lsu``
for the LSU.

``make synth`` fails when a run was not made (missing tool, library, report
section, or a run over its time limit) or has a negative slack that it judges
(Timing checks, below).

Constraints
-----------

In the engine and unit runs every input except the clock arrives 625 ps after
the clock edge at the latest, and every output must be valid 625 ps before the
next edge. Every port also has a minimum delay of its own. It stands for a
neighbouring flop of the kinds that the synthesis maps to (``DFFHQNx1`` and
``DFFASRHQNx1``), with the figures of the fast-corner library that are worst
for hold.

.. table:: Port delays of ``syn/constraints.sdc``

   ===============================  ===========  ===========  ==============================================
   Ports                            Maximum      Minimum      Reason for the minimum
   ===============================  ===========  ===========  ==============================================
   Every input except ``clk_i``,    625 ps       32 ps        Earliest clock to QN of ``DFFHQNx1`` at FF,
   ``rst_ni`` among them                                      at the smallest clock slew and load of its
                                                              table (32.2 ps)
   Every output                     625 ps       -35 ps       Largest D hold of ``DFFASRHQNx1`` at FF (34.6
                                                              ps, at the largest clock slew), so an output
                                                              must hold until 35 ps after the edge
   ===============================  ===========  ===========  ==============================================

The same minimum delays are used at the slow corner. There a neighbouring flop
would launch later, so the hold checks of inputs are pessimistic, but it holds
for longer (up to 74 ps in the SS table of ``DFFASRHQNx1``), so the hold
checks of outputs at SS are not the worst case.

The reset (``rst_ni``) is asserted asynchronously and released synchronously
to ``clk_i`` by a reset synchronizer outside the block (Interface, Reset). It
therefore takes the budgets of a data input and is checked for recovery
against its latest release and for removal against its earliest. Before
placement the reset net is unbuffered and its port is driven ideally, so it is
timed as an ideal network. The recovery and removal checks then compare the
budgets with the recovery and removal times of the flops alone.

Timing checks
~~~~~~~~~~~~~

Each corner is timed by an OpenSTA run of its own, and the two run side by
side, so they take about as long as one and need twice the memory. Setup and
hold are the paths of the clock's path group, and recovery and removal the
checks of the asynchronous group.

.. table:: Checks of every synthesis run

   ==========  ==============================================  ==============================================
   Check       SS                                              FF
   ==========  ==============================================  ==============================================
   Setup       Worst path, worst path of each kind (register   Worst path, judged
               to register, input to register, register to
               output, input to output), total negative
               slack, failing endpoints among the 5,000 worst
               register endpoints, judged
   Hold        Worst path, worst path of each kind, failing    Worst path, worst path of each kind, failing
               endpoints among the 5,000 worst, judged         endpoints among the 5,000 worst, judged
   Recovery    Worst check, judged                             Worst check, judged
   Removal     Worst check, reported and not judged            Worst check, judged
   ==========  ==============================================  ==============================================

Removal at SS is not judged, because it compares the earliest release of a
fast-corner flop with the removal time of a slow-corner flop, and no reset
tree delays the release before placement. It gives 4 ps at a ``RESETN`` pin
and -11 ps at the ``SETN`` pin of a flop that resets to one. The layouts check
removal at both corners through their reset trees.

The report of a run (``report.txt``) prefixes every figure with its corner.
The SS run also writes the worst setup path (``worst_path.txt``), the worst
register path (``reg2reg_path.txt``) and the path list (``worst_paths.txt``).
Each corner writes its worst hold paths (``hold_path_SS.txt``,
``hold_path_FF.txt``) and its reset checks (``reset_path_SS.txt``,
``reset_path_FF.txt``).

You can time the netlist of an earlier run again without synthesizing it.
``SYNTH_RETIME=1`` keeps the run folder and its netlist and repeats only the
timing, so a netlist can be timed with new constraints:

.. code-block:: sh

   SYNTH_RETIME=1 make synth-engine

The report then keeps the synthesis time of the earlier run. The target fails
when the folder holds no netlist.

.. table:: Runs of the two-corner timing on the current design

   =================================  ============================  ==========================  ==========================
   Figure                             ``ysmt_commit_recovery``,     ``ysmt_rob_commit``         ``ysmt_recovery``
                                      2 ROB rows
   =================================  ============================  ==========================  ==========================
   Cells                              34,246                        1,925                       11,665
   Worst setup slack, SS              753 ps                        115 ps                      1042 ps
   Worst setup slack, FF              1627 ps                       1023 ps                     1468 ps
   Worst hold slack, SS               13 ps                         13 ps                       13 ps
   Worst hold slack, FF               3 ps                          3 ps                        3 ps
   Hold, register to register, FF     31 ps                         43 ps                       41 ps
   Failing hold endpoints             0                             0 of 524                    0 of 2,895
   Recovery, SS and FF                2512 ps, 2507 ps              2516 ps, 2507 ps            2516 ps, 2507 ps
   Removal, SS (not judged) and FF    -11 ps, 6 ps                  4 ps, 15 ps                 4 ps, 15 ps
   Timing run time, both corners      57 s to 97 s                  3 s to 5 s                  25 s
   =================================  ============================  ==========================  ==========================

The unit columns are ``make synth-ysmt_rob_commit`` and ``make
synth-ysmt_recovery``. The cluster column is ``SYNTH_TOP=ysmt_commit_recovery
SYNTH_DEFINES="YSMT_ROB_ROWS=2" bash syn/synth.sh`` with the hierarchy kept.
Every run met its judged checks. The worst hold path at FF runs from a flop
straight to an output (``commit_release_o``, ``cp_release_o``), which leaves
38 ps after the edge against the 35 ps hold of the neighbour. The worst hold
path at SS starts at an input that reaches a flop with no logic (32 ps against
a 19 ps hold). The negative SS removal of the cluster is at the ``SETN`` pin
of ``u_rob/free_rows_q``. The LSU has not been timed with these checks, and the
engine only in run I below. On the reduced cluster the SS run took 57 s and the FF run 28 s,
against 29 s for the earlier SS setup run alone, so the hold checks add to the
SS run and the FF run ends first. The run times vary with the load of the
machine, which was shared with other work at a load of 11 to 15.

Engine run
----------

``make synth-engine`` runs ``syn/synth.sh`` without a unit name, which
synthesizes ``ysmt_engine`` with the hierarchy kept (``read_slang --keep-hierarchy``). Every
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

The run has a limit of three hours (``SYNTH_ENGINE_LIMIT`` in seconds) for
synthesis and for each corner of the timing. When it is exceeded, or when Yosys
or OpenSTA fail, the target writes "not run" and the reason to
``build/syn/engine/report.txt`` and exits non-zero. The report gives the totals
of cells, area, flops and macros and the figures of both corners (Timing
checks). The lists of ten paths below were printed by the report of runs B to
D. OpenSTA gives
longer path lists from ``netlist.v`` with ``report_checks -group_path_count``.

.. table:: Results of ``make synth-engine``

   ==================================  ============  ============  ============  ============  ============  ============  ============  ============
   Figure                              Run A         Run B         Run C         Run D         Run E         Run F         Run G         Run H
   ==================================  ============  ============  ============  ============  ============  ============  ============  ============
   Cells, standard cells and macros    621,783       640,513       638,633       639,755       641,285       640,768       642,358       641,259
   Register-file macros                23            23            23            23            23            23            23            23
   Flops                               53,447        54,834        54,970        54,970        55,018        55,018        55,037        55,034
   Area, macros included (um^2)        80,243        82,594        82,643        82,773        82,898        82,921        82,998        82,852
   Worst slack, register to register   -2035 ps      -2158 ps      -474 ps       283 ps        97 ps         119 ps        163 ps        226 ps
   Worst slack, input to register      -1073 ps      -1165 ps      -16 ps        22 ps         100 ps        34 ps         -16 ps        97 ps
   Worst slack, register to output     1257 ps       1217 ps       1325 ps       1202 ps       1309 ps       1235 ps       1237 ps       1287 ps
   Worst slack, input to output        845 ps        742 ps        721 ps        721 ps        685 ps        649 ps        653 ps        664 ps
   Total negative slack                -763,324 ps   -787,732 ps   -9,695 ps     0 ps          0 ps          0 ps          -16 ps        0 ps
   Failing endpoints of the 5,000      1,487         1,555         68            0             0             0             1             0
   worst
   Synthesis run time                  6,347 s       5,059 s       5,061 s       2,991 s       4,669 s       2,896 s       1,768 s       3,542 s
   Timing run time                     1,333 s       1,759 s       1,068 s       829 s         1,696 s       1,185 s       544 s         1,398 s
   ==================================  ============  ============  ============  ============  ============  ============  ============  ============

Runs A to H were timed for setup at the slow corner only, with one delay as
both the maximum and the minimum of a port and with the reset not timed, so
they give no hold, recovery or removal figure. Each column is one run of
``make synth-engine`` on a different design:

* Run A was made before selective replay, the per-thread shares and the
  allocation-mask change of the free lists.
* Run B has selective replay, the shares and the allocation masks, and none of
  the timing changes of the architecture chapter.
* Run C has the first four timing changes of the commit cluster (the commit
  event off the recovery paths, the log trim without the pop, the registered
  row release and the registered head rows). It does not have the walker
  thread picked from registers or the replay counter margins.
* Run D has every timing change of the architecture chapter. It meets
  3.125 ns before placement on every path.
* Run E adds the age guard of the thread choice and the ``VERSION`` and
  ``RENAME_AGE`` registers, but not the refusal of a limit of 2, which came
  after it. It meets 3.125 ns before placement on every path.
* Run F adds the refusal of a ``RENAME_AGE`` limit of 2 and takes the ROB
  minimum of the age guard from the partition unit. It meets 3.125 ns before
  placement on every path, and its netlist gives the unit budgets of the
  layouts and is the netlist of the gate-level checks.

* Run G adds the age guard's choice of the oldest aged thread. It misses
  3.125 ns by 16 ps on one input path, and its netlist gives the unit budgets
  of the layouts below.
* Run H takes the admitted length of the R1 group only as a select in the
  thread choice (below). It meets 3.125 ns before placement on every path,
  and its netlist gives the unit budgets of the layouts made after it and is
  the netlist of the gate-level groups. It ran beside a test run on two cores
  and unit builds on the other cores, at a load average of 10 to 24, which is
  why its run times are longer than those of run G.

In run G the worst path runs from ``fe_group_i`` through the thread choice of
the dispatch unit and the allowances of the partition unit to the rotating
pointer of the thread choice (``rotate_q``), with -16 ps of slack. It is the
only failing endpoint. The worst register path, 163 ps, runs from
``mode_static_q`` of the registers to the same pointer. Before the age guard
chose the oldest aged thread, run F had 34 ps on this input path, and the unit
run of ``ysmt_dispatch`` (``make synth-ysmt_dispatch``, flat 625 ps budgets)
had shown the change cut the slack of its worst input path to the rotating
pointer from 920 ps to 788 ps.

The thread choice was then changed to take the admitted length of the R1 group
only as a select. Everything the choice needs of that length is computed for
every length from 0 to 4 ahead: whether ALU1 leads the ALU order after it,
which decides the queue of a thread's next ALU micro-op, and how each pair's
difference of micro-ops in flight compares with it. The equal ages of the
guard are derived from ``older_q`` instead of flops of their own. The choice is
the same in every cycle. The table gives the unit runs before and after.

.. table:: Thread choice of ``ysmt_dispatch``, ``make synth-ysmt_dispatch``, flat 625 ps budgets

   ===============================================  ==============  ==============
   Figure                                           Before          After
   ===============================================  ==============  ==============
   Worst input path to ``rotate_q``                 788 ps          1156 ps
   Worst input path to ``sel_thread_q``             829 ps          1164 ps
   Worst register path                              1204 ps         1575 ps
   Worst slack of the unit                          788 ps          856 ps
   Cells                                            5,440           5,616
   Flops                                            233             230
   ===============================================  ==============  ==============

Every worst input path starts at ``fe_group_i``. After the change the worst
slack of the unit is on the path from ``fe_group_i`` to ``r1_store_o``, whose
logic did not change (799 ps before). These are unit runs with flat budgets,
not the engine run. The mapping alone moves such paths by tens of
picoseconds: dropping the equal-age flops alone, with no other change, gave
726 ps to ``rotate_q`` in the same unit run.

Engine run H measured the changed design. It meets 3.125 ns before placement
with 97 ps of slack on its worst path, which still starts at ``fe_group_i``
and now ends at the thread register of the choice (``sel_thread_q``) instead
of ``rotate_q``. Its worst register path, 226 ps, runs from
``mode_static_q`` of the registers to the same thread register. No endpoint
of the 5,000 worst fails.

Run I
~~~~~

Engine run I is the current design: the thread-control order of the recovery
unit, the APB ready of the registers and the static checkpoint limit of the
checkpoint unit are in it. Its netlist was synthesized by ``make synth-engine``
(2,175 s, 2,312 MiB peak) and timed at both corners by ``SYNTH_RETIME=1 make
synth-engine`` with the constraints above (959 s for both corners side by
side, 2,820 MiB at SS and 2,670 MiB at FF). The machine ran tests and
other builds beside it at a load of 5 to 13. Its netlist gives the unit
budgets of ``syn/budgets`` and is the netlist of the gate-level checks.

.. table:: Engine run I, ``make synth-engine``

   ===========================================  ====================  ====================
   Figure                                       SS                    FF
   ===========================================  ====================  ====================
   Cells, standard cells and macros             642,983
   Register-file macros                         23
   Flops                                        55,043
   Area, macros included (um^2)                 83,071
   Worst setup slack                            3 ps                  1286 ps
   Worst setup slack, register to register      216 ps
   Worst setup slack, register to output        1230 ps
   Worst setup slack, input to output           715 ps
   Failing setup endpoints of the 5,000 worst   0
   Worst hold slack                             13 ps                 3 ps
   Worst hold slack, register to register       67 ps                 31 ps
   Failing hold endpoints of the 5,000 worst    0                     0
   Worst recovery slack                         2512 ps               2507 ps
   Worst removal slack                          -11 ps, not judged    6 ps
   ===========================================  ====================  ====================

Run I meets 3.125 ns before placement at both corners. The worst setup path
again starts at ``fe_group_i`` and ends at the rotating pointer of the thread
choice (``rotate_q``), with 3 ps of slack, against 97 ps to ``sel_thread_q``
in run H. The worst register path, 216 ps, runs from ``mode_static_q`` to the
same pointer. Both paths pass the dispatch and partition units only, as in
runs E to H, and none of the units changed since run H is on them, so the
drop from 97 ps is the spread that the mapping alone gives such paths. The
worst hold path at FF runs from a flop of ``redirect_o`` straight to the
output, and the worst hold path at SS from ``irq_i`` to its input register.
The recovery and removal figures are at the ``SETN`` pin of
``u_rob/free_rows_q``. The margin of 3 ps is listed with the known issues.

Runs A to C shared the machine with other jobs (load about 20 on eight cores),
so Yosys had well under one core. Run D had a lightly loaded machine, run E
a machine at a load of 20 to 60, and run F one core of its own on a machine at a
load of about 35. The peak memory was 2,300 MiB in synthesis
and 2,800 MiB in timing.

In run F the worst path is an input path, from ``fe_group_i`` to the thread
choice (``sel_thread_q``), with 34 ps of slack, and the worst register path runs
from ``mode_static_q`` through the partition unit to the same flops, with 119 ps.

In run E the worst path runs from ``mode_static_q`` of the registers through
the allowances of the partition unit to the rotating pointer of the thread
choice (``rotate_q``), with 97 ps of slack. The age guard's own flops
(``passable_q``) have 196 ps. The worst input path, with 100 ps, runs from
``fe_group_i`` to the same pointer.

.. table:: Ten worst register-to-register paths of run B

   ====  ===========  ==========================  ==============================  ==========================================
   No.   Slack (ps)   From                        To                              Units crossed, in order
   ====  ===========  ==========================  ==============================  ==========================================
   1     -2158        ``u_rob/head_q``            ``u_rob/free_rows_q``           rob, rob_commit, recovery, rob
   2     -1331        ``u_rob/head_q``            ``u_rob/owner_valid_q``         rob, rob_commit, recovery, rob
   3     -994         ``u_rob/head_q``            ``u_recovery/walk_q``           rob, rob_commit, recovery, rob, recovery
   4     -869         ``u_rob/head_q``            ``u_rob/tail_q``                rob, rob_commit, recovery, rob
   5     -855         ``u_rob/head_q``            ``u_rob/sq_next_q``             rob, rob_commit, recovery, rob
   6     -538         ``u_rob/head_q``            ``u_recovery/log_target_q``     rob, rob_commit, recovery
   7     -538         ``u_rob/head_q``            ``u_recovery/log_seq_q``        rob, rob_commit, recovery
   8     -535         ``u_rob/head_q``            ``u_recovery/walk_ptr_q``       rob, rob_commit, recovery
   9     -435         ``u_rob/head_q``            ``u_recovery/limit_valid_q``    rob, rob_commit, recovery
   10    -386         ``u_recovery/flush_q``      ``u_replay/throttled_q``        recovery, replay, issue_stage, replay
   ====  ===========  ==========================  ==============================  ==========================================

Every path is listed once per pair of start and end registers. The first nine
start at the head pointers of the reorder buffer and pass the commit choice,
as in run A. The tenth is new with selective replay and ends on the replay
throttle. Among the 5,000 worst endpoints the only other failing pair of
units is the reorder buffer to recovery. The worst input path (``cpl_i`` to
``u_rob/free_rows_q``) ends on the same row release.

The worst path of runs A and B runs through four units of the commit cluster
in one cycle. The arrivals below are those of run A.

.. table:: Worst engine path of run A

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

The timing changes of the architecture chapter take the commit choice off the
walker, the truncation and the limits, and start the row release and the
free-row count from flops. In run C no path of the commit cluster fails. Its
worst register path has 389 ps of slack (``u_recovery/flush_q`` to
``u_recovery/walk_q``), and its worst input path misses by 16 ps (``cpl_i`` to
``u_recovery/walk_q``). That input path is the one that the walker thread picked
from registers removes. Its cluster run gives 747 ps of input slack after the
change (commit cluster run below).

.. table:: Ten worst register-to-register paths of run C

   ====  ===========  ===========================  ================================  ==================================
   No.   Slack (ps)   From                         To                                Units crossed, in order
   ====  ===========  ===========================  ================================  ==================================
   1     -474         ``u_replay/apply_q``         ``u_replay/throttled_q``          replay, issue_stage, replay
   2     -261         ``u_replay/apply_q``         ``u_replay/level_q``              replay, issue_stage, replay
   3     157          ``u_regs/mode_static_q``     ``u_dispatch/rotate_q``           regs, partition, dispatch
   4     178          ``u_regs/mode_static_q``     ``u_dispatch/sel_thread_q``       regs, partition, dispatch
   5     232          ``u_regs/mode_static_q``     ``u_dispatch/sel_valid_q``        regs, partition, dispatch
   6     291          ``u_replay/apply_q``         ``u_replay/issue_count_q``        replay, issue_stage, replay
   7     389          ``u_recovery/flush_q``       ``u_recovery/walk_q``             recovery, rob, recovery, rob,
                                                                                     recovery
   8     445          ``u_replay/apply_q``         ``u_replay/replayed_q``           replay, issue_stage, replay
   9     469          ``u_rob/head_q``             ``u_rob_commit/rec_sq_idx_o``     rob, rob_commit, rob, rob_commit
   10    476          ``u_regs/mode_static_q``     ``u_partition/rob_allow_o``       regs, partition
   ====  ===========  ===========================  ================================  ==================================

The 68 failing endpoints of run C are all replay counters (``throttled_q`` and
``level_q``). The replay unit now compares the counts of the cycle with margins
taken from registers, which the schedule cluster run below gives as 766 ps of
register slack. The ALU wakeup buses, which cross from the selects into rename
and back into the queues and are timed only by the engine run, are not among
the 5,000 worst endpoints.

In run D no path fails. Its worst path runs from the front-end group
(``fe_group_i``, an engine input with the 625 ps budget) to the rotating
pointer of the thread choice, with 22 ps of slack. The worst register path,
with 283 ps, runs from the partition unit's R2 state to the same pointer.

.. table:: Ten worst register-to-register paths of run D

   ====  ===========  ===============================  ==================================  ==================================
   No.   Slack (ps)   From                             To                                  Units crossed, in order
   ====  ===========  ===============================  ==================================  ==================================
   1     283          ``u_partition/r2_valid_q``       ``u_dispatch/rotate_q``             partition, dispatch
   2     301          ``u_partition/r2_valid_q``       ``u_dispatch/sel_thread_q``         partition, dispatch
   3     343          ``u_partition/r2_valid_q``       ``u_dispatch/sel_valid_q``          partition, dispatch
   4     470          ``u_rob/head_q``                 ``u_rob_commit/rec_sq_idx_o``       rob, rob_commit, rob, rob_commit
   5     485          ``u_rob/head_q``                 ``u_rob_commit/commit_release_o``   rob, rob_commit, rob, rob_commit
   6     493          ``u_rob/head_q``                 ``u_rob_commit/rec_cause_o``        rob, rob_commit, rob, rob_commit
   7     516          ``u_rob/head_q``                 ``u_rob_commit/rec_dst_o``          rob, rob_commit, rob, rob_commit
   8     527          ``u_rob/head_q``                 ``u_rob_commit/rec_dst_arch_o``     rob, rob_commit, rob, rob_commit
   9     544          ``u_rob/head_q``                 ``u_rob_commit/rec_store_o``        rob, rob_commit, rob, rob_commit
   10    555          ``u_recovery/flush_q``           ``u_replay/issue_count_q``          recovery, replay, issue_stage,
                                                                                           replay
   ====  ===========  ===============================  ==================================  ==================================

The design hierarchy section of ``stat.txt`` lists the cells and area of every
unit instance with the units below it. The table below comes from run D.

.. table:: Cells per unit, run D of ``make synth-engine``

   ===========================================  ========  ===========  =======  ======
   Unit instance                                Cells     Area (um^2)  Flops    Macros
   ===========================================  ========  ===========  =======  ======
   ``u_commit_recovery.u_rob``                  165,972   22,597       14,706   12
   ``u_rename_dispatch.u_int_free_list``        69,928    9,029        7,275    0
   ``u_schedule.u_iq0``                         59,538    7,818        6,112    0
   ``u_rename_dispatch.u_fp_free_list``         53,652    6,906        5,483    0
   ``u_schedule.u_mq``                          45,352    6,096        4,494    0
   ``u_rename_dispatch.u_map_table``            43,757    4,862        2,016    0
   ``u_rename_dispatch.u_int_busy_table``       36,750    3,900        1,024    0
   ``u_schedule.u_iq1``                         30,819    4,179        3,044    0
   ``u_schedule.u_fq``                          28,687    3,892        3,009    0
   ``u_rename_dispatch.u_fp_busy_table``        27,884    2,942        768      0
   ``u_rename_dispatch.u_rename``               24,377    2,620        889      0
   ``u_rename_dispatch.u_partition``            12,213    1,384        157      0
   ``u_commit_recovery.u_recovery``             11,636    1,675        2,055    0
   ``u_regs``                                   6,766     987          1,321    0
   ``u_commit_recovery.u_retire``               4,859     637          562      0
   ``u_rename_dispatch.u_dispatch``             4,753     567          174      0
   ``u_schedule.u_issue_stage``                 3,049     485          779      0
   ``u_rename_dispatch.u_checkpoint``           2,829     1,281        291      11
   ``u_schedule.u_replay``                      3,642     476          353      0
   ``u_commit_recovery.u_rob_commit``           1,921     263          270      0
   ``u_schedule.u_wakeup``                      1,367     177          188      0
   Whole engine                                 639,755   82,773       54,970   23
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

Reduced runs
------------

``SYNTH_DEFINES`` passes size defines to ``read_slang`` and ``SYNTH_OUT`` sets
the output folder, so a reduced engine can be synthesized by the same script,
for example::

    SYNTH_DEFINES="YSMT_INT_SPARE=8 YSMT_FP_SPARE=8" SYNTH_OUT=build/syn/engine_small \
      make synth-engine

The defines are written to ``synth.ys`` and to the report. Fewer spare
registers shrink only the free lists and busy tables, which hold under a third
of the engine's cells, so such a run is not much smaller than the full one.

Cluster runs
------------

You can run the engine flow on one cluster by naming it in ``SYNTH_TOP``, for
example ``SYNTH_TOP=ysmt_schedule make synth-engine``. The report is
written to ``build/syn/engine_<top>/report.txt`` and has the same sections as
the engine report. The cluster inputs get the 625 ps budget of the engine
inputs, so a path from a cluster input is only as real as that budget.

.. table:: Cluster runs, ``SYNTH_TOP=<cluster> make synth-engine``

   ========================  ======  ============  ============================================  =========  =======
   Cluster                   Run     Reg to reg    Worst register path                           All paths  Cells
   ========================  ======  ============  ============================================  =========  =======
   ``ysmt_schedule``         Before  -308 ps       ``u_replay/apply_q`` to                       -717 ps    171,565
                                                   ``u_replay/throttled_q``
   ``ysmt_schedule``         After   766 ps        ``u_replay/apply_q`` to                       310 ps     172,499
                                                   ``u_replay/issue_count_q``
   ``ysmt_rename_dispatch``  Before  232 ps        ``u_partition/r2_thread_q`` to                -264 ps    276,532
                                                   ``u_dispatch/rotate_q``
   ========================  ======  ============  ============================================  =========  =======

The "Before" runs were made on the design with selective replay and the shares.
In the schedule cluster every failing endpoint was a replay counter
(``throttled_q`` and ``level_q``). The path ran from the applied load status
through its flush check, the cancel check of the issue registers and the count
of dropped micro-ops, and then through the 16-bit level update and the compare
with ``REPLAY_THRESHOLD``. The replay unit now compares the counts of the cycle
with margins taken from registers (architecture chapter, timing table). After
the change the schedule cluster meets the clock on every path, with 310 ps of
slack from ``flush_i`` and 766 ps from register to register, and the replay
unit grows from 2,638 to 3,694 cells. The rename cluster was not changed,
because no register path in it misses or has less than 150 ps of slack.

The worst paths from inputs, and where the engine drives those inputs, are
listed below. A flop output reaches the cluster well before 625 ps, so its
budget is pessimistic. An output of combinational logic can arrive later.

.. table:: Cluster inputs with the worst paths

   ========================  ===================  ================  ==================================  ====================
   Cluster                   Input                Slack             Driven in the engine by             Budget
   ========================  ===================  ================  ==================================  ====================
   ``ysmt_schedule``         ``flush_i``          -717 ps before,   ``flush_q`` of the recovery unit,   Pessimistic
                                                  310 ps after      a flop
   ``ysmt_rename_dispatch``  ``mode_static_i``    -264 ps           ``mode_static_q`` of the            Pessimistic
                                                                    registers, a flop
   \                         ``queue_count_i``    -243 ps           ``thread_count_q`` of the issue     Pessimistic
                                                                    queues, flops
   \                         ``shares_i``         -89 ps            ``shares_q`` of the registers,      Pessimistic
                                                                    flops
   \                         ``rob_tail_room_i``  71 ps             Two-bit difference of the           Pessimistic
                                                                    ``tail_q`` flops of the ROB
   \                         ``fe_group_i``       78 ps             Engine input from the front end     Set by the front end
   \                         ``thread_state_i``   90 ps             ``state_q`` of the recovery unit,   Pessimistic
                                                                    a flop
   \                         ``rob_count_i``      125 ps            Difference of the ``tail_q`` and    Pessimistic
                                                                    ``head_q`` flops of the ROB
   \                         ``wakeup_i``         1248 ps, to       ALU buses straight from the         Too short
                                                  ``dispatch_o``    selects of the schedule cluster
   ========================  ===================  ================  ==================================  ====================

The worst path of each of these rename inputs ends on ``rotate_q`` of the
thread choice. Apart from ``fe_group_i``, which the front end drives, each input
leaves a flop or a short difference of flops in another unit and arrives well
before 625 ps. The ALU wakeup buses are the exception. They leave the selects
of the schedule cluster at up to 1372 ps (its worst register-to-output
arrival), about 750 ps after the budget, pass the busy-table bypass of R2 in
627 ps and return to the queues as ``dispatch_o``. That path crosses both
clusters and is timed only by the engine run.

Unit runs
---------

The issue queue is synthesized as IQ0 (24 entries, ALU0 and ALU/BR) inside the
harness ``ysmt_syn_iq0_loop``, which feeds the ALU0 and ALU/BR wakeup buses back
from the queue's own grants. The wakeup and select loop of the schedule chapter
then ends on the queue's ready flops. The free list is the integer one. You can
run one unit with ``make synth-ysmt_dispatch``, which writes its report to
``build/syn/ysmt_dispatch/report.txt``.

.. table:: Results of ``make synth``, unit runs

   ====================  =======  ================  ==================================================
   Unit                  Cells    Worst slack (ps)  Critical path
   ====================  =======  ================  ==================================================
   ``ysmt_issue_queue``  59,782   676               ``poison_mask_i`` to ``select_o``, 1824 ps
   ``ysmt_dispatch``     5,616    856               ``fe_group_i`` to ``r1_store_o``, 1644 ps
   ``ysmt_free_list``    71,010   860               ``release_i`` to ``thread_regs_q``, 2231 ps
   ``ysmt_rob_commit``   1,925    115               ``head_i`` to ``log_pop_o``, 2385 ps
   ``ysmt_recovery``     11,665   1042              ``cpl_branch_i`` to ``trunc_seq_o``, 1458 ps
   ====================  =======  ================  ==================================================

The slacks are those of setup at SS, and the path times include the 625 ps
input delay. The worst paths of all five
units run from an input, so they depend on the budget of the neighbouring unit
more than on the unit itself. The free-list row was measured with
``make synth-ysmt_free_list`` after the allocation masks were changed to two
group vectors (76,801 cells before). The recovery row was measured with
``make synth-ysmt_recovery`` after the commit cluster changes of the
architecture chapter (11,177 cells and 314 ps of slack before). The dispatch
row was measured with ``make synth-ysmt_dispatch`` after the change of the
thread choice described with the engine runs.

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

The figures in this section come from the cell types in
``build/syn/<unit>/stat.txt`` and from a count of the generic gates of each
source line, made with Yosys stopped before technology mapping (``synth -run
:fine`` and ``techmap``), which no make target runs. Generic gates are not
cells, but their shares show where a unit's logic lies.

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

Reset state of the outputs
--------------------------

The engine resets every control register, so every valid bit and count on its
outputs is known from the first cycle of reset. Of the stores that are not
reset, two reach the outputs: the micro-op registers of the issue stage (``uop_q`` of
``ysmt_issue_stage``), which are loaded only when a micro-op is selected, and
the trace RAMs of the reorder buffer, which are written at dispatch. After
reset the fields that come from them stay unknown on ``issue_o`` and
``retire_o`` until the first micro-op passes the port or the retire slot. A
receiver must not use these fields while the valid of their element is low.

The netlist must meet these rules in every cycle from the first cycle after
reset:

* ``fe_accept_o``, ``apb_pready_o``, ``apb_pslverr_o`` and the ``valid`` of every
  element of ``redirect_o``, ``issue_o``, ``flush_o``, ``retire_o`` and
  ``rf_read_o`` are known.
* Any other field of these five ports may be unknown only while the ``valid``
  of its own element is known to be low.
* Every field of ``status_o`` and ``apb_prdata_o`` is known, because software
  reads them and nothing qualifies them. A read of every register that software
  reads (``ID`` to ``RENAME_AGE``, the ``THREAD_*`` registers other than
  ``THREAD_CTRL``, and every ``SHARE``) returns known data and no error.

An unknown bit that breaks these rules is a fault of the RTL, to be fixed by
resetting the register or by gating the field with its valid. ``make gate-x``
checks the rules on the netlist of a ``make synth-engine`` run (see the
gate-level checks of the verification chapter). It drives idle inputs, holds
the reset for eight cycles, checks the outputs in the middle of each of the
next 200 cycles and then reads the registers. The report
(``build/gate/x/report.txt``) lists the unknown fields of the last idle cycle
by port and field, with their elements and the output that qualifies them.

The table gives the unknown bits of the engine netlist after 200 idle cycles,
as ``make gate-x`` reports them. Every one of them is qualified by the
``valid`` of its element, which is known to be low.

.. table:: Unknown output bits of the engine netlist after 200 idle cycles (``make gate-x``)

   =====================================  ==========  =====  ===============================
   Field                                  Elements    Bits   Qualified by
   =====================================  ==========  =====  ===============================
   ``issue_o.uop.thread``                 0 to 6      14     ``issue_o.valid`` low
   ``issue_o.uop.seq``                    0 to 6      63     ``issue_o.valid`` low
   ``issue_o.uop.rob_idx``                0 to 6      56     ``issue_o.valid`` low
   ``issue_o.uop.uop_class``              0 to 6      21     ``issue_o.valid`` low
   ``issue_o.uop.insn``                   0 to 6      224    ``issue_o.valid`` low
   ``issue_o.uop.pc``                     1 (ALU/BR)  64     ``issue_o.valid`` low
   ``issue_o.uop.pred_npc``               1 (ALU/BR)  64     ``issue_o.valid`` low
   ``issue_o.uop.src1_class``, ``src1``   0 to 6      70     ``issue_o.valid`` low
   ``issue_o.uop.src2_class``, ``src2``   0 to 6      70     ``issue_o.valid`` low
   ``issue_o.uop.dst_class``, ``dst``     0 to 6      70     ``issue_o.valid`` low
   ``issue_o.uop.sq_idx``                 0 to 6      35     ``issue_o.valid`` low
   ``retire_o.insn``                      0 to 3      128    ``retire_o.valid`` low
   ``retire_o.pc``                        0 to 3      256    ``retire_o.valid`` low
   ``retire_o.npc``                       0 to 3      256    ``retire_o.valid`` low
   Total                                              1,391
   =====================================  ==========  =====  ===============================

The ``pc`` and ``pred_npc`` of the other six issue ports are tied to zero. The
other fields of ``retire_o`` and every field of ``redirect_o``, ``flush_o``,
``rf_read_o`` and ``status_o`` come from registers that are reset. ``npc`` is
unknown because it is taken from the trace RAM unless the slot carries a
mispredict or a trap.

.. table:: Results of the reset check of the outputs

   ==========  ========  ========  ==========  ==========  ============================================
   Netlist     Cells     Unknown   Not         Register    Target
                         bits      qualified   reads
   ==========  ========  ========  ==========  ==========  ============================================
   Engine      640,768   1,391     0           59, known   ``make gate-x``
   Word-level  92,404    1,335     0           59, known   ``GATE_X_GENERIC=1 make gate-x``, with
                                                           ``GATE_X_DEFINES="YSMT_INT_SPARE=8
                                                           YSMT_FP_SPARE=8 YSMT_ROB_ROWS=4"``
   ==========  ========  ========  ==========  ==========  ============================================

The engine netlist comes from ``make synth-engine`` on the design with the age
guard and the refused ``RENAME_AGE`` limit of 2. The word-level netlist is the
reduced RTL mapped by the script itself.

Both runs passed, and no RTL change was needed. The reduced build has the same
unknown fields, with 5-bit sequence numbers and 4-bit reorder buffer indices.
On the engine netlist Icarus compiled in 397 s and simulated in 481 s, in at
most 7,430 MiB. The word-level run took 293 s in Yosys, 1,148 s to compile
and 442 s to simulate, in at most 1,291 MiB, on a machine shared with other
jobs. The check covers idle inputs only. An unknown value that reaches an
output later, under traffic, is not looked for.

Layout
------

The engine is laid out unit by unit with the stock OpenROAD flow scripts on
ASAP7. The engine has 639,755 cells in run D of ``make synth-engine``, about
sixteen times what the flow takes whole, and the engine run keeps the hierarchy
so that its statistics give the size of each block. Every unit is a block of
its own, run from one config (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraints.sdc``). You choose the unit with ``PNR_UNIT``:

.. code-block:: sh

   make synth-engine                  # engine netlist, hierarchy kept
   make unit-budgets                  # budget fragments in build/budgets
   PNR_UNIT=ysmt_partition make pnr   # layout in build/pnr/ysmt_partition

``make pnr`` is not part of CI. It runs the flow from RTL to the final report
with ``NUM_CORES`` cores (4 unless set), then ``syn/pnr_check.py``, which reads
the reports of the run folder and writes the table row to ``row.txt``.
``PNR_TARGET`` stops the flow at one of its targets (for example ``synth``)
without the check. ``PNR_RETIME=1`` keeps a finished layout and repeats only its
final report with the current budgets, which times a layout made with other
budgets (the budgets it was made with are kept in ``layout_budget.sdc``). Its
first run, on a copy of the ``ysmt_wakeup`` layout, had not ended when these
results were written. The run folder is kept, so a rerun starts at the first step
whose inputs changed. New budgets restart it at the check of the synthesized
netlist, because the Yosys netlist does not depend on them.

Flow settings
~~~~~~~~~~~~~

The flow reads the RTL through slang (``SYNTH_HDL_FRONTEND = slang``) with
``SYNTH_ARGS = -noabc`` and ``YSMT_RAM_MACROS`` defined, so an array over 4,096
bits is placed in register-file macros as in the engine run. The macros are
given to the flow in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` with a halo of
2 um. The adder map is left empty. Timing is analysed at the slow corner (WC,
0.63 V, 100 C) and the fast corner (BC, 0.77 V, 25 C). The macro libraries have
one corner, which is used at both.

.. table:: Placement and repair settings of ``syn/pnr/config.mk``

   ===========================  ========  ==================================================
   Setting                      Value     Reason
   ===========================  ========  ==================================================
   ``CORE_UTILIZATION``         40 %      Room for the wide unit buses and repair buffers
   ``PNR_PIN_LIMITED_USE``      7 to      Lower use of the units with many ports for their
                                35 %      cells (dispatch 7, issue stage 7, registers 9,
                                          rename 16, replay 25, retire 14, reorder buffer
                                          35), because the pin placer needs about 0.1 um
                                          of die edge per port on M4 and M5
   ``PLACE_DENSITY``            0.55      Spreads the cells for routing
   ``HOLD_SLACK_MARGIN``        10 ps     Hold repair margin at every corner
   ``SKIP_INCREMENTAL_REPAIR``  1         The router can stop with DRT-9419 after a
                                          far-missed clock
   ===========================  ========  ==================================================

Unit budgets
~~~~~~~~~~~~

The input and output delays of a unit are taken from the engine run, so a path
that crosses units is timed with the logic of its neighbours. ``make
unit-budgets`` runs ``syn/unit_budgets.sh``, which loads the engine netlist of
``build/syn/engine`` (or of the run that ``ENGINE_RUN`` names) into OpenSTA
twice, side by side, with the engine constraints (``syn/constraints.sdc``). The
run with the slow-corner libraries gives the maximum delays, and the run with
the fast-corner libraries the minimum delays. For every pin of a unit instance
each run follows the net through the hierarchy to the leaf pins outside the
unit:

* At an input, the latest arrival at the driving pin at SS gives the maximum
  input delay, and the earliest arrival at FF the minimum input delay.
* At an output, the earliest required time of the loads for setup at SS gives
  the maximum output delay (the period less the required time), and the latest
  required time for hold at FF the minimum output delay (the negated hold
  requirement).

The bits of a port are folded into one budget, the latest arrival and the
earliest setup requirement of any bit at SS and the earliest arrival and the
latest hold requirement of any bit at FF. The figures of the two runs are
joined into one fragment per unit instance, written to
``build/budgets/<instance>.sdc``. The top is read from the report of the run,
so a cluster run can give budgets too. With ``BUDGETS_RUN`` set to the name of
the engine run, the script also keeps the fragments in ``syn/budgets``, each
with a first line that names the run, so that a layout can start without an
engine run of its own:

.. code-block:: sh

   make synth-engine                  # or SYNTH_RETIME=1 make synth-engine
   BUDGETS_RUN=<run> make unit-budgets

``make pnr`` takes the fragment of ``build/budgets`` when there is one and that
of ``syn/budgets`` otherwise. A port with no timed path in the engine (a
constant or an unloaded output) is listed as a comment and left
unconstrained. The SDC of the layout reads the fragment of its unit (IQ0 takes
the budgets of ``u_iq0``, the free list those of the integer free list).

The reset input of a unit takes its budget from the engine's ``rst_ni`` in the
same way (625 ps and 32 ps when the engine distributes it without cells). The
SDC of the layout stops with an error when the fragment gives ``rst_ni`` no
input delay, because the reset would otherwise go untimed. The fragments in
``syn/budgets`` are generated from engine run I (``BUDGETS_RUN=I make
unit-budgets``) with the current constraints.

The engine run has an ideal clock. In the layout the delays are referenced to
the clock pin of one flop of the unit (``-reference_pin``), so that the unit's
own clock tree does not count against its ports. This assumes that the clock
tree of the engine reaches every unit with the same delay. The minimum delays
come from the fast corner and are also used at the slow corner. For an input
that is pessimistic, because the neighbour is later at SS. For an output it
can be optimistic, because a flop's hold time is larger at SS than at FF. On
the reduced commit cluster the hold requirement of ``rec_cause_o`` of the
commit unit is 9 ps at FF and 16 ps at SS.

Unit sizes
~~~~~~~~~~

Units under 40,000 cells in run D are laid out at full size. The reorder
buffer, both free lists, IQ0, MQ and the map table are over 40,000 cells. A
layout of 60,000 cells takes about 18 GB, so these units are laid out with
fewer entries, under about 25,000 cells, and with the same port list and
structure. The sizes are set by package overrides (``YSMT_ROB_ROWS``) or by the
top parameters of the flow (``VERILOG_TOP_PARAMS``), both in
``syn/pnr/config.mk``. IQ0, MQ and the map table keep every port width of their
engine instance. The index, sequence and count ports of the reorder buffer are
narrower with 2 rows, and ``free_o`` of a free list has one bit per register.

The map table has no depth of its own, because the snapshots are held by the
checkpoint unit and arrive on ``restore_map_i``, and its other sizes (threads,
architectural registers, register index and group width) are port widths. It
is therefore laid out with ``HeldThreads`` at 2. Threads 0 and 1 keep their
integer and FP maps in flops with the full write logic, and the maps of threads
2 and 3 are tied to their reset values. The engine has one map table, which
holds both classes, so no FP instance is left to cover.

IQ1, MQ, FQ and the FP free list and busy table are further instances of the
issue queue, free list and busy table modules. You lay them out as
``ysmt_iq1``, ``ysmt_mq``, ``ysmt_fq``, ``ysmt_fp_free_list`` and
``ysmt_fp_busy_table``, and ``config.mk`` sets the module and its parameters
for each. IQ0 is laid out under its module name, ``ysmt_issue_queue``.

.. table:: Sizes of the laid-out units

   ========================  ==========================  ==========================================
   Unit                      Size                        Setting
   ========================  ==========================  ==========================================
   ``ysmt_rob``              2 rows per bank (8          ``-D YSMT_ROB_ROWS=2``. The trace RAMs
                             entries of 256)             (2 x 160 bits) are under 4,096 bits, so
                                                         they are flops, not macros
   ``ysmt_issue_queue``      IQ0 with 8 entries of 24,   ``Entries 8``
                             with its select
   ``ysmt_mq``               MQ with 16 entries of 32    ``Queue ysmt_pkg::QueueMq Entries 16``
   ``ysmt_free_list``        128 integer registers of    ``NumPregs 128 MappedPerThread 24``.
                             256, 24 mapped per thread   ``free_o`` is 128 bits wide
   ``ysmt_fp_free_list``     128 FP registers of 192,    ``NumPregs 128 RegClass ysmt_pkg::RegFp
                             24 mapped per thread        FirstMapped 0 MappedPerThread 24``.
                                                         ``free_o`` is 128 bits wide
   ``ysmt_map_table``        Threads 0 and 1 of 4        ``HeldThreads 2``. The maps of threads 2
                             held, 1,008 flops of 2,016  and 3 are constants
   Every other unit          Full size                   None, or the parameters of its instance
   ========================  ==========================  ==========================================

Pass criteria
~~~~~~~~~~~~~

A layout passes when every signal net is routed, the detailed router reports no
DRC violation, and no setup, hold, recovery or removal slack is negative at
either corner. ``syn/pnr_check.py`` fails on a miss, and also on a missing
report or section, on a check with no path and on a line it cannot parse. The
corner figures come from ``syn/pnr/corners.tcl``, which the flow runs after its
final report (on the extracted parasitics) and which writes ``6_corners.rpt``.
It gives the worst setup and hold path of the clock's path group and the worst
recovery and removal check of the asynchronous group at each corner. The
reset is timed from the budget of ``rst_ni`` through the unit's own reset tree,
which the flow buffers. ``row.txt`` gives the four slacks of WC, then those of
BC. The cell count is
that of the flow's synthesis, and the area is the final area of the standard
cells and macros.

.. table:: Results of ``PNR_UNIT=<unit> make pnr``

   ======================  ================  ========  =======  =======  =======  =======  =======  =====  ========  ========  ==================================
   Unit                    Size              Cells     Area     WC       WC       BC       BC       DRC    Run time  Budgets   Result
                                                       (um^2)   setup    hold     setup    hold            (min)
                                                                (ps)     (ps)     (ps)     (ps)
   ======================  ================  ========  =======  =======  =======  =======  =======  =====  ========  ========  ==================================
   ``ysmt_partition``      Full              18,909    2,108    10       56       501      41       0      22        Run I     Pass
   ``ysmt_recovery``       Full              12,713    2,018    320      19       605      8        0      22        Run I     Pass
   ``ysmt_retire``         Full              5,441     885      707      23       1323     18       0      14        Run I     Pass
   ``ysmt_checkpoint``     Full, 11 macros   4,366     1,758    800      44       1088     23       0      16        Run I     Pass
   ``ysmt_rob_commit``     Full              2,985     451      345      79       459      20       0      7         Run I     Pass
   ``ysmt_replay``         Full              5,141     672      400      23       660      25       0      10        Run I     Pass
   ``ysmt_wakeup``         Full              1,736     230      328      15       328      22       0      5         Run I     Pass
   ``ysmt_dispatch``       Full              10,124                                                                  Run H     Stopped in the first iteration of
                                                                                                                               detailed routing (1,189 violations
                                                                                                                               at 70 %) to leave the machine to a
                                                                                                                               CI run. Run F: stopped in detailed
                                                                                                                               routing for lack of memory (6.1
                                                                                                                               GB)
   ``ysmt_rob``            2 rows            19,857                                                                  Run F     Flat budgets: stopped in detailed
                                                                                                                               routing for lack of memory. Run F
                                                                                                                               budgets: stopped in placement for
                                                                                                                               time. Not laid out with run G
                                                                                                                               budgets
   ``ysmt_issue_queue``    IQ0, 8 entries    20,353                                                                  Run F     Stopped in placement for time. Not
                                                                                                                               laid out with run G budgets
   ``ysmt_rename``         Full                                                                                                Not laid out
   ``ysmt_map_table``      2 threads         22,611                                                                  Flat      Synthesis only
                                                                                                                               (``PNR_TARGET=synth``). Not
                                                                                                                               laid out
   ``ysmt_busy_table``     Full              36,635                                                                  Flat      Synthesis only
                                                                                                                               (``PNR_TARGET=synth``). Not
                                                                                                                               laid out
   ``ysmt_fp_busy_table``  Full                                                                                                Not laid out
   ``ysmt_free_list``      128 registers     38,739                                                                  Flat      Synthesis only
                                                                                                                               (``PNR_TARGET=synth``). Not
                                                                                                                               laid out
   ``ysmt_fp_free_list``   128 registers     38,601                                                                  Flat      Synthesis only
                                                                                                                               (``PNR_TARGET=synth``). Not
                                                                                                                               laid out
   ``ysmt_iq1``            Full                                                                                                Not laid out
   ``ysmt_mq``             16 entries        22,673                                                                  Flat      Synthesis only
                                                                                                                               (``PNR_TARGET=synth``). Not
                                                                                                                               laid out
   ``ysmt_fq``             Full                                                                                                Not laid out
   ``ysmt_regs``           Full              8,304     1,395    160      58       257      25       0      23        Run I     Pass
   ``ysmt_issue_stage``    Full              3,880     696      376      87       563      24       0      11        Run I     Pass
   ======================  ================  ========  =======  =======  =======  =======  =======  =====  ========  ========  ==================================

The layouts with run I budgets were made with the current constraints and
also pass the recovery and removal checks at both corners.

.. table:: Reset checks of the layouts with run I budgets

   ======================  ===========  ===========  ===========  ===========
   Unit                    WC           WC           BC           BC
                           recovery     removal      recovery     removal
                           (ps)         (ps)         (ps)         (ps)
   ======================  ===========  ===========  ===========  ===========
   ``ysmt_recovery``       1660         23           2093         29
   ``ysmt_checkpoint``     2166         30           2304         32
   ``ysmt_regs``           1902         17           2189         21
   ``ysmt_wakeup``         2213         27           2374         32
   ``ysmt_rob_commit``     2076         29           2293         30
   ``ysmt_replay``         2080         36           2304         33
   ``ysmt_retire``         2082         19           2283         24
   ``ysmt_issue_stage``    2342         28           2435         23
   ``ysmt_partition``      2106         31           2303         31
   ======================  ===========  ===========  ===========  ===========

The wakeup, commit, replay, retire and partition units and the issue stage
had passed before with run G or H budgets and the earlier constraints, and
were laid out again with run I budgets. The partition unit keeps 10 ps of
setup slack at WC, on the path from ``r1_queue_i`` to ``queue_room_o``, the
part in the unit of the engine's input path through the thread choice. The cell counts come from the synthesis step of the
flow, which maps with the flow's own ABC script and buffers, so they are mostly higher than those of the
engine run. A passing row has every net routed, no router DRC violation and no
negative slack at either corner. The partition unit passes with 14 ps of setup
slack at WC, on the path through the allowances to the thread choice that
misses by 16 ps in engine run G.

The rows marked synthesis only were run to the end of the flow's synthesis
with the flat budgets, to check the size of the unit, because the Yosys netlist
does not depend on the budgets. The map table with two threads has 22,611
cells and 1,008 flops. The whole map table gives 44,833 cells in the same step,
so its reduced size is half of it. About 1,000 of the reduced map table's
cells are the output buffers of the constant maps of threads 2 and 3. The
integer and FP free lists with 128 registers have 38,739 and 38,601 cells. They
miss the target of about 25,000 cells and need a smaller size before they are
laid out.

The layouts of this table with run G budgets ran two or three at a time with
two cores each, from a queue, beside builds and simulations of other work at a
load average of 13 to 31 on eight cores. Detailed routing took 4.3 to 5.4 GB
per unit. The queue was stopped before its other units started, so that a CI
run had the machine, and the checkpoint unit was stopped in detailed routing
for it.

The layouts with run I budgets of the recovery, checkpoint and register units,
whose RTL changed after run H, ran three at a time with three cores each,
beside the top-level and unit tests, and took 16 to 23 minutes each, at most
7.3 GB. The six others ran four and then two at a time with two or three
cores each and nothing else beside them, in 5 to 22 minutes each, at most
5.7 GB. With the engine budgets the checkpoint unit's hold repair no longer
stops at the write data of its macros (worst hold at BC 23 ps, to a read
address of a macro).

The layouts with run H budgets ran three at a time with two cores each, from
the same queue, with nothing larger than a lint run beside them, at a load
average of about 5. Each took 15 to 36 minutes, two to three times faster than
the units of the same size under the earlier load, and the issue stage peaked
at 5.1 GB. The queue was stopped before the CI run of the tree. The units not
laid out are left for later runs, and a layout that misses gets its path fixed
in the RTL and one more run.

Check of the layout constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout constraints were read in OpenROAD with the synthesized netlist of
``make synth-ysmt_rob_commit``, the WC and BC libraries of the flow and
``syn/pnr/corners.tcl``, as the final report reads them but without placement,
so with an ideal clock and no wires. The budgets were the fragment of
``u_rob_commit`` from the reduced commit cluster run (Timing checks) and the
flat budgets.

.. table:: ``6_corners.rpt`` of ``ysmt_rob_commit`` before placement

   ================  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
   Budgets           WC setup    WC hold     WC          WC          BC setup    BC hold     BC          BC
                                             recovery    removal                             recovery    removal
   ================  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========
   Cluster fragment  565 ps      45 ps       2516 ps     4 ps        898 ps      4 ps        2507 ps     15 ps
   Flat              115 ps      13 ps       2516 ps     4 ps        1023 ps     4 ps        2507 ps     15 ps
   ================  ==========  ==========  ==========  ==========  ==========  ==========  ==========  ==========

Every worst recovery and removal check runs from ``rst_ni`` to the ``RESETN``
pin of a flop of ``commit_release_o``. With the fragment of engine run H in
``syn/budgets`` the SDC stopped with its error on ``rst_ni``.
``syn/pnr_check.py`` was run on run folders made from this report with the
other reports filled in and no unrouted net. It passed the report as written
and failed on a negative recovery slack at WC, a negative
removal slack at BC, a missing recovery or removal line, a removal line with no
path and a report of setup and hold alone.

Flow check with flat budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before an engine run exists, you can check the flow on a unit with the flat
budgets of ``syn/pnr/flat_budget.sdc``. They follow ``syn/constraints.sdc``.
Every input, ``rst_ni`` among them, arrives 625 ps after the clock edge at the
latest and 32 ps after it at the earliest, and every output leaves 625 ps for
the engine and must hold for 35 ps after the edge.

.. code-block:: sh

   PNR_UNIT=ysmt_wakeup PNR_BUDGET_SDC=$PWD/syn/pnr/flat_budget.sdc make pnr

These budgets hide the paths that cross units, so a result is a check of the
flow and not a figure of the unit in the engine. The runs in the table below
were made with the earlier flat budgets, which had no hold requirement on
outputs and left the reset untimed.

.. table:: Flow check of ``PNR_UNIT=<unit> PNR_BUDGET_SDC=<flat budgets> make pnr``

   ===================  ======  ======  ======  ======  ======  ======  ====  ========  ==========
   Unit                 Cells   Area    WC      WC      BC      BC      DRC   Run time  Result
                                (um^2)  setup   hold    setup   hold          (min)
                                        (ps)    (ps)    (ps)    (ps)
   ===================  ======  ======  ======  ======  ======  ======  ====  ========  ==========
   ``ysmt_wakeup``      1,736   257     1391    16      1655    8       0     42        Pass
   ``ysmt_rob_commit``  2,985   470     88      23      1067    10      0     31        Pass
   ``ysmt_checkpoint``  4,047                                                           Stopped at
                                                                                        CTS
   ===================  ======  ======  ======  ======  ======  ======  ====  ========  ==========

Every net of the wakeup unit and of the commit unit was routed. Each run had
two to four cores on a machine with a load of 20 to 60, so its run time is well
above that of a quiet machine. The commit unit has the least setup slack of the
two at WC (88 ps), with the flat 625 ps budget on its inputs.
The hold repair added 352 buffers after the clock tree, because the flat
budgets let an input change at the clock edge.

The checkpoint run stopped in the hold repair after the clock tree
(RSZ-0060, the repair's buffer limit) with 48 ps of hold violation left at the
write data of the snapshot macros, after 1,286 hold buffers. The macro
library asks for 50 ps of hold on the write data, and with the flat budgets the
snapshot data can leave an input at the clock edge. The engine budgets give the
real earliest arrival of that data, so the run is to be repeated with them
before the macro path is judged.

Load-store unit
---------------

``make synth-lsu`` synthesizes the load-store unit (``ysmt_lsu`` with its
default parameters, read from ``rtl/lsu/ysmt_lsu.f``) flat, with the flow of
the unit runs and the budgets of ``syn/lsu/constraints.sdc``. The outputs of
every LSU unit (the ``u_*_o`` nets) carry the keep attribute, so no logic is
merged across a unit boundary, as in the engine run, and the unit outputs keep
their names in the netlist. The report is written to
``build/syn/lsu/report.txt``, and ``worst_paths.txt`` lists the 50 worst
endpoints with their slack, start and end points and the unit instances that
their paths pass, in order. Those are read from the names of the flops and of
the kept unit outputs on the path, because the other nets of a flat netlist are
unnamed. The run has a limit of one hour (``SYNTH_LSU_LIMIT`` in seconds), and
``make synth`` fails when it was not made or has negative slack.

The budgets stand for the core and the data cache around the LSU. Each
maximum is a fraction of the 3125 ps cycle.

.. table:: Budgets of ``syn/lsu/constraints.sdc``

   ====================================  ============================  ==========================================
   Ports                                 Budget                        Reason
   ====================================  ============================  ==========================================
   Every input except ``clk_i``          Arrives at 30 % (938 ps)      The core and the cache drive the LSU from
                                                                       flops or short cones
   ``dc_read_i``, ``dc_write_i``         Arrive at 50 % (1563 ps)      The cache answers from its tag compare and
                                                                       way select, and gives the read data from
                                                                       its data array, in the response cycle
   Every output except ``dc_read_o``     Leaves by 70 % (output        The core and the cache keep 30 % of the
                                         delay 938 ps)                 cycle for their own logic and setup
   ``dc_read_o``                         Leaves by 30 % (output        The read request is registered at the end
                                         delay 2188 ps)                of A, and the cache starts the tag and
                                                                       data reads of M from it
   ``rst_ni``                            Arrives at 30 % (938 ps),     Released synchronously to ``clk_i`` by a
                                         recovery and removal          reset synchronizer outside the block
                                         checked
   ====================================  ============================  ==========================================

Every input, the cache responses and ``rst_ni`` among them, arrives 32 ps
after the clock edge at the earliest, and every output must hold for 35 ps
after the edge, the minimum delays of ``syn/constraints.sdc`` (Constraints).
The run is timed at both corners with the checks of every synthesis run.

A load that hits therefore has 20 % of the cycle (625 ps) in W from the cache
data to ``load_cpl_o`` and ``load_status_o``, for the byte merge with forwarded
data, the shift and the sign extension or NaN-boxing.

.. table:: Results of ``make synth-lsu``

   ==================================  ============  ============  ============
   Figure                              Run 1         Run 2         Run 3
   ==================================  ============  ============  ============
   Cells                               167,844       174,657       174,577
   Flops                               18,952        19,976        19,976
   Area (um^2)                         21,929        23,183        23,191
   Worst slack, register to register   50 ps         257 ps        211 ps
   Worst slack, input to register      19 ps         116 ps        97 ps
   Worst slack, register to output     -918 ps       537 ps        412 ps
   Worst slack, input to output        106 ps        73 ps         150 ps
   Total negative slack                -84,139 ps    0 ps          0 ps
   Failing endpoints                   125           0             0
   Synthesis run time                  602 s         796 s         878 s
   Timing run time                     84 s          123 s         136 s
   ==================================  ============  ============  ============

Each column is one run of ``make synth-lsu`` on a different design. Every run
had a machine at a load of 20 to 30 on eight cores and peaked at 1.1 to 1.3 GB
in synthesis and under 1 GB in timing.

* Run 1 was made on the design before the store queue kept an age matrix. It
  misses 3.125 ns on the cache write request alone. Every failing endpoint is a
  bit of ``dc_write_o``, and the worst path runs from the store-queue head
  pointers of the allocation unit (``u_alloc/sq_head_q``) through the store
  queue and the drain's pick and merge to the port, with an arrival of
  3106 ps.
* Run 2 has the age matrix of the store queue, from which the drain picks,
  merges and passes fences. It meets 3.125 ns before placement on every path.
* Run 3 adds the merge of only the contiguous committed stores of a word, the
  hold of a careful load until every older load has performed, and the end of
  careful mode when its marker performs. It meets 3.125 ns before placement on
  every path.

In run 3 the worst path runs from the write answer of ``dc_write_i`` through
the drain and the allocation unit into the store-queue entries, with 97 ps of
slack. The path from the read data of ``dc_read_i`` through the byte merge and
the formatting of the load pipeline to ``load_cpl_o`` and ``late_cpl_o`` has
150 ps of slack in the 625 ps that the budgets leave between the cache data and
the completion, and the worst register path (211 ps) runs from
``u_alloc/sq_head_q`` through the store queue into the load queue entries. The
cache write request leaves the flops of the store queue through the drain at
1775 ps, 412 ps before its budget.

Run 4 is the current design, with only wiring in the top, timed at both
corners with the minimum delays and the reset checks (680 s of synthesis,
171 s of timing for both corners, 1,173 MiB at most). It meets 3.125 ns before
placement at both corners.

.. table:: Run 4 of ``make synth-lsu``

   =========================================  ==================  ==================
   Figure                                     SS                  FF
   =========================================  ==================  ==================
   Cells                                      175,775
   Flops                                      19,976
   Area (um^2)                                23,278
   Worst setup slack                          90 ps               367 ps
   Worst setup slack, register to register    327 ps
   Worst setup slack, input to register       105 ps
   Worst setup slack, register to output      396 ps
   Worst hold slack                           13 ps               3 ps
   Worst hold slack, register to register     67 ps               31 ps
   Failing endpoints of the 5,000 worst       0                   0
   Worst recovery slack                       2203 ps             2195 ps
   Worst removal slack                        4 ps, not judged    15 ps
   =========================================  ==================  ==================

The worst setup path runs from the read data of ``dc_read_i`` to
``late_cpl_o``. The worst hold path at FF runs from a flop of the load
pipeline straight to ``dc_read_o``.

The LSU is not laid out yet. ``syn/pnr/config.mk`` is prepared to lay it out
unit by unit: when ``PNR_UNIT`` names a unit of the LSU (``ysmt_lsu_<unit>``,
for example ``ysmt_lsu_load_queue``), the flow reads ``rtl/lsu/ysmt_lsu.f``
and uses no macro, because the queues are flops. No LSU run gives unit budgets
yet, so ``make pnr`` takes the flat budgets of ``syn/pnr/flat_budget.sdc``
(Flow check with flat budgets) for such a unit unless ``PNR_BUDGET_SDC`` names
others. The die use of an LSU unit with many ports has not been set in
``PNR_PIN_LIMITED_USE``.

Limits of the estimates
-----------------------

These are estimates before placement. The clock is ideal with no uncertainty,
there are no wires or wire load, the flops were mapped but not sized, the
output ports carry no load and the inputs are driven ideally. The reset net is
ideal, so recovery and removal are checked against the budgets alone, and no
hold path has been repaired, so a hold figure is that of the mapped netlist. In
the unit runs the ALU buses feed only IQ0. In the engine run they reach the
other queues and rename as well, but still without wires.
