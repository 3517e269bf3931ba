Register block
==============

``dmp_tc_regs`` is the APB4 slave of the engine. It holds the configuration,
the per-port latencies and link delays, the counters, the interrupt status
and mask, and it reads the capture queue's head. ``dmp_tc_regs_counters``
holds the five frame counters of one port, and the block places eight of
them.

APB access
----------

Every access completes in its first access cycle. ``pready`` is
``psel & penable`` gated by the core reset. The address is decoded in the
setup phase, and the decoded register, the port index and the read data are
captured at the edge that ends the setup phase. The access cycle checks the
access and gates the captured word onto ``prdata``, which is 0 except in the
access cycle of a read.

Note that a read returns the value in its setup cycle. A write takes effect
at its access edge, so a read that follows it back to back sees the new
value. The capture flops have no reset and also load while the unit is in
reset, so a transfer whose setup phase lies in reset completes in the first
cycle after it with the reset values.

``pslverr`` is raised for an unlisted offset, an offset that is not a
multiple of 4, a write to a read-only register and a write with ``pstrb`` not
``4'hF``. ``COMMAND`` reads 0 without an error. ``CAPTURE_WORD0`` to
``CAPTURE_WORD3`` read 0 while the queue's head is not valid.

Side effects
------------

.. list-table:: Effects of a write with access edge a
   :header-rows: 1
   :widths: 32 68

   * - Write
     - Effect
   * - Configuration and port registers
     - ``regs_units_config``, ``regs_units_port_config`` and the step bounds
       change at a
   * - ``COMMAND.CLEAR_COUNTERS``
     - Every port counter, ``TOD_STEP_COUNT`` and ``CAPTURE_DROP_COUNT``
       clear at a. An event pulse in the access cycle is lost.
   * - ``COMMAND.CAPTURE_POP``
     - ``regs_queue_pop`` is high in the access cycle if the head was valid
       in the setup cycle, and the queue shows the next record from a + 1
   * - ``INT_STATUS``
     - Each sticky bit written with 1 clears at a, unless its event comes at
       the same edge

The pop is the only output that does not come from a flop. Registering it
would move the next record one cycle later, past the setup phase of an
access that follows the pop back to back. The head's valid flag is captured
with the read data at the end of the setup phase, and the pop is gated by
that copy. A record that reaches the head in the access cycle could not be
shown by any read yet, so a pop in that cycle must leave it.

Counters and interrupt
----------------------

Each counter adds its pulse at the edge of the pulse, so a corrector event
in cycle e is shown by every read whose access phase is in e + 2 or later.
The corrector raises the event in the cycle after the tlast beat leaves,
which gives the 3 cycles of the interface specification (Registers). Adding
the event to the read value earlier would put ``tx_out_tready`` and the
32-bit increment on the path to ``prdata``. ``TOD_STEP_COUNT`` counts
``step_regs_detected_q``, which comes one cycle after the step.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``INT_STATUS`` bit
     - Source
   * - 0 ``CAPTURE_LEVEL``
     - ``CAPTURE_THRESHOLD`` not 0 and ``CAPTURE_LEVEL`` at or above it,
       formed from flops without a sticky copy
   * - 1 ``CAPTURE_DROP``
     - ``queue_regs_drop``
   * - 2 ``SATURATED``
     - Any corrector's ``saturated`` pulse
   * - 3 ``TOD_STEP``
     - ``step_regs_detected_q``
   * - 4 ``RESET_DROP``
     - Any corrector's ``reset_drop`` pulse
   * - 5 ``DAMAGED``
     - Any corrector's ``damaged`` pulse

``irq`` is a flop loaded from the enabled bits of ``irq_status``. A read
returns ``INT_STATUS`` as it stood in its setup cycle, so ``irq_status`` is
one cycle older than ``INT_STATUS``. Its level bit is formed from a copy of
the level one cycle older, less a pop in that cycle, and its sticky bits come
from a copy of the sticky bits one cycle older, less a write-1-to-clear in
that cycle. Both then follow what a read in its access cycle would see, and
a pop or a clear counts from the cycle after its access phase like any
write. An event in cycle e sets its sticky bit at that edge, a read whose
access phase is in e + 2 is the first to show it, and ``irq`` rises in
e + 3.

Reset
-----

The unit runs on the core reset, and every register takes its reset value.

Checks
------

``dmp_tc_regs_checker`` asserts completion with no wait state and none in
reset, that the write strobe matches a clean write, that the pop and the
clear come only from a clean write to ``COMMAND``, that a refused access
changes no configuration, the step and drop counters against their pulses
and the clear, that a pop finds a head that was valid in the cycle before,
that a sticky bit is set by its event and falls only by a clear, both forms
of the level bit and of the sticky bits, and ``irq`` one cycle after the
enabled status. The
APB4 protocol at the ports is checked by the port checkers.
