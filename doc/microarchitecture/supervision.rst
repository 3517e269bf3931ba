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
     - Written from the S8 update register, read by the sweeper
   * - Alarm flags
     - ``SUBSCRIPTIONS`` flops, reset to 0
     - Set by the sweeper, cleared from the S8 update register, read for the
       state stage and by the sweeper
   * - S8 to S10 history
     - Valid and ``sub_id`` of the last three tokens, with the deadline word
       of S8 and S9
     - Deadline forwarding and cancel of the sweeper

A deadline word (``dmp_deadline_t``) holds the ``sup_enable`` stored at the
last refresh, the armed bit and the deadline in 256 ns units. At the full size
the array maps to one RM_IHPSG13_2P_1024x32 and one RM_IHPSG13_2P_1024x16
macro.

The unit acts for each token and each sweeper decision as of the cycle the
specification gives it, the token's S5 cycle and the sweeper's compare cycle,
but it takes every input into a register first. Its work on a token therefore
happens up to three cycles later, and this page names cycles by the stage of
the token (S5 to S10) or by the sweeper compare cycle c.

Token path
----------

``dmp_state_rmw`` names the subscription of the token at S4 on
``rmw_sup_lookup_sub_id_s4``. The unit registers the request, reads the flag
of that subscription from the flops in S5 and registers the result at the end
of S5, so ``sup_rmw_flag_s6`` leaves from a register (see `Flag of a
token`_).

The state stage decides at S6 and presents the update on
``rmw_sup_update_s7``. The unit registers it at the end of S7. In S8 the
deadline word is written when ``write_deadline`` is set, the flag is cleared
at the end of the cycle when ``flag_clear`` is set, and the records are
presented to the queue. ``tod_ns`` runs through three registers, so the
records of a token in S8 carry ``tod_ns`` of its S5 cycle. ``record_alarm``
and ``record_clear`` are taken as they come, because the state stage has
already applied the config's ``sup_enable``.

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
     - Word on the macro output, registered. Deadline writes of the tokens
       in S8 and S9 forwarded. Flag of i read into a register
   * - c = v + 2
     - Compare on ``tod_ns`` of cycle c
   * - c + 2
     - Cancel check, flag set at the end of the cycle
   * - c + 3
     - ALARM record on ``sup_queue_valid[0]`` when the stored
       ``sup_enable`` is set, stamped with ``tod_ns`` of cycle c

In cycle c the sweeper finds a candidate when the word is armed, the flag
read in v + 1 is clear and ``tod_ns[53:8] - deadline - 2`` has its top bit
(bit 45) clear. In cycle c + 2 the candidate raises ALARM unless one of the
S8, S9 and S10 history entries names i. Those entries hold the tokens that
were at S5 in cycles c - 1, c - 2 and c - 3, which is the cancel window of
the specification. Tokens at S5 in c - 4 and c - 5 are not cancelled, and
the sweeper sees their writes through the forwarding in v + 1.

The sweeper needs at least four subscriptions, so that its previous decision
on i has reached the flops when it reads the flag again. Every build of the
block has more.

Hazards
-------

Deadline forwarding
~~~~~~~~~~~~~~~~~~~

A token writes the array from S8, which is three cycles after its S5 cycle,
and the read of decision c is sampled at the end of c - 2. The token at S5 in
c - 5 writes on that edge, and the 2P macro returns corrupted data for a read
of the word being written. The token at S5 in c - 4 writes one cycle after
the read. In v + 1 these two tokens sit in S9 and S8, so the sweeper takes
the word of the newer one that wrote i in place of the macro output. The
tokens at S5 in c - 3 to c - 1 write after that and are cancelled.

Flag of the sweeper
~~~~~~~~~~~~~~~~~~~

The flag read in v + 1 misses the clear of the token at S5 in c - 4, because
that token clears the flag at the end of v + 1. The sweeper takes the flag as
clear when the token in S8 wrote i in v + 1. Later clears belong to tokens in
the cancel window.

Flag of a token
~~~~~~~~~~~~~~~

For a token at S5 in cycle s, the flops read in s hold every sweeper ALARM
decided up to s - 3 and the clears of every token at S5 up to s - 4. The unit adds
the three sweeper decisions still in flight:

#. the ALARM confirmed in s for the decision of s - 2,
#. the candidate of s - 1, unless the S8 or S9 entry (the tokens at S5 in
   s - 3 and s - 4) names the subscription,
#. the candidate of s itself, from the compare on ``tod_ns`` of cycle s.

The writes of the tokens at S5 in s - 3 to s - 1 are left out. When one of
them wrote the subscription, its write left the flag clear and cancelled the
sweeper decisions after it, and the state stage ignores the flag. The token
therefore sees a sweeper ALARM of its own S5 cycle, as the specification
requires. The only logic on ``tod_ns`` ahead of a register is the compare and
this merge.

A sweeper set and a token clear never meet on one flag in one cycle. The flag
is set in c + 2 and cleared in the S8 cycle of a token, so a meeting needs
the token at S5 in c - 1, which cancels the set.

Records
-------

Records leave on ``sup_queue_valid`` and ``sup_queue_record`` three cycles
after the cycle in which they were raised, in the order sweeper ALARM, frame
ALARM, frame CLEAR, and every record of one cycle carries the same timestamp.
The ports are wired straight from the S8 registers, the sweeper record
register and ``tod_s8``, with no logic, because the boundary is budgeted as
driven from flops (Timing, Unit boundaries). The queue registers the
records at its input and counts a record three cycles after they leave, so a
record is counted in ``QUEUE_LEVEL`` six cycles after it was raised.

Unit boundary
-------------

Every output leaves from a register, and every input reaches a register, an
SRAM pin or a short cone in front of one.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Dir
     - Driven from or first used by
   * - ``rmw_sup_lookup_valid_s4``, ``rmw_sup_lookup_sub_id_s4``
     - in
     - S5 lookup registers
   * - ``rmw_sup_update_valid_s7``, ``rmw_sup_update_s7``
     - in
     - S8 update and record registers
   * - ``init_units_active``, ``init_units_index``
     - in
     - Registers in front of the array write port
   * - ``init_sup_ready``
     - in
     - Read enable of the array and the sweep index enable
   * - ``tod_ns``
     - in
     - The sweeper compare, whose result goes to the S6 flag register and the
       sweeper pipeline, and the time delay registers
   * - ``sup_rmw_flag_s6``
     - out
     - S6 flag register
   * - ``sup_queue_valid``, ``sup_queue_record``
     - out
     - S8 record registers and the sweeper record register

Timing
------

The unit was laid out alone with
``make pnr PNR_TOP=dmp_supervision PNR_UTILIZATION=20 PNR_DENSITY=0.45``
and timed with the parasitics extracted from the routed layout. Every net is
routed with no router DRC violation, and it has 6,815 cells after synthesis
and two SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Path group
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
   * - Input to register
     - 3.34 ns
     - 0.66 ns
     - 4.97 ns
     - 0.41 ns
   * - Register to output
     - 4.30 ns
     - 1.22 ns
     - 5.24 ns
     - 0.56 ns
   * - SRAM read
     - 4.32 ns
     - 7.33 ns
     - 9.34 ns
     - 2.70 ns
   * - Register to register
     - 4.81 ns
     - 0.02 ns
     - 9.35 ns
     - 0.02 ns

Initialization
--------------

The unit registers ``init_units_active`` and ``init_units_index`` at its
edge, and while the registered copy is high the array port writes a zero word
at the registered index, so every subscription starts disarmed. The flags are
cleared by reset. The sweeper reads nothing before ``init_sup_ready``.

Checker
-------

``dv/checkers/dmp_supervision_checker.sv`` follows every flag lookup until
three cycles after its S5 cycle, when the sweeper decision of that cycle and
the clears of the tokens before it have reached the flops. It then
asserts that ``sup_rmw_flag_s6`` equalled the flop, unless a token at S5 in
one of the three cycles before wrote the subscription. It also asserts that
the sweeper never raises ALARM while the flag is set, that it never stalls,
that a read which met a write of the same word is always forwarded, that the
records of one cycle share their timestamp and sit in their positions, that
a frame ALARM always comes with its CLEAR, and that queue timestamps never
decrease while ``tod_ns`` does not.
