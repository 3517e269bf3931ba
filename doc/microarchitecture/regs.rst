Register block
==============

``dmp_regs`` is the APB4 slave of the block. It holds the control, action,
interrupt and command staging registers, the tap overrun counters and the
results of the last table command, and it passes reads of the verdict
counters and the event queue through from their units. The register map and
its word layouts are in ``dmp_regs_pkg``, and the interrupt sources and the
``irq`` flop are in ``dmp_regs_irq``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - File
     - Contents
   * - ``rtl/dmp_regs_pkg.sv``
     - Offsets, reset values, word layouts, the address decoder and the
       byte strobe merge
   * - ``rtl/dmp_regs_irq.sv``
     - Level and sticky interrupt sources, head age pipeline, ``irq`` flop
   * - ``rtl/dmp_regs.sv``
     - Access decode, read capture, register writes, command handshake,
       result capture, overrun counters
   * - ``sw/dmp_regs.h``
     - The same map for C, with the two bucket hashes

APB access
----------

Every access completes in its first access cycle once the core is out of
reset. ``pready`` is ``psel & penable`` gated by the core reset, so no
transfer completes while the unit is in reset. The address is decoded in the
setup phase, and the decoded register and the read data are captured in
flops at the edge that ends the setup phase. The wide read multiplexer
(34 counters and the other registers) therefore sits in the setup cycle,
and the access cycle only gates the captured word onto ``prdata``.

Note that a read returns the value the register had at the setup edge, that
is the edge at which ``psel`` is high and ``penable`` low. A counter that
increments at the access edge is not part of that read. A write takes
effect at its access edge, so a read that follows it back to back already
sees the new value.

The capture runs whenever ``psel`` is high, also in reset, because the
capture flops have no reset. A transfer whose setup phase lies in reset and
whose access phase is the first cycle after reset therefore completes at
once and returns the reset values. ``prdata`` is zero except in the access
cycle of a read.

.. list-table:: Access outcomes
   :header-rows: 1
   :widths: 48 52

   * - Access
     - Outcome
   * - Unlisted offset, including any offset with ``paddr[1:0]`` not zero
     - ``pslverr``, a read returns 0, a write changes nothing
   * - Write to ``CMD`` or a ``CMD_*`` register (``CMD_STATUS`` included)
       while ``CMD_STATUS.BUSY`` is 1 or ``ready`` is 0
     - ``pslverr``, nothing changes
   * - Write to ``CMD`` whose opcode after the strobe merge is not 1 to 9
     - ``pslverr``, nothing changes
   * - Write to a read-only register
     - Ignored, no error
   * - Read of ``CTRL`` or ``QUEUE_POP``
     - Returns 0, no error

``pstrb`` applies to the RW registers only, which are ``INT_ENABLE``,
``QUEUE_THRESHOLD``, ``QUEUE_AGE_LIMIT``, ``ACTION_0``, ``ACTION_1``, ``CMD``
and the ``CMD_*`` staging registers. A byte lane with its strobe low keeps
its old contents. Writes to ``CTRL``, ``INT_STATUS`` and ``QUEUE_POP`` act on
the whole of ``pwdata`` whatever the strobes are. The opcode of a ``CMD``
write is checked after the merge, so a write with ``pstrb[0]`` low starts
the opcode already held in ``CMD``.

Side effects
~~~~~~~~~~~~

The write side effects leave in the access cycle itself, so the unit that
receives them acts at the same edge as the write.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Write
     - Effect at the access edge
   * - ``CTRL.COUNT_CLEAR`` = 1
     - ``regs_units_count_clear`` is high for that cycle. Every counter reads
       0 afterwards, and an increment at the same edge is lost
   * - ``QUEUE_POP``
     - ``regs_queue_pop`` is high for that cycle. The event queue moves its
       head and level at the same edge, so a read that follows back to back
       shows the next record
   * - ``INT_STATUS``
     - Each sticky bit written with 1 clears, unless its event arrives at the
       same edge

Table commands
--------------

The staging registers feed ``regs_sched_cmd`` directly. They cannot change
while a command is outstanding, because every write to them then gets
``pslverr``, so the command needs no copy of its own.

.. list-table:: Command timing, with the ``CMD`` write at access edge a
   :header-rows: 1
   :widths: 28 72

   * - Edge
     - Event
   * - a
     - Opcode and ``CLEAR_STATE`` stored, busy set
   * - a + 1 onwards
     - ``regs_sched_cmd_valid`` high until the edge at which
       ``sched_regs_cmd_taken`` is high. ``CMD_STATUS.BUSY`` and
       ``STATUS.CMD_BUSY`` read 1
   * - c (``rmw_regs_result_valid``)
     - Busy cleared, ``RESULT_*`` loaded, ``INT_STATUS.CMD_DONE`` set. A
       ``CMD`` write whose access edge is c still gets ``pslverr``
   * - c + 1
     - A read with its setup edge here sees the results and BUSY at 0

``RESULT_*`` keep the outputs of the previous command until c. At c every
result field is loaded, and the fields the command does not produce are
cleared. The opcode used for this is the one held in ``CMD``.

.. list-table:: Result fields
   :header-rows: 1
   :widths: 24 76

   * - Command
     - Fields loaded, all others read 0
   * - ENTRY_READ, STASH_READ
     - ``RESULT_KEY_*``, ``RESULT_ENTRY``
   * - LOOKUP, hit in a way
     - ``RESULT_KEY_*``, ``RESULT_ENTRY``, ``RESULT_HASH``, and
       ``RESULT_LOCATION`` with HIT, WAY, BUCKET and SLOT (STASH_INDEX and
       IN_STASH read 0)
   * - LOOKUP, hit in the stash
     - ``RESULT_KEY_*``, ``RESULT_ENTRY``, ``RESULT_HASH``, and
       ``RESULT_LOCATION`` with HIT, IN_STASH and STASH_INDEX (WAY, BUCKET
       and SLOT read 0)
   * - LOOKUP, miss
     - ``RESULT_HASH`` only
   * - CONFIG_READ
     - ``RESULT_CONFREV``, ``RESULT_CONFIG_FLAGS``
   * - STATE_READ
     - ``RESULT_STNUM``, ``RESULT_SQNUM``, ``RESULT_STATE_FLAGS`` (ALARM from
       the alarm flag), ``RESULT_DEADLINE_LO`` and ``_HI``
   * - ENTRY_WRITE, STASH_WRITE, CONFIG_WRITE, STATE_RESET
     - None

Interrupt
---------

``INT_STATUS`` is formed in ``dmp_regs_irq``. The sticky bits are flops that
an event sets and a write of 1 clears, and a set at the same edge wins. The
level bits are not stored.

* QUEUE_LEVEL is computed from ``queue_regs_level`` and ``QUEUE_THRESHOLD``
  in the same cycle. A threshold of 0 behaves as 1.
* QUEUE_AGE uses the difference of ``tod_ns`` minus the head timestamp,
  registered as two 32-bit halves with the low borrow applied at the compare,
  taken modulo 2^64 and compared unsigned with ``QUEUE_AGE_LIMIT``. The bit therefore lags ``tod_ns`` and the head by one
  cycle. A backward step of ``tod_ns`` below the head timestamp gives a very
  large age and sets the bit.
* The head fields (``QUEUE_HEAD_INFO``, ``QUEUE_HEAD_TS_LO`` and ``_HI``)
  read 0 while the queue is empty.

``irq`` is a flop loaded with ``|(INT_STATUS & INT_ENABLE)``, so it follows
``INT_STATUS`` one cycle later. Counting from the edge that samples the
event, a sticky source raises ``irq`` two cycles later, and so does a change
of ``queue_regs_level``. For QUEUE_AGE, ``irq`` follows ``tod_ns`` by two
cycles.

Counters
--------

``PORT_OVERRUN_COUNT[p]`` counts ``parser_regs_overrun[p]`` here, and any
overrun pulse sets TAP_OVERRUN. The reason, port and drop counters live in
the verdict unit and the event queue and are only read here. All of them
are cleared by ``regs_units_count_clear``, and the clear wins over an
increment in the same cycle.

Reset
-----

The unit runs on the core reset, which rises two edges after the pin. Every
register takes the reset value of the register table. ``irq``,
``regs_sched_cmd_valid`` and the busy flag are low, and an outstanding command
is dropped with its result. The capture flops for the decoded register and
the read data and the head age difference have no reset, since each is
loaded before it is used.

Checker
-------

``dv/checkers/dmp_regs_checker.sv`` is bound to ``dmp_regs``. It asserts the
master side of the protocol (setup followed by access with stable address,
direction and data), that ``pready`` comes only in an access phase and never
with a wait state out of reset, that ``pslverr`` comes only with
``pready``, that ``prdata`` is zero outside the access cycle of a read, that
the command registers refuse writes while busy or before ready, that
``regs_sched_cmd_valid`` rises only after a ``CMD`` write, stays high with a
stable command until taken and falls in the cycle after it, that
busy covers the whole command and ends only with its result, that a result
carries the opcode of the command, and that the pop and clear pulses come
only from a completing write to their registers.
