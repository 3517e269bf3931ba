Slot scheduler
==============

``dmp_hsr_scheduler`` gives every descriptor of the three parsers a fixed
slot on the duplicate table. It counts a period of 12 cycles from the cycle in
which ``table_units_ready`` rises, keeps one pending register per port and
kind, and drives one token register, ``sched_table_token_s0``, that the table
reads as its stage 0. Tokens use the even positions of the period, and the odd
positions are left to the table write-backs.

.. list-table:: Token kinds and positions
   :header-rows: 1
   :widths: 20 20 60

   * - Kind
     - Position
     - Source
   * - ``KIND_A_HEAD``
     - 0
     - Head descriptor of A
   * - ``KIND_B_HEAD``
     - 2
     - Head descriptor of B
   * - ``KIND_A_END``
     - 4
     - End descriptor of A
   * - ``KIND_B_END``
     - 6
     - End descriptor of B
   * - ``KIND_I_END``
     - 8
     - End descriptor of I
   * - ``KIND_MAINT``
     - 10
     - Host table read when one waits, else a sweep step

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``table_units_ready``
     - in
     - Starts the period. While it is low the position is held at 0 and no
       token is issued.
   * - ``parser_sched_head_valid_p2``, ``parser_sched_head_p2``
     - in
     - Head descriptors in cycle t + 2. Those of port I are ignored.
   * - ``parser_sched_end_valid_p2``, ``parser_sched_end_p2``
     - in
     - End descriptors in cycle t + 2
   * - ``regs_sched_read_valid``, ``regs_sched_read_bucket``
     - in
     - Host read request, held until taken
   * - ``sched_regs_read_taken``
     - out
     - One cycle, in the cycle before the maintenance token that carries the
       read
   * - ``sched_table_token_s0``
     - out
     - Token register, valid for one cycle in its slot

Pending registers and the token register
----------------------------------------

A descriptor valid in cycle t + 2 is written into the pending register of its
port and kind at the end of that cycle, with its wait counter at 0. The counter
counts every cycle that the descriptor stays pending. In the cycle before a
slot of that kind, the pending descriptor is copied into the token register,
so the token shows in slot s and the wait counter has reached
s - (t + 4). That value goes out as ``slot_wait``. The first slot the
descriptor can take is t + 4, because it spends at least cycle t + 3 in the
pending register.

The pending register frees at the edge that loads the token register. With
the tap rule, the next descriptor of the same port and kind comes no earlier
than that edge, so one register per port and kind is enough. If both happen at
the same edge, the old descriptor leaves and the new one is written.

A head token carries the fields of the head descriptor in the end descriptor
layout of the token, with ``hsr_tagged`` set and every field that the head
descriptor lacks at 0. ``head_done`` of a head token is 0.

Runt frames
-----------

An end descriptor of A or B with ``head_sent`` is paired with the head
descriptor of its own frame. That head was captured no later than the end
descriptor, and the head of a later frame cannot come before it, so the head
pending after the edge that captures the end descriptor is its own. The flop
``end_head_pending_q`` of the port records this at that edge and clears when
that head leaves. When the end token is loaded while its own head is still
pending, the end token gets ``head_done`` = 0 and the pending head is marked.
Its token later gets ``frame_ended`` = 1. In every other case an end token
gets ``head_done`` equal to ``head_sent`` of its descriptor, and a head token
gets ``frame_ended`` = 0. An end descriptor without ``head_sent`` marks no
head, and a head that arrives while an end descriptor waits belongs to a
later frame, so the pairing holds whatever descriptors of the port were lost
to the tap rule.

Maintenance slot
----------------

A maintenance token is issued in every period, from the cycle ready rises.
If ``regs_sched_read_valid`` is high in the cycle before the slot and the
previous maintenance token carried no read, the token carries
``host_read`` = 1 with the requested bucket and ``sched_regs_read_taken`` is
high in that cycle. Otherwise the token is a sweep step. The flop
``maint_read_q`` remembers whether the last maintenance token carried a read,
so the sweeper gets at least every second slot, and a read waits at most two
periods.

Checks
------

``dv/hsr/checkers/dmp_hsr_scheduler_checker.sv`` is bound to the unit. It
keeps its own slot position and pending descriptors and asserts that every
token sits in the position of its kind, that every descriptor leaves in the
first slot of its kind at or after t + 4 with the matching ``slot_wait`` (0 to
11), its descriptor and its ``head_done`` and ``frame_ended``, that no
descriptor arrives while its pending register is held, that the
maintenance token comes in every period and carries the host read that was
taken, and that a waiting read is taken in every maintenance slot that does
not follow a read. For ``head_done`` and ``frame_ended`` it numbers the head
descriptors of each port and pairs an end descriptor with ``head_sent`` with
the last of them.

The SymbiYosys job ``dv/formal/dmp_hsr_slots.sby`` proves the scheduler and
``dmp_hsr_verdict`` together, with the table replaced by a three-cycle delay
and the parsers by free inputs that keep the tap rule. It proves that every
token is in the position of its kind with a wait of 0 to 11, that every
descriptor is issued exactly once, its wait plus 2 cycles after its
descriptor, and that every verdict comes exactly L_H or L_E cycles after its
beat with the descriptor's SeqNr and never at another cycle. ``make formal``
runs it with the other jobs, and both of its tasks pass: the proof by
k-induction at depth 24, and the cover task, which reaches the longest wait
and a cycle with a verdict on all five lanes within 40 cycles.
