Frame parser
============

``dmp_frame_parser`` turns the beats of one tap into one frame descriptor.
The block has eight instances, one per port. The parser never stalls the
tap. It registers every beat at its input and walks every frame two octets
per cycle as the beats arrive, so the descriptor is ready three cycles after
the tlast beat whatever the frame length.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``rtl/dmp_frame_parser.sv``
     - Framing, acceptance, MAC error checks, tap rule, TAL scaling, final
       checks, hashes and the descriptor register
   * - ``rtl/dmp_parser_walker.sv``
     - Ethernet and GOOSE header walk, BER walk of the goosePdu, field
       extraction
   * - ``dv/checkers/dmp_frame_parser_checker.sv``
     - Reference framing and tap rule, descriptor timing and content rules
   * - ``dv/unit/parser/``
     - Unit testbench with its own reference parser and frame generator

Input register
--------------

Every tap signal, ``tod_ns`` and ``init_parser_ready`` pass through one flop
stage at the parser's input, so a tap port drives nothing but flops. The
registered valid and ready bits are reset. The data, keep, last and user
bits load only on a valid beat, and ``tod_ns`` only on a valid tlast beat,
where it holds the frame's T until the final checks take it. The rest of the
parser sees each beat one cycle after the tap presented it, and the signals
of that cycle carry the suffix ``_p0``. Ready is registered beside the beat,
so a frame is still accepted by the ready level of the cycle in which its
first beat was at the tap.

Framing and acceptance
----------------------

Beats with ``tap_tvalid`` low are ignored. The parser tracks the frame
boundaries itself (a beat after a tlast beat starts a frame) and samples
``init_parser_ready`` on the first beat of each frame. A frame whose first
beat saw ready low is walked like any other, but its tlast gives neither a
descriptor nor an overrun and does not count for the tap rule.

The tap rule uses a counter of the cycles since the last accepted tlast,
which saturates at 9 and resets to 9. A tlast that finds the counter below 9
gives a one-cycle ``parser_regs_overrun`` pulse in cycle t0 + 3 and no
descriptor.

MAC errors are collected over the frame: ``tap_tuser`` on any beat, a
``tap_tkeep`` other than ``2'b11`` on a beat that is not the last, a
``tap_tkeep`` other than ``2'b11`` or ``2'b01`` on the last beat, and a beat
that holds octets 65,534 and 65,535 without being a one-octet last beat,
which makes the frame longer than 65,535 octets.

Reset clears every control flop, so a frame in flight gives no descriptor.
The registered valid bit is among them, so a beat that sits in the input
register when reset asserts is dropped and never reaches the walker, even
when it is a tlast beat. After reset the parser takes the next beat as the
first beat of a frame.
Ready stays low for the initialization pass, so the tail of a frame that was
in flight at reset starts while ready is low and is ignored up to its tlast.
Only a tap that paused inside a frame for the whole pass (about 1,026
cycles) would have the rest of that frame parsed as a new frame.

Walker
------

The walker holds one state for the first octet of the next beat (octet A,
``tdata[7:0]``). Octet B gets its role from that state and from octet A in
the same cycle, and the state for the next beat follows from octet B.

The Ethernet and GOOSE headers always start on a beat boundary, so their
states move one beat at a time: three beats of DA, three of source MAC, the
EtherType, the tag control and inner EtherType of a tagged frame, APPID,
Length and the two reserved words. The goosePdu tag therefore always sits in
octet A. From there the BER states are tag, first length octet, high and low
octets of a long-form length, content, pdu end, done and stop.

The walker never compares a position against an end that is computed in the
same cycle. It keeps three signed 17-bit distances, each counted from the
current octet A.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Distance to
   * - ``element_left_q``
     - The end of the content of the current child
   * - ``pdu_left_q``
     - The end of the goosePdu
   * - ``apdu_left_q``
     - The APDU end, Length octets after the first APPID octet

All three drop by 2 on every beat. A length that completes loads the
element distance (and the pdu distance for the goosePdu itself) with the
length, less one if it completed on octet A. The next-state logic compares
the registered distances against 1 and 2 only, which tells whether the
content ends on octet A or B and whether the next tag position is the pdu
end.

A length octet is outside its parent when the parent distance, taken at
that octet, is zero or negative. That is a comparison of a registered
distance against 0 and 1 as well.

The checks that need a full comparison are deferred by one cycle. A child
fits when its element distance is at most the pdu distance, and the
goosePdu ends at the APDU end when the pdu and APDU distances are equal.
Both are compared from registers in the cycle after the length completed.
A failure there replaces any error found on later octets in the meantime,
so the reason stays the first error in wire order.

Integer content is shifted into a 32-bit accumulator one or two octets per
beat and written to its field register when the content ends, so a
five-octet integer keeps its low 32 bits. A boolean is true when its content
octet is not zero. The field order is kept as two 12-bit masks, the fields
seen so far and the fields that may come next, both looked up from the tag
of the last field.

Final checks and descriptor
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t0
     - The tap presents the tlast beat, and the input register takes it with
       ``tod_ns``
   * - t0 + 1
     - The walker steps over the tlast beat. The first error, whether the
       walk ended complete, the armed deferred checks, the MAC error and the
       registered ``tod_ns`` are registered
   * - t0 + 2
     - The deferred checks are resolved and the reason is chosen: MAC
       error, then the deferred BAD_LENGTH, then the first error, then
       TRUNCATED for an incomplete walk. The hashes are computed from the key
       registers and the descriptor register is loaded
   * - t0 + 3
     - ``parser_sched_valid_p2`` or ``parser_regs_overrun`` is high for one
       cycle

The stage suffixes count from the walker's cycle, so ``_p2`` outputs are
valid in t0 + 3. The next frame can start at the tap in cycle t0 + 1. Its
first beat only changes the walker registers at the end of cycle t0 + 2, so
the final checks still see the finished frame.

TAL is scaled in two registered steps, 15 x 2^16 + 265 x 2^6 = 1,000,000,
as shifts and adds. A frame that parses has at least 17 octets after TAL,
so ``tal_ns`` is settled long before its tlast.

The descriptor register only loads for an accepted frame and holds its value
until the next one. Its fields are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``timestamp``
     - ``tod_ns`` in the tlast cycle, for every frame
   * - ``goose_ok``
     - 1 for a GOOSE frame that parsed without error
   * - ``parse_reason``
     - 0 when ``goose_ok`` is 1, otherwise NON_GOOSE, MAC_ERROR or the
       malformed reason
   * - Key, hashes, counters, flags, ``tal_ns``
     - The extracted values when ``goose_ok`` is 1, otherwise 0

Error positions
---------------

The first error in wire order is the one found at the earliest octet. The
table gives the octet at which each error is found.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Reason
     - Found at
   * - NON_GOOSE
     - The second octet of the EtherType, or of the inner EtherType of a
       tagged frame
   * - BAD_LENGTH, MISSING_FIELD
     - The second octet of Length, for a Length below 8 or of exactly 8
   * - UNKNOWN_FIELD, MISSING_FIELD
     - The tag octet
   * - BAD_LENGTH
     - A length octet at or past the end of its parent, which is the APDU
       end for the goosePdu and the goosePdu end for a child
   * - UNSUPPORTED_LENGTH
     - The first length octet
   * - BAD_LENGTH
     - The last length octet, when the goosePdu would not end at the APDU
       end or a child would end beyond the goosePdu end
   * - BAD_VALUE
     - The last length octet for a wrong size, the first content octet for
       a five-octet integer without a leading zero
   * - MISSING_FIELD
     - The goosePdu end, when allData was not seen
   * - TRUNCATED
     - The end of the frame, when the walk is neither complete nor stopped

A length octet past the end of its parent gives BAD_LENGTH before its value
is looked at, so it wins over UNSUPPORTED_LENGTH on the same octet, and the
frame must still hold the octet (otherwise the reason is TRUNCATED). When a
child both ends beyond the goosePdu and has a wrong size, both are found at
its last length octet and the reason is BAD_LENGTH. Long-form lengths need
not be minimal (``0x81 0x05`` is accepted), and integers of one to four
octets may have leading zero octets.

Timing
------

The walker loop runs from the state register through the decode of octet
A, the role of octet B, the decode of octet B and the next-state multiplexer.
It contains no adder and no wide comparison. Generic synthesis with Yosys
gives 31 gate levels on it. The distance updates contain one 17-bit
decrement after a two-way multiplexer. The descriptor path in t0 + 2
contains one 17-bit comparison, the reason priority, the field masking and
the two XOR trees of the hashes.

The walker loop starts at the input register, not at the tap ports. Before
the register, a tap input reached the walker state through about twenty
gate levels with only 70 percent of the period left by the switch's input
budget, and the whole design missed setup on it after global placement.

Verification
------------

The unit testbench (bench ``parser``) drives the tap from a frame generator
and predicts every descriptor with a reference parser written octet by
octet from the specification. The reference computes the hashes with its
own bit-serial CRC and checks it against the examples of the specification.
The scoreboard expects a descriptor or an overrun in exactly cycle t0 + 3
and nothing in any other cycle. Idle cycles carry random noise on every tap
signal.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus
   * - ``parser_random``
     - 10,000 frames: well-formed GOOSE frames with random fields, widths,
       length forms, optional fields, tags, padding and tvalid gaps, mixed
       with non-GOOSE, malformed and short random frames
   * - ``parser_malformed``
     - 10,000 frames, each with one defect in turn, and every reason seen at
       least 20 times
   * - ``parser_truncation``
     - Twelve well-formed frames cut at every octet count up to the APDU end
   * - ``parser_tap_rule``
     - 4,000 short and long frames with tlast spacings of 1 to 12 cycles
       after the last accepted tlast, at least 300 overruns and 300 frames
       at exactly 9 cycles
   * - ``parser_reset``
     - 120 resets, followed by traffic while ready is low. Every fourth
       reset asserts in the cycle after a tlast beat, while that beat is in
       the input register, and the others at random points of a frame
   * - ``parser_directed``
     - The hash examples, TAL and counters at 0 and 0xFFFFFFFF, Length 0 to
       12, frames of 1 to 30 octets, and frames of 65,534, 65,535 and 65,536
       octets
   * - ``parser_all``
     - The directed frames, then shorter runs of every test above in one
       simulation, for one-line RTL faults

You run them with ``python3 dv/run_tests.py --bench parser``. Every test
starts traffic while ready is low, so its first frames are
ignored. At the last ``make coverage``, which ran before the input register
was added, the tests gave 100% line and branch coverage of the parser RTL.

The checker follows the framing and the tap rule on its own from the tap
ports and asserts one descriptor for every accepted tlast exactly three
cycles later, an overrun
only for a tlast that breaks the tap rule, nothing before ready, the
timestamp of the tlast cycle, a reason that agrees with ``goose_ok``, zero
fields unless the frame parsed, and hashes that match the key. It also
asserts that the registered valid bit is low in every cycle with reset
asserted and follows ``tap_tvalid`` by one cycle otherwise, and it compares
the parser's framing state with its own, delayed by the input register.

The checker also asserts the hold that the slot scheduler relies on:
``parser_sched_desc_p2`` changes only in a cycle in which
``parser_sched_valid_p2`` is high, and two valid pulses are at least 9
cycles apart. A descriptor therefore stays in place for every cycle of its
slot wait, and the scheduler reads it there instead of keeping a copy.

With ``FORMAL`` defined, the same properties are immediate assertions, with
invariants that tie the descriptor age to the tap gap. Under the
environment of a reset in the first cycle and a ready that rises once,
SymbiYosys proves the timing properties and the hold without a bound by
k-induction of depth 7 (smtbmc with bitwuzla), with the three content
assertions left out, and finds no failure of any property in a bounded run
to a depth of 24. These runs are not part of ``make formal``.
