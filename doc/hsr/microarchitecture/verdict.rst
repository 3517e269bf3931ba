Verdict stage
=============

``dmp_hsr_verdict`` turns each table result into a verdict at a fixed latency
and keeps the 23 counters. It has five lanes, one per token kind that makes a
verdict (head of A and B, end of A, B and I). Each lane is a holding register
with a countdown followed by the output flops of its verdict port. The lanes
are built by ``dmp_hsr_verdict_hold`` (``dmp_hsr_verdict_hold.sv``), which is
placed twice, once for the two head lanes and once for the three end lanes.

.. list-table:: Parameters of ``dmp_hsr_verdict_hold``
   :header-rows: 1
   :widths: 20 80

   * - Parameter
     - Meaning
   * - ``LANES``
     - Number of lanes, 2 for the head verdicts and 3 for the end verdicts
   * - ``FIELDS_W``
     - Width of the verdict fields that a lane holds
   * - ``HOLD_BASE``
     - Countdown start for a slot wait of 0, 11 for both kinds with
       L_H = L_E = 20

A result of a token with slot wait w arrives in cycle r = t + 7 + w. The lane
writes it into its holding register at the end of r, loads the countdown with
11 - w, and counts down once per cycle. In the cycle in which the countdown is
0 the result is copied into the output flops, so the verdict shows in cycle
r + 13 - w = t + 20 for every wait. The output flops are high for that one
cycle and return to 0 in the next, and every field reads 0 between pulses.

.. list-table:: Verdict ports of a lane
   :header-rows: 1
   :widths: 30 70

   * - Lane
     - Fields taken from the result
   * - Head of A or B
     - ``forward``, ``reason``
   * - End of A, B or I
     - ``dest``, ``edit``, ``reason``, ``seq``, ``lsdu_size``

The tap rule puts two results of one lane at least 12 cycles apart. A result
with w = 0 can therefore arrive in the cycle in which the previous result of
its lane moves to the output flops. The holding register takes the new result
at that edge, so one register per lane is enough.

Counters
--------

Every counter is 32 bits wide, wraps, and counts in the cycle of the result,
except the overrun counters, which count ``parser_units_overrun`` in its own
cycle. A result comes at most once per cycle, so a counter steps by at most
one, except ``CntUniqueA`` and ``CntUniqueB``, which add the counts
``events.unique_a`` and ``events.unique_b`` of a sweep result (up to five).
``regs_verdict_count_clear`` sets every counter to 0, and an event of the
same cycle is lost.

.. list-table::
   :header-rows: 1
   :widths: 8 28 64

   * - c
     - Counter
     - Event
   * - 0
     - ``CntTxA``
     - Head result of B with ``forward``, or end result with ``dest.to_a``
   * - 1
     - ``CntTxB``
     - Head result of A with ``forward``, or end result with ``dest.to_b``
   * - 2
     - ``CntTxC``
     - End result with ``dest.to_i``
   * - 3 to 5
     - ``CntRxA``, ``B``, ``C``
     - End result of that port with ``events.rx``
   * - 6 to 8
     - ``CntErrorsA``, ``B``, ``C``
     - End result of that port with ``events.error``
   * - 9, 10
     - ``CntErrWrongLanA``, ``B``
     - End result of that port with ``events.wrong_lan``
   * - 11, 12
     - ``CntUniqueA``, ``B``
     - The count ``events.unique_a`` or ``events.unique_b`` of any result,
       the maintenance token included
   * - 13, 14
     - ``CntDuplicateA``, ``B``
     - End result of that port with ``events.duplicate``
   * - 15, 16
     - ``CntMultiA``, ``B``
     - End result of that port with ``events.multi``
   * - 17, 18
     - ``CntOwnRxA``, ``B``
     - End result of that port with ``events.own_rx``
   * - 19
     - ``CNT_LIVE_EVICT``
     - Any result with ``events.live_evict``
   * - 20 to 22
     - ``OVERRUN_A``, ``B``, ``I``
     - ``parser_units_overrun`` of that port

Note that the port events are taken from end results only, so the table can
leave them set on head results without effect. ``verdict_regs_live_evict`` is
high in the cycle of a result with ``events.live_evict`` and sets
``IRQ_STATUS.LIVE_EVICT`` in the register block.

Checks
------

``dv/hsr/checkers/dmp_hsr_verdict_checker.sv`` is bound to the unit. It
records every result with the cycle its verdict is due, r + 13 - w, and
asserts that each lane shows a verdict exactly in those cycles, with the
result's fields, and is 0 otherwise. It also asserts that no lane holds a
third result, that every counter holds, steps by one or clears after a clear
(the unique counters step by exactly the result's count),
that an overrun pulse is counted and that the live-evict pulse follows the
result. The latency of the scheduler and this unit together is proved by the
SymbiYosys job described with the scheduler.
