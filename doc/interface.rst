Durant-MAP interface specification
==================================

Durant-MAP watches the receive side of eight 1 Gb/s switch ports and gives
every frame exactly one verdict, L = 23 core cycles after the frame's last
beat. GOOSE frames are parsed down to the goosePdu fields, matched against
1,024 subscriptions, classified against each subscription's stNum and sqNum
state and mapped to an action. A sweeper watches every subscription's
supervision deadline and reports alarms and clears through a timestamped event
queue. You program the tables and read the queue over APB4.

The block has one clock (``clk``, 80 MHz nominal) and one active-low
asynchronous reset (``rst_n``). Every input is synchronous to ``clk``.

This document is the reference for the ports, the registers, the ordering
rules and the reset behavior. A cycle number below always means a rising edge
of ``clk`` at which the named signal is sampled.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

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
   * - ``tod_ns``
     - in
     - 64
     - Time of day in ns from the switch's IEEE 1588 clock, sampled every
       cycle
   * - ``tap_tvalid[p]``
     - in
     - 8 x 1
     - Receive tap of port p, AXI4-Stream without ``tready``
   * - ``tap_tdata[p]``
     - in
     - 8 x 16
     - ``tdata[7:0]`` is the earlier octet on the wire
   * - ``tap_tkeep[p]``
     - in
     - 8 x 2
     - ``2'b11`` on every beat, or ``2'b01`` on a last beat that carries one
       octet
   * - ``tap_tlast[p]``
     - in
     - 8 x 1
     - Last beat of a frame
   * - ``tap_tuser[p]``
     - in
     - 8 x 1
     - MAC error, valid on any beat
   * - ``verdict_valid[p]``
     - out
     - 8 x 1
     - One-cycle pulse, exactly 23 cycles after the frame's tlast beat
   * - ``verdict_action[p]``
     - out
     - 8 x 2
     - 0 forward, 1 drop, 2 copy to host (forward plus a host copy)
   * - ``verdict_reason[p]``
     - out
     - 8 x 5
     - Reason code, see `Reason codes`_
   * - ``verdict_hit[p]``
     - out
     - 8 x 1
     - The frame matched a subscription
   * - ``verdict_sub_id[p]``
     - out
     - 8 x 10
     - Matched subscription, 0 when ``verdict_hit`` is 0
   * - ``verdict_timestamp[p]``
     - out
     - 8 x 64
     - The frame's timestamp T
   * - ``ready``
     - out
     - 1
     - Initialization done
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - Byte address, word aligned
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - Byte strobes, honored by read-write fields
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``
     - out
     - 1
     - High in every access phase once the core is out of reset
   * - ``pslverr``
     - out
     - 1
     - Error response, see `Register access`_
   * - ``irq``
     - out
     - 1
     - Level interrupt

The verdict outputs of a port are zero in every cycle in which
``verdict_valid`` of that port is low.

Frame timing
------------

The cycle in which a tap presents its tlast beat is t0. The frame's timestamp
T is the value of ``tod_ns`` in cycle t0. The verdict of the frame is valid in
cycle t0 + 23, for every frame, every port and every load. Every frame that
was accepted gets exactly one verdict, including non-GOOSE, errored and
malformed frames.

Every tap signal and ``tod_ns`` pass through one register at the input of
the port's parser, and L includes it. The rules in this document refer to the
cycle in which a signal is at the port, not to the cycle in which the parser
sees it.

A frame is accepted when its first beat arrives in a cycle in which ``ready``
is high, and when its tlast comes at least 9 cycles after the tlast of the
previous accepted frame on the same port (the tap rule). A frame that breaks
the tap rule gets no verdict, increments ``PORT_OVERRUN_COUNT[p]`` and sets
``INT_STATUS.TAP_OVERRUN``. The earlier frame is not affected. Any 1 Gb/s MAC
meets the tap rule, because even a one-octet fragment occupies 168 ns on the
wire with its preamble and gap.

Beats with ``tap_tvalid`` low are ignored, so a frame can have gaps. A frame
whose first beat arrived while ``ready`` was low is ignored up to and
including its tlast.

Slot order
~~~~~~~~~~

Frames and host commands share one pipeline. Each one enters it as a token at
cycle S0 and is processed atomically at cycle S5 = S0 + 5, in S0 order. The
S0 cycles are divided into slots of a period of 9, counted from the cycle
after the first cycle in which ``ready`` is high (call it c_ready):
slot(c) = (c - c_ready - 1) mod 9. Slot p (0 to 7) belongs to port p, and
slot 8 to the host.

* A frame of port p with tlast at t0 has S0 = the first cycle c >= t0 + 4
  with slot(c) = p.
* A host command written in the APB access cycle a has S0 = the first cycle
  c >= a + 2 with slot(c) = 8.

Two frames of one subscription on different ports are therefore processed in
slot order, which can differ from their tlast order by up to 8 cycles.

Parsing
-------

The parser reads the frame octet by octet in wire order. Octets 0 to 5 are
the destination MAC (DA), octets 6 to 11 the source MAC. Octets 12 and 13 are
the EtherType. If it is 0x8100, octets 14 and 15 are the tag control and VID
is its low 12 bits, and octets 16 and 17 are the EtherType. An untagged frame
has VID 0. Only one tag is accepted. An EtherType other than 0x88B8 makes the
frame non-GOOSE.

A GOOSE frame continues with the 8-octet header: APPID (2 octets), Length
(2), Reserved1 (2) and Reserved2 (2). The reserved fields are ignored. Length
counts from the first APPID octet and includes the header, so the APDU ends
Length octets after the start of APPID. Octets after the APDU end (padding,
and the FCS where the MAC passes it) are ignored.

The goosePdu (tag 0x61) starts right after the header and must end exactly at
the APDU end. Its children must appear in this order:

.. list-table::
   :header-rows: 1
   :widths: 10 30 14 46

   * - Tag
     - Field
     - Presence
     - Content rule
   * - 0x80
     - gocbRef
     - mandatory
     - skipped
   * - 0x81
     - timeAllowedtoLive (TAL, ms)
     - mandatory
     - unsigned integer
   * - 0x82
     - datSet
     - mandatory
     - skipped
   * - 0x83
     - goID
     - optional
     - skipped
   * - 0x84
     - t
     - mandatory
     - skipped
   * - 0x85
     - stNum
     - mandatory
     - unsigned integer
   * - 0x86
     - sqNum
     - mandatory
     - unsigned integer
   * - 0x87
     - simulation
     - optional, default FALSE
     - boolean
   * - 0x88
     - confRev
     - mandatory
     - unsigned integer
   * - 0x89
     - ndsCom
     - optional, default FALSE
     - boolean
   * - 0x8A
     - numDatSetEntries
     - mandatory
     - skipped
   * - 0xAB
     - allData
     - mandatory
     - skipped, not descended

A BER length is one octet below 0x80, or 0x81 followed by one octet, or 0x82
followed by two octets (big-endian). An unsigned integer has 1 to 5 content
octets, and 5 only when the first is 0x00. Its value is the big-endian content
read as unsigned (the low 32 bits for 5 octets). A boolean has exactly one
content octet and is true when that octet is not zero. Tags are single
octets. Long-form lengths need not be minimal (0x81 0x05 is accepted), and
integers of 1 to 4 octets may carry leading zero octets.

Rejection
~~~~~~~~~

The parser stops walking at the first error in wire order and that error is
the frame's reason. ``tap_tuser`` on any beat of the frame, or a ``tap_tkeep``
other than ``2'b11`` (or ``2'b01`` on the tlast beat), gives MAC_ERROR
whatever else was found. A frame of more than 65,535 octets is a MAC_ERROR.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Reason
     - Condition, checked in wire order
   * - TRUNCATED
     - The frame ends before the EtherType is complete, inside the GOOSE
       header, or before the APDU end
   * - BAD_LENGTH
     - Length is below 8, the goosePdu does not end exactly at the APDU end,
       or a child ends beyond the goosePdu end
   * - UNSUPPORTED_LENGTH
     - A length octet of 0x80 (indefinite) or 0x83 to 0xFF
   * - UNKNOWN_FIELD
     - The first APDU tag is not 0x61, a child tag is not in the table, or a
       known child tag comes at or before the position of a field already
       seen
   * - MISSING_FIELD
     - A child tag skips a mandatory field, the goosePdu ends with a mandatory
       field missing, or Length is exactly 8
   * - BAD_VALUE
     - An integer of 0 or more than 5 octets, 5 octets without a leading
       zero, or a boolean whose length is not 1

A frame that ends inside a TLV of the goosePdu is TRUNCATED unless an earlier
error was found. A header Length below 8, or of exactly 8, is found at the
Length octets, ahead of a truncation later in the header. A TLV header octet
that lies at or beyond its parent's end gives BAD_LENGTH when it was
received, ahead of any check of its value, and TRUNCATED when the frame ended
first. A child that ends beyond the goosePdu is BAD_LENGTH even when its
content size is also wrong. Note that the APDU end lying beyond the received octets
therefore shows as TRUNCATED.

Matching
--------

A GOOSE frame that parsed without error is looked up with the 76-bit key
{DA, VID, APPID}. DA is a 48-bit number whose bits 47:40 are the first octet
on the wire. The key places DA in bits 75:28, VID in bits 27:16 and APPID in
bits 15:0.

The table has two ways of 512 buckets with two entries each, plus 8 stash
entries. An entry holds a valid bit, a key and a 10-bit subscription number
(``sub_id``). A key is found in bucket hash0(key) of way 0, bucket hash1(key)
of way 1, or in the stash. When it is valid in more than one place, way 0
wins over way 1, slot 0 over slot 1, and both ways win over the stash, where
the lowest index wins.

Both hashes are a 9-bit CRC over the key, fed from bit 75 down to bit 0 with a
zero initial remainder and no final XOR. For each key bit k, the feedback is
f = r[8] XOR k, and the remainder becomes (r << 1, truncated to 9 bits) XOR
(f ? poly : 0). hash0 uses poly 0x011 (x^9 + x^4 + 1), hash1 uses poly 0x02D
(x^9 + x^5 + x^3 + x^2 + 1).

.. list-table:: Hash examples
   :header-rows: 1

   * - DA
     - VID
     - APPID
     - hash0
     - hash1
   * - 01-0C-CD-01-00-01
     - 0
     - 0x0001
     - 0x161
     - 0x002
   * - 01-0C-CD-01-01-FF
     - 100
     - 0x3FFF
     - 0x1A5
     - 0x053

After initialization every way and stash entry reads as all zeros. Entry
placement is the driver's job. To move an entry without a missed
lookup, write the new location first and then invalidate the old one.

Classification
--------------

Each subscription has a config word and a state word.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
     - Meaning
   * - config
     - conf_rev (32)
     - Expected confRev
   * - config
     - sim_mode (1)
     - The subscription accepts frames whose simulation flag equals this bit
   * - config
     - sup_enable (1)
     - ALARM and CLEAR records are written for this subscription
   * - state
     - st_num, sq_num (32 each)
     - Last accepted counters
   * - state
     - state_valid (1)
     - The counters are meaningful
   * - state
     - armed (1)
     - A supervision deadline is pending
   * - state
     - deadline (46)
     - Deadline in 256 ns units
   * - flag
     - alarm (1)
     - The deadline lapsed and no refresh has arrived since

A matched frame that parsed without error is checked in this order: its
simulation flag must equal sim_mode (else SIMULATION), its confRev must equal
conf_rev (else CONFREV), and ndsCom must be false (else NDSCOM). A frame that
fails a check changes nothing. A frame that passes is classified.

Counters wrap from 0xFFFFFFFF to 1. The distance from a stored value s to a
received value r is d = (r - s - (r < s ? 1 : 0)) mod 2^32. The received
value is the same when d = 0, ahead when 1 <= d < 2^31 and behind when
d >= 2^31. For example, 1 after 0xFFFFFFFF is one ahead, and so is 0 after
0xFFFFFFFE. A sqNum of 0 after 0xFFFFFFFF counts as the same value, because
the wrap skips 0.

.. list-table::
   :header-rows: 1
   :widths: 44 16 22 18

   * - Condition, first match wins
     - Reason
     - State update
     - Refresh
   * - state_valid is 0, or the alarm flag is set
     - INITIAL
     - st_num, sq_num, state_valid
     - yes
   * - stNum ahead by exactly 1
     - NEW_EVENT
     - st_num, sq_num
     - yes
   * - stNum ahead by 2 or more
     - MISSED
     - st_num, sq_num
     - yes
   * - same stNum (distance 0), sqNum ahead
     - RETRANSMISSION
     - sq_num
     - yes
   * - same stNum, same sqNum (both distance 0)
     - DUPLICATE
     - none
     - no
   * - stNum behind, or same stNum and sqNum behind
     - STALE
     - none
     - no

Supervision
-----------

Every subscription is timed, whether or not sup_enable is set, and sup_enable
only decides whether records are written. This lets a publisher that
restarted its counters be accepted again (as INITIAL) after its stream lapses,
even with supervision disabled.

A refresh arms the subscription with the deadline D = ceil((T + TAL x 10^6) /
256) mod 2^46, in 256 ns units, where T + TAL x 10^6 is computed modulo 2^64.
The sup_enable of the config is stored with the deadline at each refresh.
Times are compared modulo 2^46 units over half the range: a unit count x is
at least y when (x - y) mod 2^46 < 2^45. now(c) is ``tod_ns[53:8]`` in cycle c.

Sweeper
~~~~~~~

The sweeper reads subscription n mod 1,024 in cycle c_ready + n and decides in
cycle c = c_ready + n + 2, with no stall. In cycle c it raises ALARM for the
subscription when all of these hold:

* it is armed and its alarm flag is clear,
* now(c) is at least D + 2 (the 512 ns grace),
* no token that wrote the subscription's supervision state was at S5 in
  cycles c - 3, c - 2 or c - 1.

Raising ALARM sets the alarm flag and leaves the armed bit set, and writes an
ALARM record when the sup_enable stored with the deadline is set. The sweeper acts before the token
at S5 in the same cycle.

Refresh at S5
~~~~~~~~~~~~~

A frame that refreshes (see the class table) does exactly one of these at its
S5 cycle s. The flag it sees includes a sweeper ALARM raised in cycle s.

1. The alarm flag is set: the flag is cleared and a CLEAR record is written.
2. The subscription is armed and the frame is late, that is T[53:8] is at
   least D + 1: an ALARM record and then a CLEAR record are written, and the
   flag stays clear.
3. Otherwise nothing is written to the queue.

In every case the subscription is then rearmed with its new deadline, even
when that deadline is earlier than the stored one. A frame processed later in
slot order but with an earlier T can therefore lower the stored deadline by
one unit, which the late margin and the grace absorb.
Because a sweeper ALARM raised in cycle s is seen by the frame at S5 in cycle
s, such a frame is classified INITIAL. Records
of a frame are written only when the config's sup_enable is set.

Tokens that write supervision state are refreshing frames, state resets and
config writes with the clear option.

The classification assumes that the network never delivers a frame later
than its TAL plus the grace after it was sent. An older frame that arrives
after its stream lapsed is accepted as INITIAL, and the state moves back to
it.

The block neither detects nor corrects steps of the time of day. A step
moves every pending deadline by the same amount in real time, and a forward
step of more than half the compare range makes an armed deadline look far
ahead, so that stream does not lapse until it is refreshed again.

Note that the sweeper uses the enable stored at the last refresh and a frame
uses the current config. To avoid an ALARM without its CLEAR, change
sup_enable with a config write that has the clear option.

Records
~~~~~~~

A record holds its type (ALARM or CLEAR), its source (sweeper or frame), the
subscription and a 64-bit timestamp, which is ``tod_ns`` in the cycle the
record is raised: cycle c for the sweeper and cycle S5 for a frame. Records of
one cycle enter the queue in the order sweeper ALARM, frame ALARM, frame
CLEAR. Queue timestamps therefore never decrease while ``tod_ns`` does not
decrease.

An alarm is raised no earlier than 512 ns after T + TAL and, with the sweep
period of 1,024 cycles, no later than about 14 us after it.

Event queue
-----------

The queue holds 2,048 records. You read the oldest record through
``QUEUE_HEAD_INFO``, ``QUEUE_HEAD_TS_LO`` and ``QUEUE_HEAD_TS_HI``, which stay
stable until you write ``QUEUE_POP``. ``QUEUE_HEAD_INFO.VALID`` is 1 exactly
when ``QUEUE_LEVEL`` is not zero.

A record reaches the queue a fixed number of cycles after the cycle r in
which it was raised (see `Records`_). The table gives the cycle in which a
read sees each effect, a read returning the values of its setup cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Effect of a record raised in cycle r
   * - r + 4
     - The record is kept or dropped. Nothing of it is visible yet
   * - r + 5
     - A dropped record is counted in ``QUEUE_DROP_COUNT``
   * - r + 6
     - A kept record is counted in ``QUEUE_LEVEL`` and in the
       ``INT_STATUS.QUEUE_LEVEL`` source, and it is shown at the head once
       every older record has been popped. A drop has set
       ``INT_STATUS.QUEUE_OVERFLOW``

``irq`` follows ``INT_STATUS`` by one cycle (see `Interrupt`_). A kept record
that turns the level source on, or a drop, therefore raises an enabled
``irq`` in cycle r + 7.

A pop acts in its access cycle p. It removes the record that the head shows
in cycle p when ``QUEUE_LEVEL`` is not zero in cycle p, and it is ignored
otherwise, even when a record raised in cycles p - 5 to p has not yet reached
the head. A record raised in cycle r can therefore be popped by a pop whose
access cycle is r + 6 or later.

A record is dropped when the queue is full in cycle r + 4, that is, when the
kept records raised before it (those of cycle r that come earlier in the
order of `Records`_ included), less the pops whose access cycle is r + 3 or
earlier, number 2,048. A pop in access cycle r + 4 or later does not make
room for it. A dropped record increments ``QUEUE_DROP_COUNT`` and sets
``INT_STATUS.QUEUE_OVERFLOW``. A counter clear whose access cycle is r + 4
wins over the drop, so the count reads 0 afterwards. A write-one-to-clear of
``QUEUE_OVERFLOW`` whose access cycle is r + 5 meets the drop in its cycle,
so the bit stays set. The records kept are
always a prefix of the raised sequence with the dropped ones removed, in
order, and the drop count always equals the number of records missing. The
alarm flags stay correct, so you can resync with state reads.

Table commands
--------------

A command is staged in the ``CMD_*`` registers and started by a write to
``CMD``. ``CMD_STATUS.BUSY`` is 1 from the cycle after that write until the
command completes, at most 24 cycles later. On completion, the ``RESULT_*``
registers hold the command's outputs (fields a command does not produce read
0) and ``INT_STATUS.CMD_DONE`` is set.

.. list-table::
   :header-rows: 1
   :widths: 6 18 40 36

   * - Op
     - Command
     - Inputs
     - Result
   * - 1
     - ENTRY_WRITE
     - ``CMD_LOCATION`` way, bucket, slot, ``CMD_KEY_*``, ``CMD_ENTRY``
     - none. The other entry of the bucket is unchanged
   * - 2
     - ENTRY_READ
     - ``CMD_LOCATION`` way, bucket, slot
     - ``RESULT_KEY_*``, ``RESULT_ENTRY``
   * - 3
     - STASH_WRITE
     - ``CMD_LOCATION`` stash index, ``CMD_KEY_*``, ``CMD_ENTRY``
     - none
   * - 4
     - STASH_READ
     - ``CMD_LOCATION`` stash index
     - ``RESULT_KEY_*``, ``RESULT_ENTRY``
   * - 5
     - LOOKUP
     - ``CMD_KEY_*``
     - ``RESULT_LOCATION`` (hit, in_stash, way, bucket, slot, stash index),
       ``RESULT_KEY_*`` and ``RESULT_ENTRY`` of the winning entry, and
       ``RESULT_HASH`` (both hashes of the key, hit or not)
   * - 6
     - CONFIG_WRITE
     - ``CMD_SUB_ID``, ``CMD_CONFREV``, ``CMD_CONFIG_FLAGS``, ``CMD.CLEAR_STATE``
     - none
   * - 7
     - CONFIG_READ
     - ``CMD_SUB_ID``
     - ``RESULT_CONFREV``, ``RESULT_CONFIG_FLAGS``
   * - 8
     - STATE_READ
     - ``CMD_SUB_ID``
     - ``RESULT_STNUM``, ``RESULT_SQNUM``, ``RESULT_STATE_FLAGS``,
       ``RESULT_DEADLINE_*``
   * - 9
     - STATE_RESET
     - ``CMD_SUB_ID``
     - none

STATE_RESET clears state_valid, the armed bit and the alarm flag of the
subscription and writes no record. Its st_num, sq_num and deadline keep their
values and read back unchanged. A CONFIG_WRITE with ``CLEAR_STATE`` set
does the same in the same token, so a change of sim_mode, conf_rev or
sup_enable takes effect between two frames. An outstanding alarm then gets no
CLEAR. Config words are not cleared by reset, so write the config of a
subscription before you make an entry point at it.

Ordering
--------

These rules settle every case where two requests meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - Two frames of one subscription on two ports
     - Processed in slot order. Each sees the state left by every token with
       an earlier S0, including the token one slot ahead
   * - A host command and frames in flight
     - The command acts atomically at its S0 position. A frame with an
       earlier S0 sees the old table, config and state, and a later one the
       new
   * - A host entry write and a lookup of the same key
     - As above. During a move written new-first, the key is found in both
       places and the priority rule picks the winner
   * - The sweeper and a frame on one subscription
     - As in `Sweeper`_ and `Refresh at S5`_
   * - Records raised in one cycle
     - Sweeper ALARM, frame ALARM, frame CLEAR
   * - A record raised in cycle r and a ``QUEUE_POP``
     - The pop can remove the record from access cycle r + 6, and makes room
       for it in a full queue only up to access cycle r + 3 (see
       `Event queue`_)
   * - A write to ``CMD`` or a ``CMD_*`` register while busy or before
       ``ready``
     - ``pslverr``, and nothing changes
   * - A counter clear and a counter increment in one cycle
     - The counter reads 0 afterwards
   * - A write-one-to-clear of an ``INT_STATUS`` bit and a new event for it in
       one cycle
     - The bit stays set

Registers
---------

Addresses are byte offsets. Reset values are given in hexadecimal. RW fields
honor ``pstrb``. A write to a read-only register is ignored, and a
write-only register (``CTRL``, ``QUEUE_POP``) reads 0. Unlisted bits read
0.

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 14 42

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 444D5001
     - Block identifier
   * - 0x004
     - CTRL
     - WO
     - 0
     - [0] COUNT_CLEAR: writing 1 clears every counter
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] READY, [1] CMD_BUSY
   * - 0x00C
     - INT_STATUS
     - RO, W1C
     - 0
     - [0] QUEUE_LEVEL (RO), [1] QUEUE_AGE (RO), [2] QUEUE_OVERFLOW, [3]
       CMD_DONE, [4] TAP_OVERRUN
   * - 0x010
     - INT_ENABLE
     - RW
     - 0
     - [4:0] one enable per INT_STATUS bit
   * - 0x014
     - QUEUE_THRESHOLD
     - RW
     - 1
     - [11:0] level source threshold
   * - 0x018
     - QUEUE_AGE_LIMIT
     - RW
     - F4240
     - [31:0] age source limit in ns (reset 1 ms)
   * - 0x020
     - ACTION_0
     - RW
     - 55400000
     - Action of reason r (0 to 15) in bits [2r+1:2r]
   * - 0x024
     - ACTION_1
     - RW
     - 5
     - Action of reason 16 in [1:0] and 17 in [3:2]
   * - 0x040
     - CMD
     - RW
     - 0
     - [3:0] OPCODE, [8] CLEAR_STATE. A write starts the command with
       the fields as merged by the strobes
   * - 0x044
     - CMD_STATUS
     - RO
     - 0
     - [0] BUSY
   * - 0x048
     - CMD_LOCATION
     - RW
     - 0
     - [8:0] BUCKET, [12] WAY, [16] SLOT, [22:20] STASH_INDEX
   * - 0x04C
     - CMD_SUB_ID
     - RW
     - 0
     - [9:0]
   * - 0x050
     - CMD_KEY_DA_LO
     - RW
     - 0
     - DA[31:0]
   * - 0x054
     - CMD_KEY_DA_HI
     - RW
     - 0
     - [15:0] DA[47:32]
   * - 0x058
     - CMD_KEY_VID_APPID
     - RW
     - 0
     - [15:0] APPID, [27:16] VID
   * - 0x05C
     - CMD_ENTRY
     - RW
     - 0
     - [9:0] SUB_ID, [31] VALID
   * - 0x060
     - CMD_CONFREV
     - RW
     - 0
     - [31:0]
   * - 0x064
     - CMD_CONFIG_FLAGS
     - RW
     - 0
     - [0] SIM_MODE, [1] SUP_ENABLE
   * - 0x080
     - RESULT_KEY_DA_LO
     - RO
     - 0
     - DA[31:0]
   * - 0x084
     - RESULT_KEY_DA_HI
     - RO
     - 0
     - [15:0] DA[47:32]
   * - 0x088
     - RESULT_KEY_VID_APPID
     - RO
     - 0
     - [15:0] APPID, [27:16] VID
   * - 0x08C
     - RESULT_ENTRY
     - RO
     - 0
     - [9:0] SUB_ID, [31] VALID
   * - 0x090
     - RESULT_LOCATION
     - RO
     - 0
     - [8:0] BUCKET, [12] WAY, [16] SLOT, [22:20] STASH_INDEX, [28]
       IN_STASH, [31] HIT
   * - 0x094
     - RESULT_HASH
     - RO
     - 0
     - [8:0] HASH0, [24:16] HASH1
   * - 0x098
     - RESULT_CONFREV
     - RO
     - 0
     - [31:0]
   * - 0x09C
     - RESULT_CONFIG_FLAGS
     - RO
     - 0
     - [0] SIM_MODE, [1] SUP_ENABLE
   * - 0x0A0
     - RESULT_STNUM
     - RO
     - 0
     - [31:0]
   * - 0x0A4
     - RESULT_SQNUM
     - RO
     - 0
     - [31:0]
   * - 0x0A8
     - RESULT_STATE_FLAGS
     - RO
     - 0
     - [0] STATE_VALID, [1] ARMED, [2] ALARM
   * - 0x0AC
     - RESULT_DEADLINE_LO
     - RO
     - 0
     - Deadline units [31:0]
   * - 0x0B0
     - RESULT_DEADLINE_HI
     - RO
     - 0
     - [13:0] deadline units [45:32]
   * - 0x100
     - QUEUE_LEVEL
     - RO
     - 0
     - [11:0] records held
   * - 0x104
     - QUEUE_HEAD_INFO
     - RO
     - 0
     - [9:0] SUB_ID, [16] TYPE (0 ALARM, 1 CLEAR), [17] SOURCE (0 sweeper,
       1 frame), [31] VALID
   * - 0x108
     - QUEUE_HEAD_TS_LO
     - RO
     - 0
     - Timestamp [31:0]
   * - 0x10C
     - QUEUE_HEAD_TS_HI
     - RO
     - 0
     - Timestamp [63:32]
   * - 0x110
     - QUEUE_POP
     - WO
     - 0
     - Any write removes the head record
   * - 0x114
     - QUEUE_DROP_COUNT
     - RO
     - 0
     - Records dropped on a full queue
   * - 0x200 + 4r
     - REASON_COUNT[r]
     - RO
     - 0
     - Verdicts with reason r, r = 0 to 17
   * - 0x280 + 4p
     - PORT_VERDICT_COUNT[p]
     - RO
     - 0
     - Verdicts on port p
   * - 0x2A0 + 4p
     - PORT_OVERRUN_COUNT[p]
     - RO
     - 0
     - Frames of port p dropped by the tap rule

Every counter is 32 bits and wraps. A verdict that appears on the verdict
outputs in cycle v is counted in ``REASON_COUNT`` and ``PORT_VERDICT_COUNT``
at the end of one cycle between v - 10 and v - 2. The first read to see the
count therefore has its setup cycle between v - 9 and v - 1, and a counter
clear whose access cycle is the counting cycle leaves 0. A verdict carries
the action that ``ACTION_*`` gave its reason at some cycle between its S5 cycle and its
verdict cycle, so change an action only when the order does not matter. The action encoding is 0 forward, 1
drop, 2 copy to host. The value 3 is reserved and acts as drop, and
``verdict_action`` never shows it. At reset every reason forwards except
MAC_ERROR and the malformed reasons (11 to 17), which drop.

Register access
~~~~~~~~~~~~~~~

Every access completes with no wait state once the core is out of reset
(``pready`` is ``psel`` and ``penable`` while the core is out of reset). A read
returns the register values of its setup cycle, and ``prdata`` is 0 outside
the access cycle of a read. A write takes effect at the end of its access
cycle, so a read that follows it directly sees the new value, and a pop or a
counter clear has acted before the next access.

``pslverr`` is raised for an access to an unlisted or misaligned offset (a
read then returns 0), for a write to ``CMD`` or a ``CMD_*`` register
(``CMD_STATUS`` included) while ``CMD_STATUS.BUSY`` is 1 or ``ready`` is 0,
and for a write to ``CMD`` with an opcode outside 1 to 9. ``BUSY`` is still 1
in the cycle in which a command completes. The busy and ``ready`` conditions are
taken in the access cycle. An access with ``pslverr`` changes nothing. ``pstrb`` applies to RW registers only, and writes to ``CTRL``,
``INT_STATUS`` and ``QUEUE_POP`` act whatever the strobes. The ``RESULT_*``
registers keep their values until the next command completes, and all of them
are reloaded then. After a LOOKUP hit in a way, ``STASH_INDEX`` and
``IN_STASH`` read 0. After a hit in the stash, ``WAY``, ``BUCKET`` and ``SLOT``
read 0. After a miss only ``RESULT_HASH`` is nonzero. The queue head
registers read 0 while the queue is empty.

Interrupt
~~~~~~~~~

``irq`` is high while any ``INT_STATUS`` bit and its ``INT_ENABLE`` bit are
both 1. It is driven from a flop, so it follows ``INT_STATUS`` by one cycle.
The age source compares a registered difference, so ``INT_STATUS.QUEUE_AGE``
in cycle n shows the condition of cycle n - 1 (head valid, its timestamp and
``tod_ns``, all of cycle n - 1). With ``QUEUE_AGE_LIMIT`` 0 it therefore rises
one cycle after ``QUEUE_LEVEL`` becomes nonzero and, when a pop empties the
queue, falls one cycle after ``QUEUE_LEVEL`` returns to 0. The difference is
taken modulo 2^64, so a backward time step below the head timestamp also
asserts the age source. A
``QUEUE_THRESHOLD`` of 0 acts as 1.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Source
     - Kind
     - Condition
   * - QUEUE_LEVEL
     - level
     - ``QUEUE_LEVEL`` is not zero and is at least ``QUEUE_THRESHOLD``
   * - QUEUE_AGE
     - level
     - The head is valid and ``tod_ns`` minus its timestamp is at least
       ``QUEUE_AGE_LIMIT``
   * - QUEUE_OVERFLOW
     - sticky
     - A record was dropped
   * - CMD_DONE
     - sticky
     - A table command completed
   * - TAP_OVERRUN
     - sticky
     - A frame was dropped by the tap rule

Reason codes
------------

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Code
     - Name
     - Meaning
   * - 0
     - INITIAL
     - First frame, or first frame after a lapse or a state reset
   * - 1
     - NEW_EVENT
     - stNum advanced by one
   * - 2
     - RETRANSMISSION
     - Same stNum, sqNum ahead
   * - 3
     - DUPLICATE
     - Same stNum and sqNum
   * - 4
     - STALE
     - Stale or reordered
   * - 5
     - MISSED
     - stNum advanced by more than one
   * - 6
     - SIMULATION
     - Simulation flag differs from the subscription's sim_mode
   * - 7
     - CONFREV
     - confRev mismatch
   * - 8
     - NDSCOM
     - ndsCom set
   * - 9
     - UNMATCHED
     - GOOSE frame with no valid entry
   * - 10
     - NON_GOOSE
     - EtherType is not 0x88B8
   * - 11
     - MAC_ERROR
     - ``tap_tuser``, bad ``tap_tkeep`` or over-long frame
   * - 12
     - BAD_LENGTH
     - Length disagreement
   * - 13
     - UNSUPPORTED_LENGTH
     - Indefinite or long-form length
   * - 14
     - BAD_VALUE
     - Integer or boolean of the wrong size
   * - 15
     - MISSING_FIELD
     - Mandatory field missing
   * - 16
     - UNKNOWN_FIELD
     - Unknown, duplicated or out-of-order tag
   * - 17
     - TRUNCATED
     - Frame ends inside a header or TLV

``verdict_hit`` is 1 exactly for reasons 0 to 8.

Reset and initialization
------------------------

While ``rst_n`` is low and for two cycles after it rises, the taps are
ignored, ``verdict_valid``, ``ready``, ``irq`` and ``pready`` are low and no
APB transfer completes. Then an initialization pass of 1,024 cycles clears
every hash and stash entry, every state word, every deadline and every alarm
flag, and ``ready`` rises in cycle r + 1,026, where r is the first cycle with
``rst_n`` high. Registers answer APB as soon as the core is out of
reset, but table commands get ``pslverr`` until ``ready`` is high. The slot
counter and the sweeper start in the cycle in which ``ready`` rises, and the
first slot reaches S0 one cycle later.

A reset in mid-traffic discards every frame in flight (no verdict), every
pending command and every queued record, and returns every register to its
reset value. Config words keep their contents but are unreachable until
entries are written again.

The tap input registers are cleared while ``rst_n`` is low. A beat presented
in the last cycle before ``rst_n`` falls is discarded, and so is every beat
presented while ``rst_n`` is low and in the two cycles after it rises. None
of them reaches the parser after reset. A frame that is still streaming when
reset ends is ignored up to and including its tlast, because its first beat
after reset arrives while ``ready`` is low.
