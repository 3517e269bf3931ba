Timing
======

Durant-MAP runs on one clock, ``clk``, at 80 MHz (12.5 ns). Every port other
than ``clk`` and ``rst_n`` is synchronous to it, and every SRAM read has a
cycle of its own with its data registered before any logic. The timing target
is setup and hold met at 80 MHz at both corners of IHP SG13G2.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Corner
     - Standard cells
     - SRAM macros
   * - slow
     - ``sg13g2_stdcell_slow_1p08V_125C``
     - ``*_slow_1p08V_125C``
   * - fast
     - ``sg13g2_stdcell_fast_1p32V_m40C``
     - ``*_fast_1p32V_m55C``

Constraints
-----------

The constraints are in ``syn/constraint.sdc``, which both ``make synth`` and
``make pnr`` read.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Constraint
     - Value
     - Reason
   * - Clock period
     - 12.5 ns
     - 80 MHz core clock
   * - Setup uncertainty
     - 0.25 ns
     - Clock jitter and skew before the clock tree exists
   * - Input delay, maximum
     - 3.75 ns
     - 30 percent of the period for the switch logic that drives the port
   * - Input delay, minimum
     - 0.3 ns
     - Clock-to-output of the driving flop
   * - Input driver
     - ``sg13g2_buf_4``
     -
   * - Output delay, maximum
     - 3.75 ns
     - 30 percent of the period for the receiving logic
   * - Output delay, minimum
     - 0 ns
     - The receiving flop's own clock-to-output covers its hold time
   * - Output load
     - 20 fF
     -
   * - ``rst_n``
     - false path
     - Asserted asynchronously and released through ``dmp_reset_sync``

The release of the reset from the synchronizer is timed by the recovery and
removal checks (path group ``asynchronous``). The other path groups are
``input`` (from a data input), ``output`` (to an output), ``sram_read`` (from
an SRAM macro) and ``core_clk`` (between flops).

``tod_ns`` is driven by the counter of the switch's IEEE 1588 clock in the
same clock domain, so its real input delay is well below 3.75 ns. It is
nevertheless held to the common budget, and it meets it, so the RTL does not
register it at the port. For T and the record timestamps a registered copy
would only be captured a cycle later. The sweeper compare and the head age of
the QUEUE_AGE source, however, use ``tod_ns`` of the current cycle in logic.
A registered copy would move their decisions a cycle later and break cycle
relations that the specification fixes, such as a frame at S5 seeing a
sweeper ALARM of the same cycle.

Running
-------

``make synth`` needs ``FLOW_HOME`` (OpenROAD-flow-scripts) and ``PDK_ROOT``
(with ``ihp-sg13g2``). It takes about six minutes and writes
``build/synth/``.

#. The synthesis step of the layout flow synthesizes ``dmp_top`` at full size
   from ``syn/config.mk``, with ``-DDMP_SRAM_MACROS``, so the RAM wrappers
   instantiate the SRAM macros. ``make pnr`` runs the same step, so both
   targets start from the same netlist. Adders are mapped as Kogge-Stone
   prefix trees (``SYNTH_ARGS = -noabc`` with the flow's own carry
   lookahead map), and abc maps the logic against the clock period.
#. OpenROAD reads the netlist, removes the buffers that abc inserted, and
   rebuilds the buffer trees for the Liberty fanout, slew and capacitance
   limits with ``repair_design -pre_placement``. abc buffers a large fanout
   with chains of up to 65 buffers, which the layout flow discards as well,
   and they would otherwise dominate every path.
#. OpenSTA in OpenROAD reports the area and the slack of each path group at
   each corner. The target fails when any setup slack is negative.

The netlist is timed without wires, so the layout adds wire delay to every
path. Hold slack is reported but not judged, because the layout flow inserts
hold buffers after clock tree synthesis (``HOLD_SLACK_MARGIN = 0.2``).

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File in ``build/synth/``
     - Contents
   * - ``synth.log``, ``sta.log``
     - Logs of the flow synthesis and of the timing run
   * - ``area.rpt``
     - Cell count and area of the timed netlist
   * - ``setup_slow.rpt``, ``setup_fast.rpt``
     - Five worst setup paths of each group
   * - ``hold_slow.rpt``, ``hold_fast.rpt``
     - Five worst hold paths of each group
   * - ``slack_max_*.rpt``, ``slack_min_*.rpt``
     - Worst slack of each group at each corner
   * - ``drv.rpt``
     - Slew, capacitance and fanout violations

Results
-------

Measured by ``make synth`` on the full design at 80 MHz. The cell count and
the areas are those of the timed netlist, after the buffer trees are rebuilt.
The flow's netlist holds 203,601 cells, of which 112,060 are
``sg13g2_buf_1`` cells inserted by abc.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Cells
     - 105,765, of which 22 SRAM macros
   * - Logic area
     - 2,044,087 um²
   * - Macro area
     - 3,238,840 um²

.. list-table:: Worst slack in ns
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Group
     - Setup, slow
     - Setup, fast
     - Hold, slow
     - Hold, fast
   * - ``input``
     - 2.65
     - 4.29
     - 0.37
     - 0.33
   * - ``output``
     - 3.66
     - 4.29
     - 0.29
     - 0.13
   * - ``sram_read``
     - 4.48
     - 9.39
     - 6.38
     - 2.36
   * - ``asynchronous``
     - 11.00
     - 11.72
     - 1.01
     - 0.42
   * - ``core_clk``
     - 4.16
     - 8.87
     - -0.59
     - -0.22

Setup is met at both corners. The tightest paths at the slow corner are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 30 40 14

   * - Group
     - Path
     - Logic
     - Slack (ns)
   * - ``input``
     - ``tod_ns`` to ``u_regs.u_irq.age_high_q``
     - Head age subtract of the QUEUE_AGE interrupt source
     - 2.65
   * - ``input``
     - ``tod_ns`` to ``u_state_rmw.state_next_s6``
     - Sweeper deadline compare, flag view ``sup_rmw_flag_s5``, S5 decision
     - 3.42
   * - ``output``
     - ``pwdata`` to ``pslverr``
     - APB write check
     - 3.66
   * - ``core_clk``
     - Walker ``walker_parser_tal_ms`` to parser ``tal_low_q``
     - TAL conversion from ms to ns by shift and add
     - 4.16
   * - ``sram_read``
     - Deadline macro to ``u_supervision.sweep_word_sw2``
     - Macro clock-to-output, no logic
     - 4.48

The negative hold slack of ``core_clk`` is at the data inputs of the SRAM
macros, which need 0.85 ns of hold at the slow corner and 0.33 ns at the
fast corner. It is driven straight from the S3 token register of the match
table, and the hold buffers of the layout flow fix it.

Fixes
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Change
   * - ``syn/synth.sh``
     - Synthesis runs the layout flow's own step. The earlier recipe
       (``synth`` followed by abc) built ripple-carry adders, which gave
       -2.66 ns on a 64-bit ``tod_ns`` subtract.
   * - ``syn/constraint.sdc``
     - The period is set by ``set clk_period``, the line from which the flow
       takes the delay target of abc. Before, the flow found no period and
       gave abc a target of 0.
   * - ``syn/sta.tcl``
     - The abc buffers are replaced by buffer trees before timing, and the
       reset release is timed instead of being left out.
   * - ``rtl/dmp_regs_irq.sv``
     - The head age is subtracted as two 32-bit halves, and the borrow of the
       low half is applied in the limit compare. The QUEUE_AGE source is
       unchanged, and the input slack rose from 1.84 ns to 2.65 ns.

No setup path fails, so no path remains open after the two attempts.
