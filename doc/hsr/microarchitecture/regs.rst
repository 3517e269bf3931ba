Register block
==============

``dmp_hsr_regs`` is the APB4 slave of the engine. It holds ``CTRL``,
``OPTIONS``, ``FORGET_TIME``, ``IRQ_ENABLE`` and the sticky ``IRQ_STATUS``,
drives ``regs_units_config``, starts host table reads and flushes, captures
the bucket of a read into ``TABLE_DATA``, passes ``SEQ_COUNTER`` writes to the
table and reads the counters of the verdict stage.

APB access
----------

Every access completes in its first access cycle. ``pready`` is
``psel & penable`` gated by the core reset, so no transfer completes while the
unit is in reset. The address is decoded in the setup phase, and the decoded
register and the read data are captured in flops at the edge that ends the
setup phase. The access cycle only checks the access and gates the captured
word onto ``prdata``, which is 0 except in the access cycle of a read.

Note that a read returns the value at the setup edge. A write takes effect at
its access edge, so a read that follows it back to back sees the new value.
The capture flops have no reset and also load while the unit is in reset, so
a transfer whose setup phase lies in reset completes in the first cycle after
it with the reset values.

.. list-table:: Refused accesses (``pslverr``, nothing changes)
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Refused when
   * - Any
     - Offset unlisted or not a multiple of 4, or a write with ``pstrb`` not
       ``4'hF``
   * - ``ID``, ``STATUS``, ``TABLE_DATA``, counters
     - Written
   * - ``CTRL``
     - ``ENABLE`` is 1 and the write changes ``MODE``, ``CUT_THROUGH`` or
       ``FCS_PRESENT``, or the write sets ``ENABLE`` while
       ``STATUS.FLUSH_BUSY`` is 1
   * - ``FORGET_TIME``
     - Bits 31:15 of the write are not 0
   * - ``SEQ_COUNTER``
     - Written while ``ENABLE`` is 1
   * - ``TABLE_CMD``
     - ``READ`` and ``FLUSH`` both set or both clear. ``READ`` before
       ``ready`` or while a read or a flush runs. ``FLUSH`` before ``ready``,
       while ``ENABLE`` is 1 or while a flush runs

Reads of ``COUNT_CLEAR`` return 0. Bits outside the listed fields are ignored
on a write and read 0.

Side effects
------------

.. list-table:: Effects of a write with access edge a
   :header-rows: 1
   :widths: 30 70

   * - Write
     - Effect
   * - ``CTRL``, ``OPTIONS``, ``FORGET_TIME``
     - ``regs_units_config`` changes at a
   * - ``COUNT_CLEAR`` with bit 0 set
     - ``regs_verdict_count_clear`` is high in the access cycle, so the
       counters read 0 from a + 1
   * - ``SEQ_COUNTER``
     - ``regs_table_seq_write_valid`` is high in cycle a + 1, and the table
       loads the value in its next maintenance slot
   * - ``TABLE_CMD`` ``READ``
     - ``READ_BUSY`` and ``regs_sched_read_valid`` rise at a. The request is
       taken in the next maintenance slot, and the bucket arrives with
       ``table_regs_read_valid`` three cycles after the slot. At that edge
       ``TABLE_DATA`` is loaded, ``READ_BUSY`` clears and
       ``IRQ_STATUS.READ_DONE`` is set
   * - ``TABLE_CMD`` ``FLUSH``
     - ``FLUSH_BUSY`` rises at a and ``regs_table_flush_start`` is high in
       cycle a + 1. ``FLUSH_BUSY`` stays high until the table drops
       ``table_regs_flush_busy``, and ``IRQ_STATUS.FLUSH_DONE`` is set one
       cycle later
   * - ``IRQ_STATUS``
     - Each bit written with 1 clears at a, unless its event comes at the
       same edge

``TABLE_CMD`` reads back the bucket of the last accepted read.

``SEQ_COUNTER`` reads the table's counter. Because the table takes a write
only in its next maintenance slot, the written value is held in a shadow
register and read back until the table's counter equals it, so a read right
after a write returns the written value.

Interrupt
---------

The sticky bits of ``IRQ_STATUS`` are set by ``verdict_regs_live_evict``
(LIVE_EVICT), any ``parser_units_overrun`` (OVERRUN), the end of a flush
(FLUSH_DONE) and the arrival of a read (READ_DONE). ``irq`` is a flop loaded
with ``|(IRQ_STATUS & IRQ_ENABLE)``, so it follows ``IRQ_STATUS`` and
``IRQ_ENABLE`` one cycle later.

Reset
-----

The unit runs on the core reset. Every register takes its reset value, and a
waiting read or flush request is dropped. ``TABLE_DATA`` reads 0 until the
first read completes.

Checks
------

``dv/hsr/checkers/dmp_hsr_regs_checker.sv`` is bound to the unit. It asserts
the master side of APB4, completion with no wait state and none in reset, that
``pslverr`` comes only with ``pready`` and for every refused access in the
table above (with the address classified independently), that a refused
access changes nothing, that ``ENABLE`` and a flush never overlap, that
``MODE``, ``CUT_THROUGH`` and ``FCS_PRESENT`` stay put while enabled, the read
handshake with the scheduler, and that the clear, flush and sequence pulses
come only from accepted writes.
