Parser
======

``dmp_hsr_parser`` watches one receive tap and turns each frame into at most
one head descriptor and one end descriptor for the slot scheduler. The top
places three of them, with ``PORT_ID`` 0 (A), 1 (B) and 2 (I). Only A and B
emit head descriptors.

The parser never stalls the tap and holds no frame data beyond the header
fields and the last 10 octets. Every descriptor leaves it exactly two cycles
after the beat that triggers it.

Pipeline
--------

The parser has three steps, named after the cycle t of the triggering beat.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t
     - Counts the octets, captures the header words at their offsets, hashes
       the SA words, shifts the trailer window, applies the tap rule and
       samples ``regs_units_config``, ``tap_tuser`` and the octet count into
       the stage 1 registers.
   * - t + 1
     - Removes the FCS from the length and saturates it at 4,095, checks the
       tag and trailer LSDU sizes,
       takes the trailer from the window, selects the SeqNr by the mode, folds
       the SeqNr into the bucket and builds both descriptors.
   * - t + 2
     - ``parser_sched_head_valid_p2`` or ``parser_sched_end_valid_p2`` is high
       for one cycle with the descriptor in its register.
       ``parser_units_overrun`` pulses here for a dropped descriptor.

The header registers are read in t + 1 without a copy. A frame that starts in
t + 1 only overwrites them at the end of t + 1, so back-to-back frames need no
extra stage.

You can rely on the tap inputs reaching only short logic in cycle t. The
octet count adds 1 and 2 to the registered count in parallel, so ``tap_tkeep``
drives only the final select. The SA hash of one 16-bit word is a fixed XOR
network of that word, XORed into the running hash.

Header walk
-----------

A 13-bit count of the tap octets, the FCS included, locates each 16-bit
header word. It saturates at 8,191, which leaves room for the FCS above the
4,095 octets that N counts. The first beat of a frame is the first valid beat
after a ``tap_tlast`` beat or after reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Octets
     - Use
   * - 0 to 5
     - DA class, by prefix flags. Bit 0 of octet 0 gives multicast or unicast
       on the first beat. The link-local and supervision classes need all 6
       DA octets.
   * - 6 to 11
     - SA, and its share of the bucket hash
   * - 12, 13
     - ``81 00`` sets V = 4, ``89 2F`` marks the frame HSR-tagged
   * - 16, 17 (V = 4)
     - ``89 2F`` marks the frame HSR-tagged
   * - 14 + V, 15 + V
     - Path and LSDU size of the tag, kept only when the frame is tagged and
       the beat holds both octets
   * - 16 + V, 17 + V
     - SeqNr of the tag under the same condition. This beat triggers the head
       descriptor.

Header fields are read from the octets that the tap delivers, FCS or not, and
an octet that the frame does not reach reads as 0. The head descriptor cannot
wait for ``tap_tlast``, so this keeps the head and end descriptors of a frame
consistent.

Trailer and length
------------------

A 10-octet window keeps the last octets of the frame. A full beat shifts it by
two, a ``2'b01`` beat by one. On the ``tap_tlast`` beat the frame length N is
the tap octet count, less 4 with ``FCS_PRESENT`` (and 0 for a frame of 4
octets or fewer), saturated at 4,095 only after the FCS is removed. A frame
of 4,096 tap octets with the FCS therefore has N = 4,092, and every frame of
4,099 tap octets or more with the FCS (4,095 or more without) has
N = 4,095. The trailer is the 6 octets in front of the FCS, taken from the
window wherever the frame ends, so its position does not depend on the
count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Condition
   * - ``tag_good``
     - Tagged, N at least 18 + V and the tag LSDU size equal to N - 14 - V
   * - ``trailer_good``
     - N at least 20 + V, suffix ``88 FB`` and the trailer LSDU size equal to
       N - 14 - V

Because ``trailer_good`` needs 20 octets, window octets left from an earlier
frame never reach a descriptor.

Descriptor fields
-----------------

``frame_config`` is ``ENABLE``, ``MODE`` and ``CUT_THROUGH`` as they stand in
cycle t. ``FCS_PRESENT`` is also sampled in cycle t.

.. list-table:: End descriptor
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``sa``
     - Octets 6 to 11
   * - ``seq``
     - HSR mode: the tag SeqNr (0 when untagged or cut short). PRP mode: the
       trailer SeqNr when ``trailer_good``, else 0.
   * - ``bucket``
     - ``dmp_hsr_bucket(sa, seq)`` of the two fields above
   * - ``sa_hash``
     - ``dmp_hsr_tag_hash({sa, 6'b0})``
   * - ``path``
     - Tag bits 15:12, or 0
   * - ``lan_id``
     - Trailer bits 15:12 when ``trailer_good``, else 0
   * - ``lsdu_size``
     - I: N + 6 - 14 - V modulo 4,096. A and B in HSR mode: the tag LSDU size,
       or 0. A and B in PRP mode: the trailer LSDU size when
       ``trailer_good``, else 0.
   * - ``da_class``
     - As in the header walk
   * - ``hsr_tagged``, ``tag_good``, ``trailer_good``
     - As above, whatever the mode
   * - ``mac_error``
     - ``tap_tuser`` of the ``tap_tlast`` beat
   * - ``head_sent``
     - A head descriptor of this frame left the parser
   * - ``frame_parity``
     - Toggles at the first beat of every accepted frame, 0 after reset, so
       the first frame has parity 1

The head descriptor carries ``sa``, the tag SeqNr, its bucket, ``path``,
``da_class``, ``frame_config`` and ``frame_parity`` with the same rules.

A head descriptor is emitted on A and B only, for an accepted HSR-tagged
frame whose beat holds octet 17 + V, and only when ``MODE`` is HSR and
``CUT_THROUGH`` is set in that cycle. ``ENABLE`` does not gate it, because a
disabled frame still gets its head verdict. In PRP mode or without
cut-through no head descriptor is sent, so no head token reaches the table
and the tap rule counts no head overrun there.

Acceptance and the tap rule
---------------------------

A frame is accepted when ``table_units_ready`` is high in the cycle of its
first beat. Nothing of an ignored frame leaves the parser, and it does not
toggle the parity.

Each kind has a gap counter that saturates at 12. A descriptor is emitted when
at least 12 cycles have passed since the last emitted descriptor of its kind,
and a dropped descriptor does not restart the count. A dropped descriptor
pulses ``parser_units_overrun`` once. When a head and an end descriptor are
dropped on the same beat (a frame that ends on its SeqNr beat), the second
pulse is held for one cycle. A frame reaches its SeqNr beat only after eight
beats without ``tap_tlast``, so the held pulse is out before the next such
pair, and the bound checker asserts it.

Reset
-----

Every control flop has the asynchronous reset. The header registers, the
window and the descriptor registers have none, because they are cleared or
loaded at the first beat of a frame before a descriptor reads them. After
reset the first valid beat starts a frame, so a beat in the first cycle after
reset is the first beat of a frame. A frame cut by the reset is seen as a new
frame from its next beat.

Verification
------------

``dmp_hsr_parser_checker`` is bound to every parser. It asserts the two-cycle
relation to the ``tap_tlast`` and SeqNr beats, the tap rule on the outputs,
the bucket and SA hash of every descriptor, zero fields where the frame has
none, the parity of ``head_sent`` and the bound on held overrun pulses.

The unit testbench (``dv/hsr/unit/parser``) drives all three ports with an
octet-level reference model written from the interface specification. It
checks every field of every descriptor and every overrun pulse in its exact
cycle. Run it with ``python3 dv/run_tests.py --bench hsr_parser``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``hsr_parser_directed``
     - Each frame kind, DA class, LSDU and LanId fault, MAC error and odd
       length, in HSR, HSR without cut-through, PRP with FCS and disabled
   * - ``hsr_parser_random``
     - Random HSR, PRP, plain and runt frames with mid-frame idle beats,
       back-to-back frames and configuration changes (seeds 1 to 3)
   * - ``hsr_parser_config``
     - As above, with the configuration changing in every cycle
   * - ``hsr_parser_truncation``
     - HSR and PRP frames, with and without VLAN and FCS, cut at every length
       from 1 to 46 octets
   * - ``hsr_parser_tap_rule``
     - Frames ending on their SeqNr beat back to back, spacing sweeps from 1
       to 14 cycles, short frames with short gaps
   * - ``hsr_parser_ready``
     - Frames before ``table_units_ready``, ready rising in mid-frame and in
       the cycle of a first beat
   * - ``hsr_parser_reset``
     - Resets in mid-frame, frames starting in the first cycle after reset,
       with ready high and low
   * - ``hsr_parser_long``
     - HSR, PRP and plain frames of 4,094 to 4,120 and 8,190 to 8,196 tap
       octets, with and without FCS and VLAN, with LSDU sizes from N
       saturated at 4,095 and from the whole length
