Time-step detector
==================

``dmp_tc_step_detect`` compares every sample of ``tod_ns`` with the one
before it and counts the increments that fall outside ``TOD_STEP_MIN`` to
``TOD_STEP_MAX``. It drives the epoch that the stampers and correctors pair
with their own ``tod_ns`` samples, and a pulse for the step counter and the
``TOD_STEP`` interrupt bit.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Dir
     - Meaning
   * - ``tod_ns``
     - in
     - Time of day, sampled every cycle
   * - ``regs_step_min``, ``regs_step_max``
     - in
     - Bounds of a normal increment, used in the cycle they hold
   * - ``step_units_epoch_q``
     - out
     - E(n) in cycle n + 1, from a flop
   * - ``step_regs_detected_q``
     - out
     - High in cycle n + 1 when cycle n holds a step, from a flop

Timing
------

The step decision for cycle n is made from ``tod_ns`` in cycle n and flops
loaded in cycle n - 1, and it is registered at once. A unit that takes
``tod_ns`` in cycle n therefore finds the matching epoch on
``step_units_epoch_q`` one cycle later.

A plain 64-bit subtract followed by two 64-bit compares would put three
carry chains behind an input port. The unit splits the difference at bit 32
instead:

* The high half of the difference is zero exactly when the high half of
  ``tod_ns`` equals the previous high half plus the borrow of the low half.
  The previous high half and the previous high half plus one are both kept in
  flops, so this takes an equality check and a select.
* A nonzero high half is always a step, because both bounds are 32 bits wide.
* The low difference is compared with each bound through one carry-save
  stage, so each compare is a single 34-bit carry chain. The borrow of the
  low half selects which of the top two sum bits gives the sign.

The longest path is one 34-bit carry chain from ``tod_ns`` to the epoch flop.

Reset
-----

The epoch and the pulse reset to 0. A flag that is set in the first cycle
after reset keeps that cycle from holding a step, because the previous cycle
was in reset. The previous sample flops have no reset.

Checks
------

``dmp_tc_step_detect_checker`` redoes the step rule with one 64-bit subtract
and asserts that the split decision agrees with it in every cycle, that the
first cycle after reset holds no step, and that the epoch and the pulse
follow the decision one cycle later.
