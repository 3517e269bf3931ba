Corrector
=========

``dmp_tc_corrector`` is the inline transmit path of one port. Every beat that
it keeps is written into a slot of the delay line and leaves through a single
output register, which drives ``tx_out_*``. Alongside the line, a header
walker follows the input, an FCS unit checks the incoming frame, and an
arithmetic unit computes the egress time and the new correctionField.

.. list-table:: Units
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Job
   * - ``dmp_tc_walker``
     - Finds the tags, the EtherType and the common header fields on the
       input, and marks the domainNumber, correctionField and length beats
   * - ``dmp_tc_delay_line``
     - Slots, ages, hold rules, output register, outgoing CRC and FCS
       writing, correctionField substitution
   * - ``dmp_tc_fcs_check``
     - CRC of the incoming frame and its verdict at the tlast
   * - ``dmp_tc_correction``
     - Egress time, residence, checks and the 64-bit sum
   * - ``dmp_tc_crc32``
     - One combinational CRC-32 step over one or two octets

Delay line
----------

The line is a ring of ``DELAY_LINE_BEATS`` slots. A beat accepted in cycle c
is written with age 0, and every slot's age counts up each cycle and stops at
``DELAY_CYCLES`` - 2. The head slot moves into the output register in the
cycle in which its age has reached that value and the register is free (empty,
or taken by the MAC in the same cycle), so a beat that nothing holds is
offered in cycle c + ``DELAY_CYCLES``. A busy stream keeps six beats in the
slots and one in the output register.

The depth and the latency are parameters of ``dmp_tc_corrector``
(``LINE_BEATS``, ``LATENCY``) so that a proof can shrink them. A busy stream
needs ``LATENCY`` beats of room. With fewer than six beats a held first
correctionField beat of a frame with an FCS can no longer see the beat that
settles the frame's length, and the line stalls, so a smaller line is only
useful for frames without a correction.

The corrector counts the beats it holds, in the slots and in the output
register. ``tx_in_tready`` is a flop loaded with "fewer than
``DELAY_LINE_BEATS`` held after this edge", computed without the MAC's next
handshake, so the line never holds more than ``DELAY_LINE_BEATS`` beats.
After reset the output register holds the null abort beat, which is not
counted. ``tx_in_tready`` and ``tx_out_tvalid`` are gated with the
synchronized reset, because both are high in the first cycle after reset and
low before it.

Hold rules
----------

The head moves only when each of these holds:

* its age is ``DELAY_CYCLES`` - 2 and the output register is free,
* with ``FCS_PRESENT`` 1, it is the tlast, or the next beat is the tlast and
  has age 1 or more, or the beat after that has age 1 or more,
* if it carries a correctionField octet of a candidate frame, the length
  decision is known and, for a corrected frame, the sum is ready.

The FCS rule therefore offers the beat three cycles after the waited beat
was accepted. The extra cycle is used by the incoming FCS check, whose
result is written into the tlast slot one cycle after the tlast. The position
of the FCS octets in the head is found from the tlast flag and tkeep of the
head and of the two beats behind it.

A candidate frame is an event message by its EtherType, versionPTP and
messageType, with ``ENABLE`` 1, a domain that passes and a source that calls
for a correction. Its length is settled by the last correctionField beat, or
with ``FCS_PRESENT`` 1 by the second beat after it, or by an earlier tlast.

Correction pipeline
-------------------

The incoming correctionField is shifted in as its four beats are accepted.
The egress arithmetic starts when the MAC takes the first beat (cycle a).
Each add is split into halves of at most 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Edge
     - Step
   * - a
     - Take ``tod_ns[47:0]``
   * - a + 1
     - Add ``TX_LATENCY`` (low half), check the stamp valid bit and the
       epoch against ``step_units_epoch_q``
   * - a + 2
     - High half of the egress time before the offset
   * - a + 3
     - Take ``tx_out_offset``, subtract the ingress time with and without
       ``LINK_DELAY`` (low half)
   * - a + 4
     - High half of both differences
   * - a + 5, a + 6
     - Add the offset to the residence, to the residence with
       ``LINK_DELAY`` and to the egress time
   * - a + 7
     - Compare the residence with ``MAX_RESIDENCE``
   * - later of a + 8 and x + 1
     - Low half of the sum
   * - later of a + 9 and x + 2
     - High half of the sum and the overflow check

The sum registers run every cycle on inputs that hold still once both the
correctionField and the residence are complete, and a two-stage valid flag
follows them. The saturation select is the last gate before the output
multiplexer. A correctionField beat can thus move at edge
max(x + 3, a + 10) and is offered one cycle later, which meets the
specification's readiness exactly.

The frame context (configuration, sideband, ``TX_LATENCY`` and
``LINK_DELAY``) is latched at the first input beat and read by the
arithmetic up to edge a + 7 without a copy. This is safe because a frame
that is corrected or recorded has at least 15 beats. When its first beat
leaves in cycle a, at most its first eight beats are in, so the next frame
cannot start before edge a + 8. Short frames can change the context under
a running pipeline, but their results are never used.

Timing
------

Every output of the block comes from a flop, with ``tx_in_tready`` and
``tx_out_tvalid`` gated by the synchronized reset as described above. The
longest paths are expected to be the output path (slot read, correctionField
select, CRC step of two octets, FCS select into the output register) and
the move decision, which depends on ``tx_out_tready`` and fans out to every
slot pointer and the output register. The 64-bit sum is split into two
32-bit adds with the overflow check after the high half.

One corrector was synthesized alone with Yosys (abc mapping to the slow
library, 1.08 V and 125 C) and timed with OpenSTA at 12.5 ns, with 3 ns of
input delay, 1 ns of output delay and no wire load or buffering.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result
     - Value
   * - Cells, of which flops
     - 6,535, 1,392
   * - Cell area
     - 126,700 um2
   * - Worst register to register path
     - 8.8 ns (slack 3.4 ns)
   * - Worst path from an input (``tx_in_tvalid``)
     - slack 2.3 ns

Both worst paths run through unbuffered nets with fanouts of 30 to 105 (the
slot write enables and the move decision), which placement will buffer. No
layout of the corrector has been made.
