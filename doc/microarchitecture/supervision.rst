Supervision
===========

``dmp_supervision`` holds the supervision deadline of every subscription and
its alarm flag, runs the sweeper and raises every ALARM and CLEAR record.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Store
     - Size
     - Access
   * - Deadline array
     - ``SUBSCRIPTIONS`` x 48 bits, ``dmp_ram_2p``
     - Written from the S6 update register, read by the sweeper
   * - Alarm flags
     - ``SUBSCRIPTIONS`` flops, reset to 0
     - Set by the sweeper, cleared by tokens, read at S4 and by the sweeper
   * - S6 to S8 history
     - Three entries of valid and ``sub_id``
     - Supervision writes of the last three tokens, for the cancel

A deadline word (``dmp_deadline_t``) holds the ``sup_enable`` stored at the
last refresh, the armed bit and the deadline in 256 ns units. At the full size
the array maps to one RM_IHPSG13_2P_1024x32 and one RM_IHPSG13_2P_1024x16
macro.

Token path
----------

``dmp_state_rmw`` names the subscription of the token at S4 on
``rmw_sup_lookup_sub_id_s4``. The flag of that subscription is read from the
flops into a register at the end of S4, so the 1,024-to-1 multiplexer has a
cycle of its own, and ``sup_rmw_flag_s5`` is that register corrected for the
changes the flops have not taken yet (see `Flag view at S5`_).

The update decided at S5 (``rmw_sup_update_s5``) is registered at the end of
S5 together with ``tod_ns`` of the S5 cycle. In S6 the deadline word is
written when ``write_deadline`` is set, the flag is cleared at the end of the
cycle when ``flag_clear`` is set, and the records are presented to the queue.
``record_alarm`` and ``record_clear`` are taken as they come, because the
state stage has already applied the config's ``sup_enable``.

A token writes supervision state when its update is valid and has
``write_deadline`` or ``flag_clear`` set. Refreshing frames, state resets and
config writes with the clear option all do.

Sweeper
-------

The sweep index starts at 0 in the cycle in which ``init_sup_ready`` rises
and advances by one every cycle, wrapping at ``SUBSCRIPTIONS``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work for subscription i
   * - v
     - Read address i on the deadline array
   * - v + 1
     - Word on the macro output, registered. Flag of i read into a register
   * - c = v + 2
     - Decision, flag set at the end of the cycle
   * - c + 1
     - ALARM record on ``sup_queue_valid[0]`` when the stored
       ``sup_enable`` is set, stamped with ``tod_ns`` of cycle c

In cycle c the sweeper raises ALARM when the word is armed, the flag read in
v + 1 is clear, ``tod_ns[53:8] - deadline - 2`` has its top bit (bit 45)
clear, and none of the S6, S7 and S8 history entries names i. Those entries
hold the tokens that were at S5 in cycles c - 1, c - 2 and c - 3, which is the
cancel window that the pipeline model found exact.

The same-cycle ALARM reaches ``sup_rmw_flag_s5`` through the 46-bit compare
on ``tod_ns``, so that output settles later in the cycle than the other flag
terms, which all come from registers.

Hazards
-------

Read collision
~~~~~~~~~~~~~~

A token at S5 in cycle c - 3 writes the array in cycle c - 2, which is the
cycle of the sweeper read, and the 2P macro returns corrupted data for a read
of the word being written. The cancel window covers that token, so a
corrupted word never decides. Tokens at S5 in c - 2 and c - 1 wrote after
the read, and the cancel makes the sweeper drop the stale word.

Flag of the sweeper
~~~~~~~~~~~~~~~~~~~

The flag register of the sweeper misses the clears of tokens at S5 in
c - 2 and c - 1, because the flops are cleared one cycle after S5. Such a
token always wrote supervision state, so the decision is cancelled anyway and
the stale flag is harmless.

Flag view at S5
~~~~~~~~~~~~~~~

The flag register of a token at S5 in cycle s was read in s - 1 and misses
four changes, which are applied to it in this order:

#. a clear by the token at S5 in s - 2 (history entry S7),
#. an ALARM raised by the sweeper in s - 1,
#. a clear by the token at S5 in s - 1 (update register S6),
#. an ALARM raised by the sweeper in s, which the token must see.

The clear of the previous token comes after the sweeper ALARM of the same
cycle, so the token's clear wins. The flops behave the same way, because a
token clear reaches them one cycle after the sweeper set of its own S5
cycle.

The flag clear is applied one cycle after S5 to keep the late ``flag_clear``
of the S5 decision off the 1,024 flag flops. The pipeline model in
:doc:`../model_checking` clears the flag at the end of S5. Both give the same
flag at S5 and the same sweeper decisions, because the correction above covers
S5 and the cancel covers the sweeper.

Records
-------

Records leave on ``sup_queue_valid`` and ``sup_queue_record`` one cycle after
the cycle in which they were raised, in the order sweeper ALARM, frame
ALARM, frame CLEAR, and every record of one cycle carries the same timestamp.
The queue counts a record two cycles after that, so a record is counted in
``QUEUE_LEVEL`` three cycles after it was raised.

Timing
------

Synthesized alone with the layout flow at full size and timed before
placement at the slow corner, the unit met 80 MHz with 4.5 ns of setup slack
on the macro read path. The path from ``tod_ns`` through the sweeper compare
to ``sup_rmw_flag_s5`` takes about 2.3 ns of logic, which the state stage
must add to its own S5 path.

Initialization
--------------

While ``init_units_active`` is high, the array port writes a zero word at
``init_units_index``, so every subscription starts disarmed. The flags are
cleared by reset. The sweeper reads nothing before ``init_sup_ready``.

Checker
-------

``dv/checkers/dmp_supervision_checker.sv`` keeps its own flags, cleared at
S5 and set by the sweeper, and asserts that ``sup_rmw_flag_s5`` equals its
flag of the S5 subscription (including a sweeper ALARM of the same cycle). It
also asserts that the sweeper never raises ALARM while the flag is set, that
it never stalls, that a read which met a write of the same word is always
cancelled, that the records of one cycle share their timestamp and sit in
their positions, that a frame ALARM always comes with its CLEAR, and that
queue timestamps never decrease while ``tod_ns`` does not.
