Transparent-clock design review
===============================

The plan of the transparent-clock engine was reviewed before design work by a
reviewer who had no part in it and who had only the requirements and the
plan. The reviewer recomputed the delay-line depth (6 or 7 beats with both
tags, inside the 8-beat line), the capture drain (one record per source in at
least 29 cycles against a 16-cycle visit), the 64-bit add with saturation at
80 MHz and the record size (104 bits) and found them sound, as were the
one-step E2E and P2P corrections, the two-step case and the saturation value.
The faults below were reported with their failing cases, and every fix is part
of the specification in :doc:`interface`.

The last column names the test or run that covers each case. A name in the
form ``bench/test`` is a line of the regression that ``make test`` runs, and a
formal job is run by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A fixed MAC latency cannot hold at line rate. Back-to-back 64-octet
       frames leave 672 ns (53.76 cycles) apart, so a MAC on its own 125 MHz
       clock accepts each first beat at a different phase of ``clk``, and the
       time from delimiter to acceptance takes 25 values across 12.5 ns.
       Receive is worse, because the recovered clock drifts against ``clk``.
       Every time would be off by up to one clock period.
     - High
     - The MAC reports the delimiter's sub-cycle offset, with the first beat
       on receive and ``TX_OFFSET_DELAY`` cycles after acceptance on
       transmit. The engine adds it to both times in correctionField units.
     - ``tc_top/tc_top_line_rate``, with MAC models whose 125 MHz clocks
       drift against ``clk``, checked against the wire model's delimiter
       times within 1 ns
   * - 2
     - A forward time step gave a silently wrong correction. A Sync enters at
       1,000,000 ns, the clock steps forward by 300 us, and the Sync leaves
       with 310,000 ns of residence, below ``MAX_RESIDENCE`` and not counted.
       Only backward steps looked out of range.
     - Medium
     - An increment of ``tod_ns`` outside ``TOD_STEP_MIN`` to
       ``TOD_STEP_MAX`` advances a 2-bit epoch and ``TOD_STEP_COUNT``. Stamps
       carry the epoch, and a message whose epoch differs at egress is
       saturated and counted.
     - ``tc_top/tc_top_time_step``, forward and backward steps with event
       messages in flight on every port, and
       ``tc_corrector/tc_corrector_saturate``
   * - 3
     - The receive stamper missed the first frame after every reset. It waited
       for a tlast, so a Sync starting 100 cycles after reset on an idle tap
       got no stamp, and a switch that queues stamps would shift every later
       stamp by one frame.
     - Medium
     - The stamper arms after a tlast or after ``ARM_IDLE_CYCLES`` idle
       cycles, more than the largest gap inside a frame. A stamp comes for
       every tlast, with a valid bit that is clear when the first beat was not
       seen, and the corrector saturates and counts an event message with an
       invalid stamp.
     - ``tc_top/tc_top_reset_idle`` and ``tc_top/tc_top_reset_mid_traffic``,
       which check every stamp's valid bit and the correction of the frames
       that follow
   * - 4
     - The reset abort beat put a fragment on an idle wire. After a power-on
       reset every corrector sent a tlast beat with tuser error, every idle
       MAC started a frame for it, and the link partner counted an error.
     - Medium
     - The abort beat is a null beat (tkeep all zero, tlast and tuser high).
       The MAC contract says that it ends a frame in progress as errored and
       that an idle MAC ignores it.
     - ``tc_top/tc_top_reset_idle`` and ``tc_top/tc_top_reset_mid_traffic``,
       with every MAC idle and with every MAC in mid-frame, the MAC model
       checking both, and ``tc_corrector/tc_corrector_reset``
   * - 5
     - The planned liveness proof was false. With ``FCS_PRESENT`` set, the
       switch delivers beats 0 to 20 and then holds tvalid low, which
       AXI4-Stream allows. Beats 19 and 20 may hold FCS octets, so the
       corrector must keep them, and no bound holds although the MAC is
       ready. The same happens inside the correctionField.
     - Medium
     - The bound starts when the MAC is ready and the beats that the hold
       rule waits for (up to tlast, or past the correctionField and FCS
       windows) have arrived.
     - The corrector's liveness property in that form, proved by
       ``make formal`` and run as SVA in every corrector and top test
