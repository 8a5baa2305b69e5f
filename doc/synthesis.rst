Unit synthesis and timing
=========================

``make synth`` synthesizes five units on their own and times each netlist at
320 MHz (3.125 ns). Every unit is read with ``read_slang -D SYNTHESIS``, mapped
by Yosys and ABC (delay target 3125 ps) onto the ASAP7 RVT slow-corner
libraries, and timed with OpenSTA against ``syn/constraints.sdc``. The run
takes about ten minutes on one thread and does not belong in CI. You can run
one unit with ``bash syn/synth_unit.sh ysmt_dispatch``, and ``make -j2 synth``
runs two units at a time. The results are placed in ``build/syn``, one folder
per unit, and the table below is written to ``build/syn/summary.rst``.

The issue queue is synthesized as IQ0 (24 entries, ALU0 and ALU/BR) inside the
harness ``ysmt_syn_iq0_loop``, which feeds the ALU0 and ALU/BR wakeup buses back
from the queue's own grants. The wakeup and select loop of the schedule chapter
then ends on the queue's ready flops. The free list is the integer one.

Every input except the clock arrives 625 ps after the clock edge, and every
output must be valid 625 ps before the next edge. The reset is not timed,
because it is unbuffered before placement. ``make synth`` fails when a unit
was not run (missing tool, library or a synthesis run over 15 minutes) or has
negative slack.

.. table:: Results of ``make synth``

   ====================  =======  ================  ==================================================
   Unit                  Cells    Worst slack (ps)  Critical path
   ====================  =======  ================  ==================================================
   ``ysmt_issue_queue``  59,782   676               ``poison_mask_i`` to ``select_o``, 1824 ps
   ``ysmt_dispatch``     4,765    821               ``fe_group_i`` to ``r1_int_alloc_o``, 1679 ps
   ``ysmt_free_list``    76,801   868               ``release_i`` to ``thread_regs_q``, 2223 ps
   ``ysmt_rob_commit``   1,831    4                 ``head_i`` to ``log_pop_o``, 2496 ps
   ``ysmt_recovery``     11,177   314               ``cpl_branch_i`` to ``trunc_seq_o``, 2186 ps
   ====================  =======  ================  ==================================================

The path times include the 625 ps input delay. The worst paths of all five
units run from an input, so they depend on the budget of the neighbouring unit
more than on the unit itself.

.. table:: Wakeup and select loop of IQ0

   ====================================  ==========  =========
   Path                                  Arrival     Slack
   ====================================  ==========  =========
   Ready flop to ready flop              1439 ps     1651 ps
   Longest register to register          1526 ps     1565 ps
   ====================================  ==========  =========

The longest register-to-register path runs from the thread bits through select,
the granted poison and the bus to a poison flop.

These are estimates before placement. The clock is ideal with no uncertainty,
there are no wires or wire load, the flops were mapped but not sized, the
output ports carry no load and the inputs are driven ideally, hold time and the
reset recovery checks are not looked at, and only the slow corner is timed. In
the engine the ALU buses also reach the other queues and rename, which adds
fanout buffering to the bus part of the loop.
