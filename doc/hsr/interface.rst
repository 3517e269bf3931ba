HSR/PRP engine interface
========================

The HSR/PRP engine (``dmp_hsr_top``) decides, for every frame of one
redundancy pair, where the frame goes and how its redundancy tag or trailer is
edited. It watches the receive taps of the two ring or LAN ports, A and B, and
of the interlink I, which is the switch's own side. It runs HSR (IEC 62439-3,
clause 5) or PRP (IEC 62439-3, clause 4), one at a time. The switch buffers,
forwards and edits the frames. The engine never stalls a tap and never
touches frame data.

The block has one clock (``clk``, 80 MHz) and one active-low asynchronous
reset (``rst_n``). Every input is synchronous to ``clk``. A cycle number below
means a rising edge of ``clk``, and "cycle t" is the cycle in which a tap beat
is accepted (``tap_tvalid`` high).

Ports
-----

Arrays of three are indexed A = 0, B = 1, I = 2. Arrays of two are indexed
A = 0, B = 1.

.. list-table::
   :header-rows: 1
   :widths: 26 8 12 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released through a two-stage
       synchronizer
   * - ``tap_tvalid``
     - in
     - 3
     - AXI4-Stream beat valid. The taps have no ``tready`` and are never
       stalled.
   * - ``tap_tdata``
     - in
     - 3 x 16
     - Frame octets, the earlier octet in bits 7:0
   * - ``tap_tkeep``
     - in
     - 3 x 2
     - ``2'b11`` on every beat but the last, which can be ``2'b01``
   * - ``tap_tlast``
     - in
     - 3
     - Last beat of the frame
   * - ``tap_tuser``
     - in
     - 3
     - MAC error, sampled with ``tap_tlast``
   * - ``verdict_head_valid``
     - out
     - 2
     - One-cycle head verdict of A or B
   * - ``verdict_head_forward``
     - out
     - 2
     - Send the frame to the other ring port as it arrives (cut-through)
   * - ``verdict_head_reason``
     - out
     - 2 x 4
     - Reason code
   * - ``verdict_end_valid``
     - out
     - 3
     - One-cycle end verdict of A, B or I
   * - ``verdict_end_dest``
     - out
     - 3 x 3
     - Destination mask {``to_i``, ``to_b``, ``to_a``}, bit 0 is A
   * - ``verdict_end_edit``
     - out
     - 3 x 2
     - Tag or trailer edit: 0 none, 1 strip, 2 add
   * - ``verdict_end_reason``
     - out
     - 3 x 4
     - Reason code
   * - ``verdict_end_seq``
     - out
     - 3 x 16
     - SeqNr of the tag or trailer to add (edit 2), else the frame's own
       SeqNr: that of its complete HSR tag in HSR mode or of its good
       trailer in PRP mode, else 0. A frame that ends inside its SeqNr has
       none.
   * - ``verdict_end_lsdu_size``
     - out
     - 3 x 12
     - LSDU size of the tag or trailer to add (edit 2), else 0
   * - ``ready``
     - out
     - 1
     - High once the initialization pass is done
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 slave, 12-bit address, 32-bit data. ``pprot`` is ignored.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Frame formats
-------------

Octet offsets count from the first octet of the DA. A frame carries an
802.1Q tag when the octets at 12 and 13 are ``81 00``, which moves every later
field by 4 octets (V = 4, else V = 0). The engine does not look past one
802.1Q tag.

HSR tag
   Octets 12 + V and 13 + V are ``89 2F``, which makes the frame HSR-tagged.
   A frame that ends before octet 13 + V is untagged. Octets 14 + V and 15 + V hold the
   path (bits 15:12) and the LSDU size (bits 11:0), octets 16 + V and 17 + V the
   SeqNr, and octets 18 + V and 19 + V the encapsulated EtherType. The path is
   the NetId (bits 15:13) and the LanId (bit 12, 0 for A, 1 for B).

PRP trailer
   The last 6 octets of the frame before the FCS: SeqNr (2 octets), LanId
   (bits 15:12) with LSDU size (bits 11:0), and the suffix ``88 FB``. LanId is
   ``A`` (hex) on LAN A and ``B`` on LAN B.

FCS
   With ``FCS_PRESENT`` set the last 4 octets on the tap are the FCS, and
   every length and trailer position below leaves them out.

LSDU size
   Let N be the frame length in octets, the FCS not counted. An HSR tag is
   good when the frame reaches octet 17 + V and the LSDU size equals
   N - 14 - V. A PRP trailer is good when N is at least 20 + V, the suffix is
   ``88 FB`` and the LSDU size equals N - 14 - V. These are the counts that
   tshark's HSR and PRP dissectors check. An HSR-tagged frame that ends before
   the end of its SeqNr, or whose LSDU size is wrong, has a bad tag.

An HSR-tagged frame is handled by the tag rules below whatever its DA, so
the link-local rows apply to untagged frames only, and an HSR-tagged
link-local frame from I is ``TAGGED_IN``.

DA class
   ``01-15-4E-00-01-xx`` is supervision, ``01-80-C2-00-00-00`` to
   ``01-80-C2-00-00-0F`` is link-local, any other DA with bit 0 of its first
   octet set is multicast, and the rest is unicast. Only link-local changes a
   verdict. The engine keeps no proxy node table, so a unicast frame is
   forwarded around the whole ring and removed by its source, and the switch
   behind I filters what it delivers.

Verdicts
--------

Every frame whose first beat comes after ``ready`` rose gets exactly one end
verdict, in cycle t + 20, where t is the cycle of its ``tap_tlast`` beat
(L_E = 20). In HSR mode with ``CUT_THROUGH`` set, every HSR-tagged frame on A
or B that reaches the end of its SeqNr also gets exactly one head verdict, in
cycle t + 20, where t is the cycle of the beat that holds octet 17 + V
(L_H = 20). The two latencies hold for every frame, port and load, with no
variation. A frame that breaks the tap rule below gets no verdict of the kind
that it broke.

The tap rule: the beats that complete two head descriptors of one port must
be at least 12 cycles apart, and so must the ``tap_tlast`` beats of one port.
A 1 Gb/s MAC meets the rule, because even a one-octet fragment takes 168 ns
on the wire with preamble and gap. A frame that breaks it loses that verdict,
increments the port's overrun counter and sets ``IRQ_STATUS.OVERRUN``. The
spacing is measured from the last descriptor of that kind that was kept, so a
dropped descriptor does not restart it. A frame that ends on its SeqNr beat
and breaks both rules counts two overruns.

The head descriptor is made on the tap beat that holds octet 17 + V, before
the parser can know where the frame ends. With ``FCS_PRESENT`` set, a runt
whose SeqNr octets turn out to be its FCS still gets a head verdict, and its
end token finds a bad tag and takes the head token's flags back. Header
fields are read from the octets as they arrive, and an octet that the frame
never reached reads as 0. A DA is link-local or supervision only when all six
of its octets arrived. N counts at most 4,095 octets, and the LSDU size of a
frame from I is taken modulo 4,096.

``ENABLE``, the mode and ``CUT_THROUGH`` apply to a verdict as they stand in
the cycle of the beat that starts it (the SeqNr beat for a head verdict,
``tap_tlast`` for an end verdict). An end verdict takes
``OPTIONS.UNTAGGED_DELIVER`` as it stands in its token's decision cycle, two
cycles after its slot (see "Ordering"), so a write whose access cycle is at
most one cycle after the slot applies to it. While ``ENABLE`` is 0 every
frame still gets its verdicts, with reason ``DISABLED``, no destination, no
edit and no table access.

Reason codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Meaning
   * - 0
     - ``ACCEPT``
     - Forwarded or delivered as the rules below say
   * - 1
     - ``DUPLICATE``
     - A copy already sent that way or already delivered
   * - 2
     - ``OWN``
     - An HSR frame that this node sent, back from the ring
   * - 3
     - ``LINK_LOCAL``
     - Link-local DA, never forwarded on the ring
   * - 4
     - ``UNTAGGED``
     - Untagged frame on an HSR ring port
   * - 5
     - ``BAD_TAG``
     - HSR tag with a wrong LSDU size, or a frame that ends inside its tag
   * - 6
     - ``MAC_ERROR``
     - ``tap_tuser`` set on the last beat
   * - 7
     - ``DISABLED``
     - ``ENABLE`` was 0
   * - 8
     - ``NO_TRAILER``
     - PRP frame on A or B without a good trailer
   * - 9
     - ``TAGGED_IN``
     - HSR-tagged frame from I in HSR mode, discarded
   * - 10
     - ``FRAME_ENDED``
     - Head verdict of a frame whose end token was taken first (see
       "Runt frames")

HSR mode
~~~~~~~~

A frame from A is described below. A frame from B is the mirror image, with
A and B, ``seen_a`` and ``seen_b``, ``sent_a`` and ``sent_b`` swapped. The
entry is the table entry of {SA, SeqNr}. A head token that misses inserts the
entry.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Frame from A
     - Head verdict (cut-through on)
     - End verdict
   * - HSR-tagged, entry ``own``
     - no forward, ``OWN``, sets ``seen_a``
     - no destination, ``OWN``, counts ``CntOwnRxA``
   * - HSR-tagged, ``sent_b`` clear
     - forward to B, ``ACCEPT``, sets ``sent_b`` and ``seen_a``
     - to I with the tag stripped and ``ACCEPT`` if ``delivered`` is clear,
       else no destination and ``DUPLICATE``. Sets ``seen_a`` and
       ``delivered``, inserting the entry if it left the table after the
       head token
   * - HSR-tagged, ``sent_b`` set
     - no forward, ``DUPLICATE``, sets ``seen_a``
     - as in the row above
   * - Untagged, link-local DA
     - none
     - to I, no edit, ``LINK_LOCAL``
   * - Untagged, other DA
     - none
     - to I if ``OPTIONS.UNTAGGED_DELIVER`` is set, else no destination,
       ``UNTAGGED``
   * - Bad tag, or MAC error whatever the tag and DA (untagged and
       link-local frames included)
     - as above, if the tag was complete
     - no destination, ``BAD_TAG`` or ``MAC_ERROR`` (MAC error wins), counts
       ``CntErrorsA``, sets no flag, and takes back the flags that its own
       head token changed from clear to set, in the entry of its key

With ``CUT_THROUGH`` clear, or in PRP mode, the parser makes no head
descriptor, so there is no head verdict. In HSR mode the end token then makes
the head token's decision and flag updates as well (``OWN``, ``sent_b`` and
``seen_a``), so a frame with a MAC error or a bad tag is never forwarded, and
the end verdict carries ``to_b`` together with ``to_i``. Its reason is the one
that the end verdict has with cut-through on, so it describes the copy to I: a
frame forwarded to B but not delivered has reason ``DUPLICATE``. An end token makes
the forward decision in the same way whenever its frame had no enabled head
token: a runt (see "Runt frames"), a head descriptor lost to the tap rule, or
a frame whose SeqNr beat came while ``ENABLE`` was 0 and whose ``tap_tlast``
came after it was set. An end verdict that forwards to B keeps the tag on
that copy and strips it on the copy to I (edit 1 applies to I only), and an
end verdict without ``to_i`` has edit 0.

The end token of a good tagged frame counts ``CntMultiA`` when ``seen_a`` was
already set before this frame (by an earlier frame from A), else
``CntDuplicateA`` when ``delivered`` was already set. PRP counts the same way.
An own frame counts ``CntOwnRxA`` in place of both. A MAC error never sets
``delivered``, so the good copy from the other port is still delivered.

A frame from I takes the next SeqNr from the sequence counter in its end
token and inserts {SA, SeqNr} with ``sent_a``, ``sent_b``, ``delivered`` and
``own`` set, or sets those flags in the entry when the key is already there
(an errored ring frame whose SeqNr was corrupted into the next own SeqNr can
have made it). Its end verdict sends it to A and B with edit 2, the SeqNr and
the LSDU size N + 6 - 14 - V of the tagged frame. The switch writes path
NetId ``OPTIONS.NET_ID`` with LanId 0 on A and 1 on B. A link-local frame from
I goes to A and B with no edit, reason ``LINK_LOCAL``, and takes no SeqNr. An
HSR-tagged frame from I is discarded with ``TAGGED_IN`` and counts
``CntErrorsC``. A frame from I with a MAC error is discarded with
``MAC_ERROR``, takes no SeqNr and counts ``CntErrorsC``.

PRP mode
~~~~~~~~

There are no head verdicts. A frame from A (B is the mirror image) with a good
trailer and no MAC error looks up its entry:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Entry of {SA, SeqNr}
     - End verdict
   * - none, or ``delivered`` clear
     - to I with the trailer stripped, ``ACCEPT``, inserts or sets
       ``seen_a`` and ``delivered``
   * - ``delivered`` set, ``seen_a`` clear
     - no destination, ``DUPLICATE``, sets ``seen_a``, counts
       ``CntDuplicateA``
   * - ``delivered`` set, ``seen_a`` set
     - no destination, ``DUPLICATE``, counts ``CntMultiA``

A good trailer whose LanId is not ``A`` on port A (or not ``B`` on port B)
counts ``CntErrWrongLanA`` (B) and is otherwise handled as above. A frame
without a good trailer goes to I with no edit and ``NO_TRAILER``, with no
lookup, and a link-local one with ``LINK_LOCAL``. A frame with a MAC error is
discarded with ``MAC_ERROR``, counts ``CntErrorsA`` and makes no lookup.

A frame from I takes the next SeqNr, inserts nothing, and goes to A and B with
edit 2, the SeqNr and the LSDU size N + 6 - 14 - V. The switch appends the
trailer with LanId ``A`` on A and ``B`` on B. A link-local frame from I goes
to A and B with no edit and takes no SeqNr.

Duplicate table
---------------

The table holds 1,024 buckets of 5 entries. The key is {SA, SeqNr}, 64 bits
with the SA in the upper 48. The bucket of a key is
``CRC10(key[63:10]) ^ SeqNr[9:0]``, with CRC10 the CRC of polynomial
``x^10 + x^9 + x^5 + x^4 + x + 1`` (``0x233``) over the 54 bits, most
significant first, from a zero remainder and with no final inversion. An entry
stores ``key[63:10]`` as its tag, so the bucket and the tag give back the
whole key, and a hit is an exact compare of all 64 bits.

An entry has the flags ``seen_a``, ``seen_b``, ``sent_a``, ``sent_b``,
``delivered`` and ``own``, and a 16-bit age stamp. It is free when no flag is
set. The stamp is bits 27:12 of a cycle counter that starts at 0 when ``ready``
rises, so one unit is 4,096 cycles (51.2 us). The parameter ``STAMP_UNIT``
of ``dmp_hsr_top`` (default 4,096) changes the unit for testbenches that take
the stamp through its wrap, and every other value leaves this specification's
time scale. A token stamps and compares
ages with the counter of its decision cycle, two cycles after its slot. An entry is expired when the
current stamp minus its stamp, modulo 2^16, is at least ``FORGET_TIME``. An
expired entry never matches, even before the sweeper frees it, so a copy
that comes after its entry expired is taken as a first copy and inserted
again. An
entry's age counts from its insertion, and a hit changes only its flags.

A token that misses inserts into the way of the expired entry of its own key
when the bucket holds one, else into the lowest free way, else the lowest
expired way, else the way with the oldest stamp (the largest age, the lowest
way on a tie). The replaced entry leaves the table. A bucket therefore never
holds two entries of one key, live or expired, and a host read shows a key in
one way at most. A raise of ``FORGET_TIME`` or a wrap of the stamp can make
only that one entry match again. An entry that leaves the table with exactly
one of ``seen_a`` and ``seen_b`` set counts ``CntUniqueA`` or ``CntUniqueB``
when it leaves by sweep, by eviction or by reuse of its expired way, also
when its own key reuses the way. An
entry that is evicted before it expires while it still waits for a copy
(PRP: exactly one of ``seen_a``, ``seen_b`` set; HSR: not both set, own
entries included) counts ``CNT_LIVE_EVICT`` and sets
``IRQ_STATUS.LIVE_EVICT``. A flush and a take-back free entries without
counting.

The sweeper visits bucket k, k + 1, ... in the maintenance slots that carry
no host read. A host read never takes two maintenance slots in a row, so the
sweeper gets at least every second slot whatever the host does, and it visits
every bucket within 2 x 1,024 periods (307 us). On each visit it frees every
expired entry of the bucket in one write-back, and counts each of them that was
seen on one LAN only in ``CntUniqueA`` or ``CntUniqueB``, so one visit can add
up to five to the two counters together. An expired entry is therefore freed
at most 2 x 1,024 periods after it expired, long before its age can wrap
around the 16-bit stamp, so the modulo compare is safe.

The one exception to duplicate discard that the standard allows: a source that
reuses a SeqNr within ``FORGET_TIME`` has its frame taken as a duplicate.
``FORGET_TIME`` must be shorter than 65,536 frame intervals of the fastest
source.

Ordering
--------

The engine works in periods of 12 cycles. A token uses one even cycle of the
period in the order A-head (k = 0), B-head (1), A-end (2), B-end (3), I-end (4)
and maintenance (5), and the odd cycles carry the table write-backs. If
``ready`` rises in cycle R, the slots of kind k are the cycles
R + 12n + 2k. A descriptor whose beat is in cycle t takes the first slot of
its kind at or after cycle t + 4, so it waits w = 0 to 11 cycles, and the
tokens are decided in the order of their slots. Each port holds one pending
descriptor of each kind.

Every table change happens in token order at one decision stage. A token sees
the effect of every token taken before it, including the one taken two
cycles earlier whose write-back had not yet reached the SRAM. So two copies
of one frame on A and B, even in adjacent slots of one period, are decided
one after the other, and exactly one of them is the first copy.

The head token's outcome (the flags it set and whether it inserted, and into
which way) is kept per port for the end token of the same frame, so that a
MAC error or a bad tag takes back exactly what that frame's head token did.

An end token looks its key up again and does not rely on what its head token
found. A good end token that misses, because the entry left the table after
its head token, inserts the entry with the flags that it sets. A take-back
clears only the flags that the head token changed from clear to set, and an
entry with no flag left is free.

A ``SEQ_COUNTER`` write is taken into the counter in the next maintenance
slot. Which frame from I takes the written value is defined only when no
enabled frame from I is in flight, so write it at least 24 cycles after
``ENABLE`` went to 0. A flush takes the SRAM for 1,024 cycles, and a token
decided during it is handled as disabled (reason ``DISABLED``). This holds
for every token whose slot comes in the access cycle of the accepted
``FLUSH`` write or later, and a token whose slot comes earlier is decided as
usual. Only frames that started before ``ENABLE`` went to 0 can meet a flush
in this way.

Runt frames
~~~~~~~~~~~

A frame whose ``tap_tlast`` beat comes within 11 cycles of its SeqNr beat
(shorter than about 42 octets) can have its end token taken before its head
token. That end token acts as with ``CUT_THROUGH`` clear and makes the
forward decision itself, and the head token taken after it changes nothing:
its head verdict has no forward and reason ``FRAME_ENDED``. Which of the two
tokens goes first follows from the slot phase, so such a frame is forwarded
toward the other ring port at most once either way.

Registers
---------

Addresses are byte offsets. Every access completes with no wait state once
the core is out of reset. Bits that a register does not list read as 0 and
are ignored on a write. ``pslverr`` is raised for an unlisted or misaligned
offset, a write to a read-only register, and the cases listed with each
register, and an access with ``pslverr`` changes nothing. ``pstrb`` must be
``4'hF`` for a write, else ``pslverr``. A read returns the register values of
its setup cycle, while a write is checked against the state of its access
cycle and is in force from the cycle after it. A read of ``STATUS`` whose
setup cycle comes before ``ready`` rises therefore returns ``READY`` 0, even
when a table command written in the same access cycle would be accepted.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x48530100``
   * - 0x004
     - ``CTRL``
     - RW
     - [0] ``ENABLE`` (reset 0), [1] ``MODE`` (0 HSR, 1 PRP, reset 0),
       [2] ``CUT_THROUGH`` (reset 1), [3] ``FCS_PRESENT`` (reset 0). A write
       that changes ``MODE``, ``CUT_THROUGH`` or ``FCS_PRESENT`` while
       ``ENABLE`` is 1 gets ``pslverr``, also when it clears ``ENABLE`` in
       the same write, so you clear ``ENABLE`` first and change the mode in a
       second write. A write that sets ``ENABLE`` while a flush runs gets
       ``pslverr``.
   * - 0x008
     - ``OPTIONS``
     - RW
     - [2:0] ``NET_ID`` (reset 0), [4] ``UNTAGGED_DELIVER`` (reset 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``READY``, [1] ``FLUSH_BUSY``, [2] ``READ_BUSY``
   * - 0x010
     - ``FORGET_TIME``
     - RW
     - [14:0] in units of 4,096 cycles (reset 7,813, 400 ms). Bits 31:15
       must be 0, else ``pslverr``.
   * - 0x014
     - ``SEQ_COUNTER``
     - RW
     - [15:0] the SeqNr that the next frame from I takes (reset 0). A write
       while ``ENABLE`` is 1 gets ``pslverr``.
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - [0] ``LIVE_EVICT``, [1] ``OVERRUN``, [2] ``FLUSH_DONE``,
       [3] ``READ_DONE``. Sticky. An event in the cycle of the clearing write
       stays set.
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - Same bits, reset 0
   * - 0x020
     - ``TABLE_CMD``
     - RW
     - Write: [9:0] bucket, [16] ``READ``, [17] ``FLUSH``, one of the two set.
       Read: [9:0] bucket of the last read. ``READ`` before ``ready`` or while
       a read or a flush runs gets ``pslverr``. ``FLUSH`` before ``ready``,
       while ``ENABLE`` is 1 or while a read or a flush runs gets ``pslverr``.
   * - 0x024
     - ``COUNT_CLEAR``
     - WO
     - Writing 1 to bit 0 clears every counter. A count of the same cycle is
       lost. Reads return 0.
   * - 0x040 + 16w
     - ``TABLE_DATA``
     - RO
     - Way w (0 to 4) of the last read bucket: +0 tag bits 31:0, +4 tag bits
       53:32, +8 flags {``seen_a``, ``seen_b``, ``sent_a``, ``sent_b``,
       ``delivered``, ``own``} in bits 5:0, +12 age stamp in bits 15:0. All 0 until the first read
       completes. A free entry reads as 0.
   * - 0x100 + 4c
     - counters
     - RO
     - 32-bit counter c as listed below, wrapping

A host read takes the next maintenance slot, unless the slot before that one
carried a host read, in which case the slot goes to the sweeper and the read
takes the one after. A host read therefore waits at most two periods
(24 cycles), and copies the bucket as the table holds it after every token
decided before it.
``STATUS.READ_BUSY`` is high from the write until the data is in
``TABLE_DATA``, when ``IRQ_STATUS.READ_DONE`` is set.

A flush clears every bucket, one per cycle, in 1,024 cycles. For a ``FLUSH``
write in access cycle w, a read whose setup cycle is w + 1 to w + 1,027 sees
``STATUS.FLUSH_BUSY`` 1, which covers the last write-backs in the pipeline,
and a read from setup cycle w + 1,028 sees 0. Reads from setup cycle
w + 1,029 see ``IRQ_STATUS.FLUSH_DONE``.

A write of ``ENABLE`` = 0 that leaves the other ``CTRL`` fields as they are
is always accepted. A token whose starting beat (the SeqNr beat or
``tap_tlast``) came with ``ENABLE`` = 1 finishes as an enabled token,
unless its slot comes at or after an accepted ``FLUSH`` write (see
"Ordering").

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - c
     - Name
     - Counts
   * - 0, 1
     - ``CntTxA``, ``CntTxB``
     - Copies sent to A or B: head verdicts with forward, and end verdicts
       with ``to_a`` or ``to_b``
   * - 2
     - ``CntTxC``
     - End verdicts with ``to_i``
   * - 3, 4
     - ``CntRxA``, ``CntRxB``
     - Enabled end verdicts of frames with a good tag (HSR) or a good trailer
       (PRP) and no MAC error
   * - 5
     - ``CntRxC``
     - Enabled end verdicts of frames from I with no MAC error
   * - 6, 7, 8
     - ``CntErrorsA``, ``B``, ``C``
     - Enabled end verdicts with ``MAC_ERROR``, ``BAD_TAG`` or ``TAGGED_IN``
   * - 9, 10
     - ``CntErrWrongLanA``, ``B``
     - PRP good trailers with the other LAN's LanId
   * - 11, 12
     - ``CntUniqueA``, ``B``
     - Entries that leave the table seen on one LAN only
   * - 13, 14
     - ``CntDuplicateA``, ``B``
     - Copies discarded because the other port's copy was delivered
   * - 15, 16
     - ``CntMultiA``, ``B``
     - Copies of a frame already seen on the same port
   * - 17, 18
     - ``CntOwnRxA``, ``B``
     - Own HSR frames back from the ring (end verdicts)
   * - 19
     - ``CNT_LIVE_EVICT``
     - Live evictions as defined above
   * - 20, 21, 22
     - ``OVERRUN_A``, ``B``, ``I``
     - Descriptors lost to the tap rule

Reset and initialization
------------------------

While ``rst_n`` is low and for two cycles after it rises, the taps are
ignored, every verdict output, ``ready``, ``irq`` and ``pready`` are low and no
APB transfer completes. Then an initialization pass of 1,024 cycles clears
every bucket, and ``ready`` rises in cycle r + 1,026, where r is the first
cycle with ``rst_n`` high. Registers answer APB as soon as the core is out of
reset, but table commands get ``pslverr`` until ``ready`` is high. Frames whose
first beat comes before ``ready`` rises get no verdict. The slot period, the
age counter and the sweeper start in the cycle in which ``ready`` rises.

A reset in mid-traffic discards every frame in flight (no verdict), every
pending host read and flush, every table entry and every counter, and returns
every register to its reset value.
