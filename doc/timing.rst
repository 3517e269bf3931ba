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
     - 3.75 ns at a top port
     - 30 percent of the period for the switch logic that drives the port
   * - Input delay, minimum
     - 0.3 ns, more at some unit ports
     - Clock-to-output of the driving flop, after its unit's clock tree at a
       unit port (see Minimum input delay)
   * - Input driver
     - ``sg13g2_buf_4``
     -
   * - Output delay, maximum
     - 3.75 ns at a top port
     - 30 percent of the period for the receiving logic
   * - Output delay, minimum
     - 0 ns
     - The receiving flop's own clock-to-output covers its hold time
   * - Output load
     - 20 fF
     -
   * - ``rst_n`` of a top
     - false path
     - Asserted asynchronously and released through ``dmp_reset_sync``
   * - ``rst_n`` of a unit
     - 2.5 ns maximum, 0.3 ns minimum
     - Driven by the synchronizer's last flop, with the flop budget of a
       unit boundary (see Unit boundaries)

The release of the reset is timed by the recovery and removal checks (path
group ``asynchronous``). In ``make synth`` and in the whole design after
placement they run from the synchronizer's flop to every flop that it
resets. In a unit layout they run from the unit's ``rst_n`` port, through the
reset tree that the layout builds, to every reset pin of the unit, so every
unit layout times the release with a real clock tree. The other path groups are
``input`` (from a data input), ``output`` (to an output), ``sram_read`` (from
an SRAM macro) and ``core_clk`` (between flops).

Unit boundaries
~~~~~~~~~~~~~~~

When you lay out one unit (``make pnr PNR_TOP=<unit>``), its ports that are
not ports of ``dmp_top`` face other units. The period is then shared between
the two ends of every boundary, and the share of the far end becomes the
port's external delay. Because the two shares of one boundary add up to one
period, a path that crosses units meets the period in the whole design when
every unit meets its own budgets, even with logic on both sides. The clock
uncertainty is charged on both sides, which leaves 0.25 ns in hand.

.. list-table::
   :header-rows: 1
   :widths: 30 17 17 36

   * - Boundary
     - Driving unit
     - Receiving unit
     - Ports
   * - Driven straight from a flop
     - 2.5 ns (20 percent)
     - 10 ns (80 percent)
     - ``init_units_*`` and the ``init_*_ready`` inputs,
       ``parser_sched_*``, ``parser_regs_overrun``,
       ``regs_sched_cmd_valid``, ``regs_sched_cmd``,
       ``regs_verdict_action``, ``sched_table_token_s0``,
       ``sched_table_init_*``, ``table_rmw_token_s3``,
       ``sup_queue_valid``, ``sup_queue_record``,
       ``verdict_regs_*_count``, ``queue_regs_level``,
       ``queue_regs_drop``, ``queue_regs_drop_count``
   * - Any other
     - 6.25 ns (half)
     - 6.25 ns (half)
     - every other unit port that is not a top port

A port in the first row is given an input delay of 2.5 ns in the receiving
unit and an output delay of 10 ns in the driving unit. The driving layout
therefore checks that the port really comes from a flop, because nothing but
clock-to-output and wire fits in 2.25 ns. A port is added to the first row
only when the RTL of its driver assigns it from a flop, and the layout of
the driver then proves it.

The event queue registers the ALARM and CLEAR records and their valid at its
input, and supervision drives them straight from its S8 and sweeper
registers, so ``sup_queue_*`` is in the first row with no logic at either
end. Before, the records went through the queue's admission logic into the
staging FIFO in the cycle they arrived, under half the period. The register
adds one cycle between a record's raise and its count in ``QUEUE_LEVEL``,
and the record timestamps are still taken at the raise.

The slot scheduler registers its S0 token, together with the host command and
the initialization pass that the match table uses to clear its buckets. Its
slot multiplexer therefore ends at a flop of its own, and the match table
reaches its way SRAM pins from that register through its own logic only. The
register adds one cycle to the verdict latency and to every table command.
Earlier the token was a multiplexer from the parser descriptors and the host
command straight to the match table, which met the budgets only because both
ends of the parser boundary were flops.

Each parser registers its tap and ``tod_ns`` at its input, so the tap ports
drive flops only and the BER walker starts from a register. The register
adds one cycle to the verdict latency, which is now 23 cycles, and the
parser keeps ``tod_ns`` of the tlast cycle as T.

Minimum input delay
~~~~~~~~~~~~~~~~~~~

In a unit layout an input delay counts from the clock at the unit's clock
port, while the capturing flops get the clock through the unit's own tree.
With 0.3 ns, the clock-to-output of a flop clocked at the port, every input
that reaches a flop through little logic needs hold buffers worth nearly the
whole insertion delay, about 2 ns of buffers at the slow corner on a direct
path into the event queue. In the whole design the driving flop also waits
for its clock, behind its own unit's tree. A unit port therefore starts at
0.3 ns plus the earliest insertion delay of its driving unit at the fast
corner, rounded down to 0.1 ns. The figures assume that the top-level tree
brings the clock to every unit at the same time.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Driving unit
     - Insertion delay, fast corner
     - Insertion delay, slow corner
     - Minimum input delay of the ports it drives
   * - ``dmp_supervision``
     - 0.46 to 0.84 ns
     - 0.88 to 1.31 ns
     - 0.7 ns on ``sup_rmw_flag_s6``, ``sup_queue_valid`` and
       ``sup_queue_record``
   * - ``dmp_event_queue``
     - 0.69 to 0.98 ns
     - 1.20 to 1.54 ns
     - 0.9 ns on ``queue_regs_*``

The insertion delays were read after clock tree synthesis, with wires
estimated from placement, in the layouts of ``make pnr
PNR_TOP=dmp_supervision PNR_UTILIZATION=20 PNR_DENSITY=0.45`` and ``make pnr
PNR_TOP=dmp_event_queue``. The earliest sink in both is an SRAM clock pin.
``syn/pnr_report.tcl`` now prints the spread at each corner for the routed
layout. A port of another driving unit keeps 0.3 ns until a layout of that
unit reports its figure, and so do the top ports and the units of the
companion blocks, some of whose ports have the same names. A larger minimum
input delay only relaxes hold, so a layout that met under 0.3 ns still meets.
Hold between units in the whole design is not checked, because the whole
design is not taken through clock tree synthesis.

``tod_ns`` is driven by the counter of the switch's IEEE 1588 clock in the
same clock domain, so its real input delay is well below 3.75 ns. It is
nevertheless held to the common budget. Outside the parsers the RTL does
not register it at the port. The sweeper compare and the head age of the
QUEUE_AGE source use ``tod_ns`` of the current cycle in logic, and so do the
record timestamps. A registered copy would move their decisions a cycle
later and break cycle relations that the specification fixes, such as a
frame at S5 seeing a sweeper ALARM of the same cycle.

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

Measured by ``make synth`` on the full design at 80 MHz, on the RTL with the
registered taps and the registered supervision records (L = 23). The cell
count and the areas are those of the timed netlist, after the buffer trees
are rebuilt.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Cells
     - 102,084, of which 22 SRAM macros
   * - Logic area
     - 1,971,604 um²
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
     - 2.79
     - 4.37
     - 0.37
     - 0.33
   * - ``output``
     - 3.84
     - 4.37
     - 0.29
     - 0.13
   * - ``sram_read``
     - 4.50
     - 9.40
     - 6.38
     - 2.36
   * - ``asynchronous``
     - 11.02
     - 11.73
     - 1.00
     - 0.42
   * - ``core_clk``
     - 4.76
     - 9.12
     - -0.59
     - -0.22

Setup is met at both corners. The tightest paths at the slow corner are
listed below. No path of the slot scheduler is among the five worst of any
group.

.. list-table::
   :header-rows: 1
   :widths: 16 30 40 14

   * - Group
     - Path
     - Logic
     - Slack (ns)
   * - ``input``
     - ``tod_ns`` to the head age of the QUEUE_AGE interrupt source
     - Split subtraction of the head timestamp
     - 2.79
   * - ``output``
     - ``pwdata`` to ``pslverr``
     - APB access checks
     - 3.84
   * - ``sram_read``
     - Deadline macro to ``u_supervision.sweep_read_word_sw2``
     - Macro clock-to-output, no logic
     - 4.50
   * - ``core_clk``
     - Walker ``walker_parser_dst_mac`` to parser ``parser_sched_desc_p2``
     - Bucket hashes of the key
     - 4.76

The taps now end at the parser's input register, so ``tap_tdata`` is no
longer among the tightest input paths. Before the two registers the run had
100,776 cells, 1,921,502 um² of logic and +2.50 ns of worst setup slack, on
``tap_tdata`` into the BER walker.

The negative hold slack of ``core_clk`` is at the data inputs of the SRAM
macros, which need 0.85 ns of hold at the slow corner and 0.33 ns at the
fast corner. It is driven straight from the S3 token register of the match
table, and the hold buffers of the layout flow fix it.

Unit layouts
------------

``make pnr PNR_TOP=<unit>`` takes one unit through the whole layout flow and
then ``syn/pnr_report.tcl`` checks the routed result with parasitics
extracted from it: every signal net has wires, the detailed router reports
no DRC violation, and setup and hold slack are not negative at either
corner. The state stage and supervision are laid out at a core utilization
of 20 percent and a placement density of 0.45 (``PNR_UTILIZATION=20
PNR_DENSITY=0.45``). The match table and the event queue have a floorplan of
their own in ``syn/config.mk`` (see Macro rows of the match table and the
event queue below) and take no options. The slot scheduler has a 500 um
square core, whose edges hold its 3,181 ports at one track of spacing.

Global routing in the platform's set-up keeps only 5 percent of each layer
back, and the first detailed routing of the scheduler and of the event queue
on a clean global route ended its first pass with 12,552 and 20,582
violations, nearly all Metal2 and Metal3 shorts and spacing among the cells'
pin accesses. Both units therefore take ``syn/dmp_fastroute.tcl``, which keeps
a quarter of every layer for the detailed router, and place their cells at a
lower density (0.35 for the scheduler, 0.4 for the event queue band).

The table gives the state of each unit, with slack over both corners and
extracted parasitics where the unit was routed. The command is
``make pnr PNR_TOP=<unit>``, with the two options above for supervision and
for the first two attempts of the match table and the event queue. A first
attempt was laid out under an even split of every boundary, before the flop
row of the budget existed, and a second under the budgets above. The third
attempt of the match table and the event queue has the macro rows, and the
fourth the routing capacity above (event queue) or the clock port on the
east edge (match table). The fifth attempt of the event queue and the last
of supervision have the records registered at the queue's input and
``sup_queue_*`` in the flop row, under the minimum input delay of 0.3 ns.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Unit
     - Attempt
     - Result
   * - ``dmp_frame_parser``
     - earlier
     - Met under the 30 percent budget of that time: every net routed, 0
       DRC, +1.06 ns setup, +0.19 ns hold
   * - ``dmp_frame_parser``
     - 2
     - Met: 5,530 cells, every net routed, 0 DRC, +1.13 ns setup (the
       ``parser_sched_*`` outputs at the slow corner), +0.19 ns hold
   * - ``dmp_frame_parser``
     - 3
     - Met with the tap input register: 5,543 cells after synthesis and
       6,775 without fill, every net routed, 0 DRC, +1.13 ns setup (the
       ``parser_sched_*`` outputs at the slow corner), +0.19 ns hold. The
       tap inputs, which now end at the input register, have +6.63 ns at
       the slow corner. Detailed routing ended with 0 violations after five
       passes (3,300 after the first), and one antenna diode with the
       routing that follows it kept it at 0
   * - ``dmp_slot_scheduler``
     - 1
     - Setup cannot be met. The S0 token is a multiplexer from the parser
       inputs to the output, and the two halves of the period leave it
       nothing (-1.76 ns at the slow corner after floorplan, -3.50 ns after
       timing repair in clock tree synthesis)
   * - ``dmp_slot_scheduler``
     - 2
     - Setup met after clock tree synthesis (+0.002 ns, estimated wires).
       The flow stopped in hold repair at its limit of 3,208 buffers with
       -0.066 ns left, on the 2,512 paths from ``parser_sched_desc_p2`` into
       ``pending_desc_q``
   * - ``dmp_slot_scheduler``
     - 3
     - Not finished. Registered token, 500 um core: +0.99 ns setup and
       +0.20 ns hold after clock tree synthesis with 255 hold buffers. After
       global routing without overflow and its repair, 7,538 cells, +0.88 ns
       setup (the ``sched_table_token_s0`` outputs at the slow corner) and
       +0.20 ns hold. Detailed routing did not end before the deadline
   * - ``dmp_slot_scheduler``
     - 3, resumed
     - Not met. Detailed routing from the same global route left 12,552
       violations after its first pass and 7,688 after its second, nearly all
       Metal2 shorts and spacing among the cells' pin accesses, and was
       stopped in its third pass
   * - ``dmp_slot_scheduler``
     - 4
     - Met: 7,552 cells without fill, every net routed, 0 DRC, +1.01 ns
       setup (the outputs at the slow corner) and +0.20 ns hold. The cells
       are placed at a density of 0.35, and global routing keeps a quarter
       of every layer for the detailed router (``syn/dmp_fastroute.tcl``).
       Detailed routing ended after five passes (6,035 violations after the
       first)
   * - ``dmp_regs``
     - 1
     - -1.70 ns setup after clock tree synthesis from ``init_regs_ready``
       through the access checks to ``regs_units_count_clear`` and
       ``regs_queue_pop``, fixed in the RTL for the second attempt
   * - ``dmp_regs``
     - 2
     - Met: 5,552 cells, every net routed, 0 DRC, +0.15 ns setup (``pwrite``
       to ``regs_units_count_clear`` at the slow corner), +0.19 ns hold
   * - ``dmp_match_table``
     - 1
     - +0.43 ns setup after clock tree synthesis, but global routing stopped
       on congestion (1,358 overflowed routing cells)
   * - ``dmp_match_table``
     - 2
     - Setup met after clock tree synthesis (0.00 ns, estimated wires),
       tightest from the command bucket in ``sched_table_token_s0`` to a
       way SRAM address. Global routing was allowed past congestion
       and the routed result is not judged yet
   * - ``dmp_match_table``
     - 3
     - Not finished. Macro rows on the registered scheduler token: 19,404
       cells, global routing without overflow (Metal3 at 46 percent),
       0.00 ns setup after the repair that follows global routing (the
       ``table_rmw_token_s3`` outputs at the slow corner) and +0.20 ns hold.
       Detailed routing was still in pin access at the deadline
   * - ``dmp_match_table``
     - 4
     - Met: 19,615 cells without fill, every net routed, 0 DRC, +0.59 ns
       setup (the ``table_rmw_token_s3`` outputs at the slow corner) and
       +0.20 ns hold. The clock port is on the east edge beside the output
       flops. Detailed routing ended with 0 violations, and five antenna
       repairs with the routing that follows each kept it at 0
   * - ``dmp_event_queue``
     - 1
     - +0.19 ns setup after clock tree synthesis, but global routing stopped
       on congestion (5,733 overflowed routing cells)
   * - ``dmp_event_queue``
     - 3
     - Not finished. Macro rows: 21,064 cells, global routing without
       overflow (Metal3 at 41 percent), +0.01 ns setup after the repair that
       follows global routing (``sup_queue_valid`` into the staging records
       at the slow corner) and +0.16 ns hold. Detailed routing was stopped
       in pin access, because it could not end before the deadline
   * - ``dmp_event_queue``
     - 3, resumed
     - Not met. Detailed routing from the same global route left 20,582
       violations after its first pass, nearly all Metal2 and Metal3 shorts
       and spacing, and was stopped in its second pass
   * - ``dmp_event_queue``
     - 4
     - Not met, by 0.17 ns of setup. Band at a density of 0.4 and a quarter
       of every layer kept for the detailed router: global routing without
       overflow and +0.09 ns setup after its repair, detailed routing ended
       with 0 violations after five passes and three antenna repairs. With
       extracted parasitics every net is routed, 0 DRC, hold +0.055 ns, but
       the ``input`` group has -0.17 ns at the slow corner (+3.64 ns at the
       fast corner), from ``sup_queue_valid`` into ``stage_record_q``. The
       path has half the period under the unit budget and carries three
       hold buffers of about 2 ns in all, which the minimum input delay
       asks for because it leaves out the clock latency of the driving
       flop (0.97 ns at the capturing flop here)
   * - ``dmp_event_queue``
     - 5
     - Not finished. Records registered at the input: +0.03 ns setup after
       clock tree synthesis, and after global routing without overflow
       (Metal3 at 51 percent) and its repair, +0.03 ns setup on the
       ``queue_regs_head`` outputs at the slow corner with 24 hold buffers
       added. The paths from ``sup_queue_*`` end at the input register and
       are no longer among the tightest. Detailed routing left 13,910
       violations after its first pass and 4,957 after its second, and was
       in its third pass at the time of writing
   * - ``dmp_supervision``
     - 1
     - Not met, laid out for information before the state-stage boundary
       change: every net routed, 0 DRC, but -0.93 ns setup from ``tod_ns``
       through the sweeper compare to ``sup_rmw_flag_s5`` and -0.007 ns
       hold at a deadline SRAM input, both at the slow corner
   * - ``dmp_supervision``
     - on the registered records
     - Not finished. With ``sup_queue_*`` in the flop row, the tightest
       paths after the repair that follows global routing run from
       ``tod_s8`` to the ``sup_queue_record`` outputs, +0.17 ns setup at the
       slow corner, behind 1.29 ns of clock tree. Detailed routing left
       8,114 violations after its first pass and was in its second pass at
       the time of writing
   * - ``dmp_verdict``
     - 1
     - Met: every net routed, 0 DRC, +1.84 ns setup, +0.19 ns hold. The
       routed result, timed again in OpenROAD with its extracted parasitics
       against the budgets above, has +0.75 ns setup (the
       ``verdict_regs_port_count`` outputs at the slow corner, which now
       have 20 percent of the period) and +0.19 ns hold

The match table's ``table_rmw_token_s3`` outputs leave from flops and have
2.25 ns of the period in the unit. With the clock port on the west edge, the
tree reached the output flops at the east edge after 1.5 ns and left these
paths 0.00 ns. The clock port now sits on the east edge
(``syn/dmp_match_table_pins.tcl``), so the outputs take the short end of the
tree, and the input paths, which have most of the period in hand, take the
long end.

The hold paths of the scheduler are an artefact of the unit budget. Its
minimum input delay of 0.3 ns does not include the clock latency of the
parser flops that drive the port, while the capturing flops of the unit get
their latency from the clock tree, so every input that feeds a flop directly
needs a hold buffer (see Minimum input delay). In the whole design both
flops hang on the same tree.
Both scheduler attempts were laid out before the token register, and the
descriptor copy that held the 2,512 hold paths is gone from the RTL since.

Reset release in the unit layouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every attempt in the table above was laid out with ``rst_n`` of the unit as
a false path, so none of them timed the release of the reset. Under the
current constraints (Constraints, ``rst_n`` of a unit) the signed-off units
of Durant-MAP and of the transparent-clock engine were laid out once more,
all from one commit and side by side on one machine. Recovery is the worst
slack of the ``asynchronous`` group at the slow corner and removal the worst
at the fast corner, both with extracted parasitics where the unit was routed.
A unit whose run was ended before sign-off gives its figures after global
routing, with wires estimated, and is not signed off.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Result with ``rst_n`` at the flop budget
   * - ``dmp_frame_parser``
     - Met: 6,796 cells without fill, every net routed, 0 DRC, +1.14 ns setup,
       +0.19 ns hold, recovery +6.77 ns, removal +0.54 ns
   * - ``dmp_slot_scheduler``
     - Met: 7,560 cells without fill, every net routed, 0 DRC, +0.95 ns setup,
       +0.20 ns hold, recovery +8.25 ns, removal +0.35 ns
   * - ``dmp_match_table``
     - Not finished. After global routing +0.14 ns setup (the
       ``table_rmw_token_s3`` outputs), +0.20 ns hold, recovery +8.06 ns,
       removal +0.52 ns. Detailed routing left 20,858 violations after its
       first pass and was ended in its second
   * - ``dmp_event_queue``
     - Not finished. After global routing +0.05 ns setup (the
       ``queue_regs_level`` outputs), +0.20 ns hold, recovery +6.13 ns, removal
       +0.52 ns. Detailed routing left 12,606 violations after its first pass
       and was ended in its second
   * - ``dmp_state_rmw``
     - Not finished. After global routing +0.96 ns setup, +0.20 ns hold,
       recovery +7.09 ns, removal +0.47 ns. Detailed routing reached 0
       violations, and the run was ended in the routing that follows antenna
       repair
   * - ``dmp_supervision``
     - Not finished. After global routing +0.25 ns setup (``tod_s8`` to
       ``sup_queue_record``), +0.20 ns hold, recovery +5.78 ns, removal +0.35
       ns. Detailed routing left 3,606 violations after its third pass and was
       ended in its fourth
   * - ``dmp_verdict``
     - Met: 12,269 cells without fill, every net routed, 0 DRC, +0.77 ns setup,
       +0.17 ns hold, recovery +6.09 ns, removal +0.50 ns
   * - ``dmp_regs``
     - Not finished. After global routing +0.40 ns setup (``psel`` to
       ``regs_units_count_clear``), +0.20 ns hold, recovery +6.30 ns, removal
       +0.45 ns. Detailed routing left 3,682 violations after its third pass
       and was ended in its fourth
   * - ``dmp_tc_rx_stamp``
     - Met: 2,272 cells without fill, every net routed, 0 DRC, +3.41 ns setup,
       +0.19 ns hold, recovery +8.20 ns, removal +0.33 ns
   * - ``dmp_tc_step_detect``
     - Met: 1,752 cells without fill, every net routed, 0 DRC, +2.98 ns setup,
       +0.19 ns hold, recovery +9.72 ns, removal +0.28 ns
   * - ``dmp_tc_corrector``
     - Met: 10,138 cells without fill, every net routed, 0 DRC, +1.69 ns setup,
       +0.17 ns hold, recovery +6.29 ns, removal +0.48 ns

Macro rows of the match table and the event queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each SRAM macro of these units has every pin on one long edge, on Metal2:
64 ``A_DIN``, 64 ``A_BM``, 64 ``A_DOUT``, the address and controls, and 141
BIST pins that are tied off. The macros block Metal1 to Metal4, so only the
horizontal Metal5 crosses them. Left to the flow's macro placer, both units
stacked their macros in columns of 20 percent utilization with 40 um
channels between them, the two 20 um halos. No cell can sit in such a
channel, and a channel that two pin edges face must carry about 700 nets
sideways out to the logic.

The congestion was found by taking each unit through clock tree synthesis
as the flow placed it (``make pnr PNR_TOP=<unit> PNR_UTILIZATION=20
PNR_DENSITY=0.45``) and routing the result globally with ten congestion
iterations and the router allowed past congestion, so that the report lists
every overflowed routing cell with its nets.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Unit
     - Where the overflow is
     - Nets
   * - ``dmp_match_table``
     - 2,347 overflowed cells, of which 589 in the two middle channels of
       the macro columns (y 465 to 505 um) and 1,678 over the four macros
       whose pin edges face those channels (``g_way[1]`` tiles 0, 1 and 2
       and ``g_way[0]`` tile 2)
     - Of the 1,049 nets through overflowed cells, 446 are tie-low nets of
       ``A_BIST_*`` and unused ``A_DIN`` and ``A_BM`` bits, 141 are
       ``A_DOUT`` read data, and about 190 are the buffer trees of the entry
       write data, the write masks and the addresses
   * - ``dmp_event_queue``
     - 3,926 overflowed cells, all in or beside one column of the four
       512x64 bank macros at the west edge: 468 in the channel above bank 3
       (y 465 to 505 um) and 3,456 over the macros of banks 2 and 3, most of
       them on the vertical layers
     - Of 540 nets, about 190 are tie nets (``A_BIST_*`` low and the all-ones
       ``A_BM`` high), 80 are ``A_DOUT`` read data and about 110 are the
       buffer trees of the bank write data

The fix is the floorplan, not the utilization. Each unit now places one row
of macros below and one row above a single logic band, mirrored so that
every pin edge faces the band, with 20 um between neighbouring macros and
no macro beside another's pin edge (``syn/dmp_match_table_macros.tcl`` and
``syn/dmp_event_queue_macros.tcl``). The way 0 and way 1 tiles of one bit
range of the match table sit opposite each other, because they share the
write data and masks. The ports are kept on the band's edges toward the
unit's neighbours in ``dmp_top`` (``syn/dmp_match_table_pins.tcl``,
``syn/dmp_event_queue_pins.tcl``). The scheduler token enters the match
table from the west and the state stage token leaves to the east. The event
queue takes supervision records on the east and faces the register block on
the west. ``syn/config.mk`` sets the die of each unit, which is smaller than
the 20 percent die before. The event queue cuts its rows back to the whole
macro halo (``syn/dmp_macro_rows_tapcell.tcl``), because the power grid
found no stripe for a row left in the gap between two banks.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Unit
     - Die
     - Macro rows
     - Logic band
   * - ``dmp_match_table``
     - 2,475 x 985 um (2.44 mm²)
     - 3 x 512x64 below and above
     - 479 um high
   * - ``dmp_event_queue``
     - 2,185 x 924 um (2.02 mm²)
     - banks 0 and 1 below, 2 and 3 above, each a 512x64 and a 512x16
     - 419 um high

Transparent-clock units
~~~~~~~~~~~~~~~~~~~~~~~

The units of ``dmp_tc_top`` are laid out with the same target and the same
budgets (``make pnr PNR_TOP=dmp_tc_<unit>``). No transparent-clock port is in
the flop row. ``queue_regs_level`` and ``queue_regs_drop`` carry the names of
two Durant-MAP ports of the row, so the capture queue and the register block
give them the flop split as well, and the queue drives both straight from a
flop. The corrector's stream ports face the switch in the engine, but in the
unit they are named ``in_*`` and ``out_*``, so the unit holds them to the
half split, which is stricter than the engine needs.

The corrector has no macro and takes the default floorplan (40 percent core
utilization, placement density 0.6). Its 1,123 ports fill 39 percent of the
pin slots around its 600 um core at the default spacing, so its pins are not
crowded.

The capture queue keeps its records in three two-port 1024x32 macros and one
1024x16 macro (``u_record_ram.u_tiles``), which have every pin on one long
edge like the macros above. It takes the same rows: tiles 0 and 1 below the
band, tile 2 and the 16-bit tile above it, every pin edge facing the band
(``syn/dmp_tc_capture_queue_macros.tcl``). Its 1,804 ports are on the band's
two sides at one track of spacing (``syn/dmp_tc_capture_queue_pins.tcl``).
The records of the eight receive stampers enter on the west side. The
records of the eight correctors, the register block's ports and the clock
are on the east side, so the tree reaches the level and drop flops first.
The band is placed at a density of 0.4, and global routing keeps a quarter of
every layer (``syn/dmp_fastroute.tcl``).

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Unit
     - Die
     - Macro rows
     - Logic band
   * - ``dmp_tc_capture_queue``
     - 1,472 x 1,499 um (2.21 mm²)
     - two 1024x32 below, a 1024x32 and the 1024x16 above
     - 603 um high

Every one of the 1,664 record inputs of the queue feeds a holding flop
straight from its port. The minimum input delay of 0.3 ns leaves out the
clock latency of the driving flop, while the holding flops are 0.7 to 1.1 ns
down the unit's clock tree, so nearly every input needs a hold buffer. The
first attempt stopped in hold repair after clock tree synthesis at the
flow's limit of a fifth of the instances, with 2,523 buffers inserted and
-0.175 ns of hold slack left. ``syn/dmp_hold_repair.tcl`` raises that limit to half the
instances for the repair after clock tree synthesis and after global routing.
In the engine the stampers, the correctors and the queue hang on one tree,
so these buffers are an artefact of the unit budget, as for the scheduler.

The table gives the state of each unit with slack over both corners and
extracted parasitics where it was routed. The command is ``make pnr
PNR_TOP=<unit>``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Unit
     - Attempt
     - Result
   * - ``dmp_tc_corrector``
     - 1
     - Met: 10,137 cells without fill, every net routed, 0 DRC, +1.88 ns
       setup (``in_tvalid`` into the correction arithmetic at the slow
       corner) and +0.19 ns hold. Clock tree synthesis inserted 410 hold
       buffers. Detailed routing ended after five passes (4,622 violations
       after the first)
   * - ``dmp_tc_capture_queue``
     - 1
     - Not met. Stopped in hold repair after clock tree synthesis at the
       flow's buffer limit (2,523 inserted) with -0.175 ns of hold slack
       left, on the record inputs into the holding flops. Setup after placement
       was +1.58 ns (estimated wires, ideal clock)
   * - ``dmp_tc_capture_queue``
     - 2
     - Not met, by one DRC violation. Hold repair limit raised: 2,806 hold
       buffers after clock tree synthesis and 259 after global routing,
       16,205 cells before fill, global routing without overflow (Metal3 at
       52 percent), +0.37 ns setup (the ``queue_regs_level`` outputs at the
       slow corner) and +0.18 ns hold after the repair that follows global
       routing. Detailed routing left 5,907 violations after its first pass
       and 10 after its fourth, and from its seventh pass one Metal3 spacing
       fault between the ``clk`` pin and the neighbouring record pin on the
       east edge. It was stopped in its seventeenth pass, so there are no
       figures with extracted parasitics

The clock tree gives the ``clk`` net from the port to the root buffer a
non-default rule that doubles its spacing to 0.42 um, and the pins of the
queue are one track apart, 0.28 um between neighbours. The router cannot move a pin, so
the fault stays. Giving ``clk`` a stretch of the east edge of its own, a few
tracks clear of the record pins, would remove it. This has not been run.

Whole design after placement
----------------------------

The whole design is too large to route in the layout flow, but it can be
placed. Placement puts every boundary in its real distance and checks the
budgets above against real paths, with logic on both sides. There is no
clock tree, so hold is not checked. Two stages can be timed:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - What is timed
   * - ``make pnr PNR_TOP=dmp_top PNR_STAGE=3_3_place_gp``
     - Synthesis, floorplan, macro placement and timing-driven global
       placement. Gate sizes are still those of synthesis, because the flow
       repairs the design only in the steps that follow.
   * - ``make pnr PNR_TOP=dmp_top PNR_STAGE=place_repair_timing``
     - The same placement, taken on through the flow's resizing
       (``repair_design``), detailed placement and its setup repair after
       placement (``repair_timing``)

In both cases ``syn/place_report.tcl`` times the result with parasitics
estimated from the placement. The report gives the worst setup slack of each
path group at both corners. It then sorts every flop and SRAM macro into its
unit instance by the first level of its flattened name, finds the worst path
from each unit into every other unit at each corner, and lists the unit pairs
by their worst slack. A cell inside a generate block is named by the block
and the instance in it (``g_port[0].u_rx_stamp``), because one block can hold
several units. The target fails on any negative setup slack.

The figures below are from the RTL with the registered taps and the
registered supervision records (L = 23). The whole design was synthesized,
placed and repaired in one run of ``make pnr PNR_TOP=dmp_top
PNR_STAGE=place_repair_timing``, and the global placement of that same run was
then timed by the report of ``PNR_STAGE=3_3_place_gp``. The machine was shared
with several layouts, and global placement took about 35 minutes of the run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Value
   * - Die, core utilization
     - 14.68 mm² floorplan, 36 percent used by cells and macros
   * - Cells after detailed placement
     - 119,945
   * - Flops and SRAM macros sorted into units
     - 19,672 in 18 unit instances

.. list-table:: Worst setup slack in ns
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Group
     - Global placement, slow
     - Global placement, fast
     - After repair, slow
     - After repair, fast
   * - ``input``
     - -0.72
     - 3.27
     - -0.02
     - 3.26
   * - ``output``
     - 1.45
     - 3.27
     - 1.43
     - 3.26
   * - ``sram_read``
     - 2.44
     - 8.31
     - 2.26
     - 8.30
   * - ``asynchronous``
     - 2.98
     - 8.30
     - 3.01
     - 8.30
   * - ``core_clk``
     - 0.44
     - 6.96
     - 0.88
     - 7.42

Every one of the 73 unit pairs that have a path meets setup at both corners
at both stages. The tightest pair is the event queue's level and head into
the register block's read data, at +0.57 ns after global placement and
+1.40 ns after repair. The tap inputs now end at the parsers' input
registers and are no longer among the worst paths.

Both stages miss on one ``input`` path, from ``tod_ns`` into the sweeper's
deadline compare in supervision (``sweep_overdue_sw2``, a 46-bit difference of
``tod_ns``, the stored deadline and the grace), and on to ``sweep_raise_sw3``
and ``sup_rmw_flag_s6``. ``tod_ns`` drives the parsers, supervision and the
register block across the whole die, so the path starts with about 1 ns of
placement buffers before its twenty levels of compare and flag logic. After
repair it has -0.02 ns. Without wires, in ``make synth``, no input path has
less than +2.79 ns. The fix belongs in the RTL and is described in the
known issues.

Synthesis drops the instance path of some flops in each parser's walker, so
the report lists them under ``(top)``, and those pairs are paths inside one
parser.

HSR/PRP engine layout
---------------------

The HSR/PRP engine is small enough to be laid out whole, with every port of
``dmp_hsr_top`` under the switch budget of 30 percent. Its six
``RM_IHPSG13_1P_1024x64`` table macros (784.48 x 336.46 um each, 1.58 mm²
together) have the same pin edge as the macros of the match table, with
every signal pin on one long edge on Metal2.

Floorplan
~~~~~~~~~

You lay the engine out with ``make pnr PNR_TOP=dmp_hsr_top``, which takes
no options. ``syn/config.mk`` gives the engine its own die and takes three
files:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``syn/dmp_hsr_top_macros.tcl``
     - Tiles 0 to 2 of the table RAM in one row below the logic band,
       mirrored (``MX``), and tiles 3 to 5 in one row above it (``R0``), so
       that every pin edge faces the band. Neighbouring macros are 20 um
       apart, and each tile sits opposite the tile three above or below it.
   * - ``syn/dmp_hsr_top_pins.tcl``
     - The taps, ``clk``, ``rst_n``, ``ready``, ``irq`` and APB on the west
       edge of the band, beside the parsers and the register block, and
       every ``verdict_*`` output on the east edge
   * - ``syn/dmp_macro_rows_tapcell.tcl``
     - Rows cut back to the whole 20 um macro halo, so that no row is left
       without a power stripe
   * - ``syn/dmp_fastroute.tcl``
     - A quarter of every routing layer kept for the detailed router

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Value
   * - Die
     - 2,475 x 1,530 um (3.79 mm²), core 20 um inside it
   * - Logic band
     - 192 rows from y 400.68 to 1126.44 um, 726 x 2,435 um (1.77 mm²)
   * - Placement density
     - 0.4
   * - Cells after global routing
     - 0.54 mm², 31 percent of the band (59 percent of the core with the
       macros)

The band is sized so that the cells fill about 30 percent of it at the
density of 0.4 that routed the event queue's band without a violation. A
lower band would crowd the cells. A higher one would lengthen the clock
tree, which already reaches the flops about 1.5 ns after the clock port at
the slow corner, and so lengthen the hold buffers at the inputs.

The power grid of ``syn/pdn.tcl`` covers every macro. Its default macro grid
lays Metal5 stripes at a pitch of 15 um over each macro and joins them to the
Metal4 pins of ``VDD!``, ``VDDARRAY!`` and ``VSS!``, and to the TopMetal1
stripes of the core grid. The floorplan step inserts one such grid for each
of the six tiles. The ``VDD!`` pins cover only the 39 um of a macro next to
its pin edge, and at least two stripes cross them.

The two earlier attempts, with the flow's macro placer at 25 percent core
utilization and a density of 0.5, routed globally without overflow and then
left tens of thousands of Metal2 shorts and spacing faults in detailed
routing (37,209 after the first pass of the first attempt). The match table
and the event queue also failed with the flow's macro placer, and this
floorplan carries over what routed them.

Results
~~~~~~~

Earlier attempts 1 and 2 are described above. Attempt 3 is the first on the
macro rows.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Attempt
     - Result
   * - 3
     - Not finished. 32,520 cells after global routing, with 718 hold
       buffers inserted. Global routing without overflow (Metal3 at 41 percent,
       Metal2 at 21 percent, Metal4 at 1 percent), +0.44 ns setup and
       +0.20 ns hold after its repair (estimated wires). Detailed routing
       left 18,639 violations after its first pass, nearly all Metal2
       spacing faults and shorts, then 7,396, 6,387 and 389, and ended with
       0 after its fifth pass. Antenna repair, extraction and the sign-off
       check were not reached, because the run was ended in antenna
       repair before it wrote its routed result

The tightest path is the APB error response, from ``pwdata`` through the
access checks to ``pslverr``. It has 4.75 ns between the two switch budgets
and carries about 1.75 ns of hold buffers at the slow corner, because the
clock reaches the register flops that ``pwdata`` also feeds about 1.5 ns
after the clock port, while the port's minimum input delay is 0.3 ns. It had +0.09 ns setup after clock tree
synthesis and +0.44 ns after the repair that follows global routing.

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
   * - ``rtl/dmp_regs.sv``
     - ``regs_units_count_clear`` and ``regs_queue_pop`` are decoded from
       ``psel``, ``penable``, ``pwrite`` and the registered select alone.
       No access check can refuse a write to CTRL or QUEUE_POP, so the
       strobes are unchanged, but ``init_regs_ready`` and the command checks
       left their path. The unit layout went from -1.70 ns to +0.15 ns.
   * - ``syn/constraint.sdc``
     - Boundaries driven straight from a flop give the driving unit 20
       percent of the period, which let the slot scheduler pass its S0
       multiplexer through in one cycle.
   * - ``rtl/dmp_slot_scheduler.sv``
     - The S0 token, the host command and the table's initialization pass
       leave the scheduler from one register, and the waiting descriptors
       are read from the parsers instead of a 2,512-flop copy. L grows from
       21 to 22 cycles.
   * - ``rtl/dmp_frame_parser.sv``
     - Every tap signal, ``tod_ns`` and the ready level are registered at the
       parser's input, so no tap port drives logic and the BER walker starts
       from a flop. The registered valid bit is reset. L grows from 22 to 23
       cycles.

   * - ``rtl/dmp_event_queue.sv``
     - The ALARM and CLEAR records and their valid are registered at the
       queue's input, so the boundary from supervision is flop to flop. A
       record is counted one cycle later than before.

``make synth`` meets setup. The whole design misses setup by 0.02 ns after
placement and the flow's repair, on ``tod_ns`` into the sweeper's deadline
compare (see Whole design after placement).

Transparent-clock engine
------------------------

The transparent-clock engine (``dmp_tc_top``) runs on the same clock and is
timed at the same corners with the same ``syn/constraint.sdc``. Its ports
toward the switch (the receive taps with ``rx_offset``, ``tod_ns``, the
transmit streams with ``tx_out_offset``, the stamps, APB4 and ``irq``) have
the switch budget of 30 percent. Every boundary between its units is split in
half, except ``queue_regs_level`` and ``queue_regs_drop``. These carry the
names of the flop row in Unit boundaries, and the capture queue assigns them
from its own level and drop flops, so they are split 20 and 80 percent like
the rest of that row.

Synthesis
~~~~~~~~~

Measured by ``make synth SYNTH_TOP=dmp_tc_top`` on the RTL with the register
fixes (``irq`` and the capture pop) and the corrector's counter events
computed as named signals. The run took 9 minutes 40 seconds.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Cells
     - 95,464, of which 4 SRAM macros
   * - Flops
     - 17,789
   * - Logic area
     - 1,855,340 um²
   * - Macro area
     - 947,656 um²

.. list-table:: Worst slack in ns
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Group
     - Setup, slow
     - Setup, fast
     - Hold, slow
     - Hold, fast
   * - ``input``
     - 3.45
     - 4.38
     - 0.37
     - 0.33
   * - ``output``
     - 3.88
     - 4.38
     - 0.29
     - 0.13
   * - ``sram_read``
     - 4.28
     - 9.30
     - 7.32
     - 2.71
   * - ``asynchronous``
     - 10.77
     - 11.63
     - 1.24
     - 0.52
   * - ``core_clk``
     - 6.55
     - 9.84
     - -0.40
     - -0.15

The tightest input path runs from ``rx_offset`` of port 0 into the stamper's
``frame_delay_q``, the sum of the receive latency and the delimiter offset.
Between flops it runs from the corrector's ``frame_sideband_q`` into
``linked_low_q`` of the correction stage. The negative hold slack is at the
address inputs of the capture queue's SRAM macros, driven straight from
``write_address_q``, and the hold buffers of the layout flow fix it.

Unit layouts
~~~~~~~~~~~~

``make pnr PNR_TOP=<unit>`` lays out a unit of the engine as it does a unit
of Durant-MAP, and ``syn/pnr_report.tcl`` judges the routed result with
extracted parasitics. The receive stamper, the register block and the step
detector are listed here. The corrector and the capture queue are laid out
separately.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Unit
     - Attempt
     - Result
   * - ``dmp_tc_rx_stamp``
     - 1
     - Met: 2,282 cells, every net routed, 0 DRC, +3.32 ns setup
       (``regs_units_rx_latency`` into ``frame_delay_q`` at the slow
       corner), +0.19 ns hold (fast corner)
   * - ``dmp_tc_step_detect``
     - 1
     - Met: 1,752 cells, every net routed, 0 DRC, +2.98 ns setup
       (``regs_step_max`` into ``step_units_epoch_q`` at the slow corner),
       +0.19 ns hold (fast corner)
   * - ``dmp_tc_regs``
     - 1
     - Not finished. 12,656 cells, global routing without overflow and
       +0.06 ns setup after its repair, from ``psel`` through a 0.58 ns hold
       buffer and the access checks to ``regs_queue_pop``. Detailed routing
       left 11,573 violations after its first pass and 5,324 after its
       second, nearly all Metal2 shorts and spacing, and still had 5,343
       halfway through its third pass at the time of writing
   * - ``dmp_tc_regs``
     - 2
     - Not met. Density of 0.45, a quarter of every layer kept for the
       detailed router and a setup margin of 0.3 ns: no hold buffer on
       ``psel``, but the spread cells lengthened the wires, and global
       routing ended without overflow at -0.14 ns setup from ``pstrb[3]``
       through the partial-write check to ``regs_queue_pop``, which the
       repair could not remove. Detailed routing left 8,323 violations
       after its first pass and was still running at the time of writing

The path from the APB4 inputs through the access checks to
``regs_queue_pop`` is combinational and has only 2.25 ns in the register
block, because APB4 takes 30 percent of the period and the capture queue
half of it. In the first layout the pins of ``psel`` and ``pstrb`` sit on
the east edge and ``regs_queue_pop`` on the north edge, 250 to 300 um apart
along each axis, and hold repair put a 0.58 ns buffer on ``psel`` for the
flops that capture the access. The second layout
(``syn/config.mk``) keeps that buffer off the path with a setup margin of
0.3 ns and gives the detailed router more room, but the lower density cost
more than the buffer saved. The path can be shortened in the RTL by
capturing the partial-write check and the write flag with the select in the
setup phase, when APB4 already holds ``pstrb``, ``pwrite`` and ``pwdata``
stable. The strobe would then be ``psel`` and ``penable`` with registered
terms, in the same access cycle. The same change takes the check off the
write strobes that miss after global placement of the whole engine.

Whole engine after placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole engine, 106,654 cells and 4 SRAM macros after resizing, is placed
as Durant-MAP is, with ``make pnr PNR_TOP=dmp_tc_top PNR_STAGE=3_3_place_gp``
and ``make pnr PNR_TOP=dmp_tc_top PNR_STAGE=place_repair_timing``. The
floorplan has a 9.05 mm² die, 32 percent used by cells and macros. Each
stage was run on its own with two threads, and the second took about 1 hour
45 minutes with its synthesis on a loaded machine.

.. list-table:: Worst setup slack in ns
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Group
     - Global placement, slow
     - Global placement, fast
     - After repair, slow
     - After repair, fast
   * - ``input``
     - -0.09
     - 2.98
     - 0.66
     - 3.00
   * - ``output``
     - 0.69
     - 2.98
     - 0.87
     - 3.00
   * - ``sram_read``
     - 2.52
     - 8.41
     - 2.38
     - 8.37
   * - ``asynchronous``
     - 2.61
     - 7.94
     - 2.57
     - 7.95
   * - ``core_clk``
     - 3.32
     - 8.22
     - 3.34
     - 8.22

The report sorts the 17,797 flops and SRAM macros into 20 units, the stamper
and the corrector of each port apart. Every one of the 79 unit pairs that have
a path meets setup at both corners at both stages. The tightest is the reset
release from ``u_reset_sync`` into the correctors, a recovery check (+2.61 ns
after global placement, +2.57 ns after repair). Next come the receive
latencies from ``u_regs`` into the stampers' ``frame_delay_q`` (+4.89 ns and
+4.91 ns).

The global placement alone misses setup by 0.09 ns at the slow corner on
the write strobes of the register block. The worst path runs from
``pstrb[0]`` through 9 logic gates, the input buffer and 3 placement buffers
to ``u_regs.regs_units_port_config[161]``. At synthesis sizes a ``nand4_1``
in the strobe check drives 0.15 pF with a 2.7 ns slew, and two gates of the
write-enable tree take 1.3 and 1.6 ns. The resizing and setup repair that
follow bring the ``input`` group to +0.66 ns, where the worst path runs from
``tod_ns[3]`` into ``u_step_detect.step_units_epoch_q[1]``.
