State stage
===========

``dmp_state_rmw`` holds the config word and the state word of every
subscription. It applies each token to them at one point of the shared
pipeline, stage S5, where it classifies matched frames, decides the
supervision action and answers the config and state commands of the host.
It hands one result per frame to the verdict stage and one result per host
command to the register block.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 12 28 14 46

   * - Array
     - Size
     - Wrapper
     - Access
   * - Config
     - ``SUBSCRIPTIONS`` x ``CONFIG_W`` (1024 x 40)
     - ``dmp_ram_1p``
     - Read at S4 by every token except ``CONFIG_WRITE``, which writes the
       word in the same cycle instead
   * - State
     - ``SUBSCRIPTIONS`` x ``STATE_W`` (1024 x 112)
     - ``dmp_ram_2p``
     - Read at S4 by every token, written from the S7 register

The array address is the low ``$clog2(SUBSCRIPTIONS)`` bits of the
subscription number. For a frame this is the ``sub_id`` of the table, and for
a host command the ``sub_id`` of the command. Both arrays take their address,
enable and write data from registers loaded at the end of S3, and both read
ports are registered at the end of S5, so no logic follows a macro output in
the cycle in which it arrives.

Pipeline
--------

A token arrives on ``table_rmw_token_s3`` in its S3 cycle, which is S0 + 3.
The specification applies every token atomically in its S5 cycle. The stage
computes that step one cycle later, at S6, from registered data, and it acts
as of S5 in everything you can observe: a record carries ``tod_ns`` of the S5
cycle, the flag includes a sweeper ALARM raised in the S5 cycle, and the
sweeper cancel window counts S5 cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S3
     - The token, the config word of a ``CONFIG_WRITE``, ``tal_ns`` and the
       flag lookup request are registered. Only the ``sub_id`` select and the
       lookup qualifier sit in front of these registers.
   * - S4
     - Both arrays are accessed, or the config word is written. The sum
       ``T[53:0] + tal_ns`` is registered. The lookup leaves on
       ``rmw_sup_lookup_sub_id_s4``.
   * - S5
     - Both read ports are registered. The new deadline (the sum rounded up
       to 256 ns units) and ``T[53:8] - 1`` are registered. The address is
       compared with the tokens in S6, S7 and S8.
   * - S6
     - Forwarding, config checks, classification, late check, the
       supervision update and the next state word.
   * - S7
     - The state write leaves the S7 register. The supervision update and
       the host result are presented from S7 registers.
   * - S8, S9
     - The write-back is held for forwarding. The frame result is presented
       on ``rmw_verdict_result_s9`` in S9.

Forwarding
~~~~~~~~~~

Take a token X at S6 in cycle c. Its state read was sampled at the end of
cycle c - 2.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Older token in cycle c
     - Wrote its word at the end of
     - Where X finds it
   * - S7
     - c (not yet written)
     - S7 register
   * - S8
     - c - 1
     - S8 register
   * - S9
     - c - 2, the edge of the read
     - S9 register. The 2P macro has no collision logic, so the read
       returned corrupted data
   * - S10 or later
     - c - 3 or earlier
     - Registered read data

X takes the newest write-back of its entry from the S7, S8 and S9 registers,
in that priority, and the registered read data only when none of them wrote
the entry. The window still covers the tokens one to three slots ahead, as
before the boundary registers were added, and only its registers moved by one
stage. The pipeline model of :doc:`../model_checking` confirms that it is
exact. A write-back register counts only when its token wrote the array, so a
duplicate, a stale or failed frame and a command that writes nothing are
never forwarded.

The three address compares are made at S5 against the tokens that will sit
in S7, S8 and S9 one cycle later. S6 only qualifies the registered match bits
with the write bits of those registers.

The config array needs no forwarding. Its only writer, ``CONFIG_WRITE``, acts
at S4, the stage where the config is read, so a token one slot behind the
write reads the new word and a token one slot ahead has already read the old
one.

Decision at S6
~~~~~~~~~~~~~~

The alarm flag arrives on ``sup_rmw_flag_s6`` from a register of the
supervision unit. It is the flag of the S5 cycle, with one exception. When
one of the three tokens ahead (the S7, S8 and S9 registers) wrote the entry,
that write left the flag clear and cancelled every sweeper decision after it,
but the supervision unit learns of it too late. The stage then takes the flag
as clear. In every other case it uses the input as it is.

The flag is the last input to the decision. It selects INITIAL, the refresh,
the flag clear and the records behind the classification, so the path from
the port is two gates and the fanout to the S7 registers.

The longest S6 path runs from the S7 to S9 registers through the forward
multiplexer, the two 32-bit counter distances (``dmp_seq_distance``), the
class decode and the next-state multiplexer into the S7 registers. The 46-bit
late compare runs beside the distances, because its minuend was formed at S5.
The config compares and the deadline rounding do not depend on the forwarded
word.

"Same" in the class table means a distance of 0. A received 0 after a stored
0xFFFFFFFF is therefore the same value. A retransmission loads only
``sq_num``, so ``st_num`` keeps 0xFFFFFFFF in that case.

Supervision update
~~~~~~~~~~~~~~~~~~

``rmw_sup_update_valid_s7`` is high exactly for the tokens that write
supervision state, and ``write_deadline`` is then always 1. The supervision
unit registers the update at the end of S7, writes its deadline array from
that register and clears the flag at the end of S8.

.. list-table::
   :header-rows: 1
   :widths: 26 30 14 30

   * - Token at S6
     - ``deadline_word``
     - ``flag_clear``
     - Records
   * - Refreshing frame
     - {``sup_enable`` of the config, 1, new deadline}
     - The flag seen
     - CLEAR when the flag was set, ALARM and CLEAR when late, both only
       with ``sup_enable``
   * - ``STATE_RESET``, ``CONFIG_WRITE`` with ``clear_state``
     - {0, 0, stored deadline}
     - 1
     - None

Host results
------------

Every host token gives one ``rmw_regs_result_valid`` pulse in its S7 cycle,
S0 + 7. The result carries the opcode and the fields the command produces,
and every other field is 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Fields
   * - ``ENTRY_WRITE`` to ``LOOKUP``
     - ``table_result`` as the table delivered it
   * - ``CONFIG_READ``
     - ``config_word``, reserved bits included
   * - ``STATE_READ``
     - ``state`` and ``alarm_flag`` as seen at S6
   * - ``CONFIG_WRITE``, ``STATE_RESET``
     - None

A state reset clears ``state_valid`` and ``armed`` and keeps ``st_num``,
``sq_num`` and ``deadline``. A ``STATE_READ`` after it shows the last
counters and deadline with both flags clear.

Frame results
-------------

Every frame token gives one ``rmw_verdict_result_valid_s9`` pulse in cycle
S0 + 9. The reason is, in this order, the parser reason when ``goose_ok`` is
0 (whatever ``hit`` says), ``UNMATCHED`` when the table found no entry, then
``SIMULATION``, ``CONFREV``, ``NDSCOM`` and the class. ``hit`` is 1 exactly
for reasons 0 to 8, and ``sub_id`` is 0 when ``hit`` is 0.

Initialization
--------------

The stage registers ``init_units_active`` and ``init_units_index`` at its
edge, so the write port clears state word ``init_units_index`` to zero one
cycle after the index is presented, and the last word is cleared in the cycle
in which ``init_units_ready`` rises. Tokens must not arrive before
``init_units_ready``, which the checker asserts. The config array is never
cleared.

Unit boundary
-------------

Every output leaves from a register, and every input reaches a register or
one gate level. The unit layout gives each port that faces another unit half
the period on the far side, so these paths fit whatever the other unit does.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Dir
     - Driven from or first used by
   * - ``table_rmw_token_s3``
     - in
     - S4 registers, through the ``sub_id`` select and the lookup qualifier
   * - ``init_units_active``, ``init_units_index``
     - in
     - Registers in front of the state write port
   * - ``sup_rmw_flag_s6``
     - in
     - The last select of the S6 decision
   * - ``rmw_sup_lookup_valid_s4``, ``rmw_sup_lookup_sub_id_s4``
     - out
     - S4 registers
   * - ``rmw_sup_update_valid_s7``, ``rmw_sup_update_s7``
     - out
     - S7 registers
   * - ``rmw_regs_result_valid``, ``rmw_regs_result``
     - out
     - S7 registers
   * - ``rmw_verdict_result_valid_s9``, ``rmw_verdict_result_s9``
     - out
     - S9 registers

Timing
------

The unit was laid out alone with
``make pnr PNR_TOP=dmp_state_rmw PNR_UTILIZATION=20 PNR_DENSITY=0.45``
and timed with the parasitics extracted from the routed layout. Every net is
routed with no router DRC violation, and it has 9,345 cells after synthesis
and six SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Path group
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
   * - Input to register
     - 1.88 ns
     - 0.80 ns
     - 4.35 ns
     - 0.48 ns
   * - Register to output
     - 3.53 ns
     - 1.47 ns
     - 4.91 ns
     - 0.65 ns
   * - SRAM read
     - 3.84 ns
     - 7.31 ns
     - 9.10 ns
     - 2.69 ns
   * - Register to register
     - 1.59 ns
     - 0.10 ns
     - 8.02 ns
     - 0.08 ns

Verification
------------

The unit testbench (bench ``rmw``) drives tokens on the real slot pattern,
models the supervision unit with random sweeper alarms that respect the
cancel window, and checks every verdict result, every supervision update,
every flag lookup and every host result against a sequential reference that
applies each token alone, in S0 order. It gives the flag of the reference at
S6, and a set flag whenever one of the three tokens ahead wrote the entry, so
a stage that does not ignore the flag then fails. Every test ends by reading
back the state and config of every subscription it used.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``rmw_adjacent``
     - One subscription at every S0 distance from 1 to 12, in pairs and
       runs of four, with state reads and resets in the host slot. It fails
       unless writers at distances 1 to 4 all occurred
   * - ``rmw_rollover``
     - Counter wrap and half-range edges from seven base values, the
       received 0 next to 0xFFFFFFFF, and runs across the wrap
   * - ``rmw_checks``
     - Simulation, confRev and ndsCom failures alone and together, and mode
       changes with and without the clear option between frames
   * - ``rmw_host``
     - Reads of the cleared state after initialization, and every command
       between frames of one subscription in neighbouring slots
   * - ``rmw_late``
     - T at the late edge and at both half-range edges of the deadline, TAL
       of 0 and of 2^32 - 1 ms, sweeper alarms on the same subscription
   * - ``rmw_random``, ``rmw_random_few``, ``rmw_random_many``
     - Full load over 24, 2 and 1,024 subscriptions with time steps
   * - ``rmw_reset``
     - Random traffic with resets in mid-traffic and the initialization
       pass after each

The checker ``dmp_state_rmw_checker`` keeps a shadow of every state word
updated at S6. It asserts that each S6 token sees its shadow entry
(``a_forward_exact``) and that the array holds every entry except one whose
write is still in S7 (``a_array_matches``), besides the result and update
rules above.

``dv/formal/forwarding.sby`` proves both properties with SymbiYosys at 8
subscriptions, for any token sequence, flag input and reset, by k-induction
at depth 16, together with the rule that a token ignores the flag after a
write of its entry by one of the three tokens ahead. It ran in 61 s
(``make formal``). The wrapper ``dv/formal/dmp_forwarding_properties.sv``
holds the same shadow and writes the properties as immediate assertions.
