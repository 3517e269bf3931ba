Transparent-clock engine interface
==================================

The transparent-clock engine (``dmp_tc_top``) makes the eight ports of the
switch a one-step transparent clock of IEEE 1588-2019 for PTP carried directly
over Ethernet (EtherType 0x88F7), as the power utility profile of
IEC/IEEE 61850-9-3 uses it. It watches the eight receive taps and gives every
frame an ingress stamp, which the switch keeps with the frame. It sits inline
in the eight transmit streams between the switch's egress queues and the MACs,
adds each event message's residence time (and in peer-to-peer mode the ingress
link delay) to its correctionField, and writes a new FCS. It also records the
wire times of chosen event messages for the host's own peer-delay and clock
protocols.

The block has one clock (``clk``, 80 MHz, period 12.5 ns) and one active-low
asynchronous reset (``rst_n``). Every input is synchronous to ``clk``. "Cycle
n" below is a rising edge of ``clk``, and a value "in cycle n" is the value
sampled at that edge.

Ports
-----

Arrays of eight are indexed by port, 0 to 7. Struct layouts are given under
Formats.

.. list-table::
   :header-rows: 1
   :widths: 24 6 12 58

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
     - Asynchronous reset, active low, released through a two-flop
       synchronizer
   * - ``tod_ns``
     - in
     - 64
     - Time of day in ns from the switch's IEEE 1588 clock, sampled every
       cycle
   * - ``rx_tvalid[p]``
     - in
     - 8 x 1
     - Receive tap of port p, AXI4-Stream without ``tready``, never stalled
   * - ``rx_tdata[p]``
     - in
     - 8 x 16
     - ``tdata[7:0]`` is the earlier octet on the wire
   * - ``rx_tkeep[p]``
     - in
     - 8 x 2
     - ``2'b11`` on every beat, or ``2'b01`` on a last beat that carries one
       octet
   * - ``rx_tlast[p]``
     - in
     - 8 x 1
     - Last beat of a frame
   * - ``rx_tuser[p]``
     - in
     - 8 x 1
     - MAC error, on any beat of the frame
   * - ``rx_offset[p]``
     - in
     - 8 x 20
     - Sub-cycle offset of the frame's start delimiter, in correctionField
       units, valid with the first beat
   * - ``stamp_valid[p]``
     - out
     - 8 x 1
     - One cycle for every receive tlast, exactly ``STAMP_LATENCY`` cycles
       after it
   * - ``stamp[p]``
     - out
     - 8 x 57
     - Ingress stamp (``dmp_tc_stamp_t``), all zero while ``stamp_valid`` is
       low
   * - ``tx_in_tvalid[p]`` ... ``tx_in_tuser[p]``
     - in
     - as the taps
     - Transmit stream of port p from the switch, AXI4-Stream
   * - ``tx_in_sideband[p]``
     - in
     - 8 x 66
     - Frame sideband (``dmp_tc_sideband_t``), significant on the first beat
       of a frame
   * - ``tx_in_tready[p]``
     - out
     - 8 x 1
     - The corrector takes a beat. Driven from a flop.
   * - ``tx_out_tvalid[p]`` ... ``tx_out_tuser[p]``
     - out
     - as the taps
     - Transmit stream of port p to the MAC, AXI4-Stream. Driven from flops.
   * - ``tx_out_tready[p]``
     - in
     - 8 x 1
     - The MAC takes a beat
   * - ``tx_out_offset[p]``
     - in
     - 8 x 20
     - Sub-cycle offset of the start delimiter that the MAC sends, in
       correctionField units, ``TX_OFFSET_DELAY`` cycles after it accepted
       the first beat
   * - ``ready``
     - out
     - 1
     - The engine is out of reset
   * - ``psel`` ... ``pslverr``
     - in/out
     - APB4
     - Register slave, 12-bit byte address, 32-bit data, no wait state once
       ``ready`` is high
   * - ``irq``
     - out
     - 1
     - Level interrupt, driven from a flop

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Name
     - Value
     - Meaning
   * - ``STAMP_LATENCY`` (L_R)
     - 2
     - Cycles from a receive tlast to its stamp
   * - ``DELAY_CYCLES`` (D)
     - 7
     - Cycles from a beat accepted on ``tx_in`` to the same beat offered on
       ``tx_out`` when nothing holds it
   * - ``DELAY_LINE_BEATS``
     - 8
     - Beats the corrector can hold
   * - ``TX_OFFSET_DELAY``
     - 3
     - Cycles from the acceptance of a first beat on ``tx_out`` to its offset
       on ``tx_out_offset``
   * - ``MAX_FRAME_GAP``
     - 7
     - Largest run of cycles with ``rx_tvalid`` low inside a receive frame
   * - ``ARM_IDLE_CYCLES``
     - 8
     - Idle cycles after which a receive tap is armed
   * - ``CAPTURE_DEPTH``
     - 1,024
     - Records the capture queue holds

MAC contract
------------

A 1 Gb/s MAC runs on its own 125 MHz clock, so a start delimiter can fall
anywhere within a cycle of ``clk``. The MAC reports that sub-cycle part as an
offset in correctionField units (2^-16 ns), below one period of ``clk``
(819,200).

On receive, the first beat of a frame is on the tap ``RX_LATENCY`` plus
``rx_offset`` after the delimiter crossed the wire. ``RX_LATENCY`` is the
port's register. Inside a frame ``rx_tvalid`` is never low for more than
``MAX_FRAME_GAP`` consecutive cycles. Every frame ends with a ``rx_tlast``
beat.

On transmit, the MAC sends the delimiter ``TX_LATENCY`` plus the offset after
it accepted the frame's first beat, and it presents that offset on
``tx_out_offset`` exactly ``TX_OFFSET_DELAY`` cycles after the acceptance. The
MAC may hold ``tx_out_tready`` low on any beat. A null abort beat
(``tx_out_tkeep`` all zero, ``tx_out_tlast`` and ``tx_out_tuser`` high) ends a
frame in progress as errored, and an idle MAC ignores it.

The switch's transmit stream is AXI4-Stream. It may hold ``tx_in_tvalid`` low
inside a frame for any number of cycles. ``tx_in_sideband.start`` is 1 on the
first beat of every frame and 0 on every other beat. The sideband carries the
frame's ingress stamp as the switch kept it, its ingress port (0 to 7, or 8
for a frame from the host) and, for host frames, the one-step flag, the
capture flag and a host tag.

Formats
-------

Times are in correctionField units, ns x 2^16. A wire time is 64 bits, 48 bits
of ns and 16 fraction bits (``{tod_ns[47:0], 16'h0}`` plus offsets). A stamp
time is the low 48 bits of a wire time, that is the low 32 bits of ns and the
fraction. Structs are packed, first field at the most significant end.

.. list-table:: ``dmp_tc_stamp_t`` (57 bits)
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 56
     - The stamper saw the frame's first beat while armed
   * - ``epoch``
     - 55:54
     - Time epoch in the cycle of the first beat
   * - ``ingress_time``
     - 53:6
     - Stamp time of the ingress delimiter
   * - ``msg_class``
     - 5:4
     - 0 other, 1 event message, 2 general message
   * - ``message_type``
     - 3:0
     - PTP messageType, 0 for class other

.. list-table:: ``dmp_tc_sideband_t`` (66 bits)
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``start``
     - 65
     - First beat of a frame
   * - ``ingress_port``
     - 64:61
     - 0 to 7 for a switch port, 8 for the host
   * - ``stamp_valid``
     - 60
     - Valid bit of the frame's ingress stamp
   * - ``epoch``
     - 59:58
     - Epoch of the ingress stamp
   * - ``ingress_time``
     - 57:10
     - Stamp time of the ingress delimiter, or for a one-step host frame the
       time from which the turnaround is counted
   * - ``one_step``
     - 9
     - Host frames only: correct in one step
   * - ``capture``
     - 8
     - Host frames only: make a transmit capture record
   * - ``host_tag``
     - 7:0
     - Host frames only: tag copied into the transmit record

.. list-table:: ``dmp_tc_record_t`` (104 bits)
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``direction``
     - 103
     - 0 receive, 1 transmit
   * - ``port``
     - 102:100
     - Port of the tap or of the transmit stream
   * - ``message_type``
     - 99:96
     - PTP messageType
   * - ``domain``
     - 95:88
     - domainNumber
   * - ``sequence_id``
     - 87:72
     - sequenceId
   * - ``host_tag``
     - 71:64
     - Sideband host tag, 0 in a receive record
   * - ``wire_time``
     - 63:0
     - Wire time of the delimiter

Frame walk
----------

Both the receive stampers and the correctors walk every frame the same way.
After DA and SA (12 octets), an 802.1Q tag (0x8100 and two octets) may follow,
then an HSR tag (0x892F and four octets), then the EtherType. A frame is a PTP
message when that EtherType is 0x88F7, the low nibble of the second PTP
octet (versionPTP) is 2 and the frame holds the whole 34-octet common header.
Its class is event for messageType 0 to 3 (Sync, Delay_Req, Pdelay_Req,
Pdelay_Resp) and general for any other messageType. Every other frame is of
class other. The frame length counts every octet on the stream, the FCS
included when the stream carries one.

.. list-table:: Offset of the common header and of correctionField
   :header-rows: 1
   :widths: 40 30 30

   * - Tags
     - Header at octet
     - correctionField octets
   * - none
     - 14
     - 22 to 29
   * - 802.1Q
     - 18
     - 26 to 33
   * - HSR
     - 20
     - 28 to 35
   * - 802.1Q and HSR
     - 24
     - 32 to 39

The fields used are messageType (header octet 0, low nibble), versionPTP
(octet 1, low nibble), domainNumber (octet 4), correctionField (octets 8 to
15, most significant octet first) and sequenceId (octets 30 and 31). A frame
passes the domain filter when ``DOMAIN.FILTER`` is 0 or its domainNumber equals
``DOMAIN.NUMBER``.

Time epoch
----------

A step of the PTP clock between a frame's ingress and egress would go into
its residence, so the engine counts steps. Cycle n holds a step when the
previous cycle was also out of reset and ``tod_ns`` in cycle n minus
``tod_ns`` in cycle n - 1, taken modulo 2^64 as an unsigned number, is below
``TOD_STEP_MIN`` or above ``TOD_STEP_MAX``. A backward step is therefore
always a step. The epoch E(n) is the number of steps in cycles up to and
including n, modulo 4. It is 0 after reset. Each step adds one to
``TOD_STEP_COUNT`` and sets ``INT_STATUS.TOD_STEP``. ``TOD_EPOCH`` reads the
epoch.

Receive stamps
--------------

A receive tap is armed after reset once ``rx_tvalid`` has been low for
``ARM_IDLE_CYCLES`` consecutive cycles, counted from the first cycle after
reset, and in the cycle after every ``rx_tlast`` beat. An idle run of that
length cannot happen inside a frame. A beat that arrives while the tap is
armed is a frame's first beat and disarms the tap. A frame whose first beat
comes before the tap is armed (for example in the first cycle after reset)
gets a stamp with ``valid`` clear.

For a frame whose first beat comes in cycle n, the ingress wire time is

   T_in = ({tod_ns(n)[47:0], 16'h0} - RX_LATENCY - rx_offset(n)) mod 2^64

where ``RX_LATENCY`` is the port's register as seen in cycle n. For the tlast
beat in cycle m, ``stamp_valid`` is high in cycle m + ``STAMP_LATENCY`` with
``valid`` set, ``epoch`` = E(n), ``ingress_time`` = T_in[47:0], and the class
and messageType of the walk. A stamp with ``valid`` clear is all zero apart
from ``stamp_valid``. ``rx_tuser`` does not change the stamp. Stamps are
issued whatever ``ENABLE`` is.

Correction
----------

Every beat leaves the corrector in the order it came in, and the frame keeps
its length and its tkeep. A frame uses the configuration as it was in the
cycle in which the corrector accepted its first beat: ``ENABLE``, ``MODE``,
``FCS_PRESENT``, ``DOMAIN``, ``MAX_RESIDENCE``, the port's ``TX_LATENCY`` and
the ``LINK_DELAY`` of its ingress port. A register write in the access phase
of cycle w is seen by frames whose first beat is accepted in cycle w + 1 or
later.

A frame is corrected when ``ENABLE`` is 1, it is a PTP message of class event
that passes the domain filter, it is long enough to hold the whole
correctionField (and four more octets when ``FCS_PRESENT`` is 1), and its
source and type call for it:

.. list-table::
   :header-rows: 1
   :widths: 22 10 24 22 22

   * - Ingress port
     - Mode
     - Sync
     - Delay_Req
     - Pdelay_Req, Pdelay_Resp
   * - 0 to 7
     - E2E
     - + R
     - + R
     - + R
   * - 0 to 7
     - P2P
     - + R + ``LINK_DELAY``
     - unchanged
     - unchanged
   * - 8, ``one_step`` set
     - either
     - + R
     - + R
     - + R
   * - 8, ``one_step`` clear
     - either
     - unchanged
     - unchanged
     - unchanged

Ingress ports 9 to 15 are not used and their frames pass unchanged. General
messages, PTP over UDP and every other frame pass unchanged.

The corrector decides before the rest of the common header has arrived, so
for this rule a frame is a PTP message without the Frame walk's condition
that it holds the whole common header.

Let a be the cycle in which the MAC accepts the frame's first beat on
``tx_out``. The egress wire time and the residence are

   T_out = ({tod_ns(a)[47:0], 16'h0} + TX_LATENCY + tx_out_offset(a + TX_OFFSET_DELAY)) mod 2^64

   R = (T_out[47:0] - sideband.ingress_time) mod 2^48

For a one-step Pdelay_Resp the host puts t2 into the sideband time, so R is
the turnaround t3 - t2. ``LINK_DELAY`` is the register of the sideband's
ingress port, in correctionField units. With C the frame's correctionField as
a signed 64-bit number, the new correctionField is

   C' = (C + R + LINK_DELAY) mod 2^64 (``LINK_DELAY`` only where the table
   adds it)

unless one of these holds, in which case it is 0x7FFF_FFFF_FFFF_FFFF:

* ``sideband.stamp_valid`` is 0
* ``sideband.epoch`` differs from E(a)
* R is above ``MAX_RESIDENCE`` x 2^16 (a negative difference is always
  above, because ``MAX_RESIDENCE`` is below 2^31)
* C is not negative and C' is negative (signed overflow)

A saturated frame counts ``CNT_SATURATED`` of its port and sets
``INT_STATUS.SATURATED``. Every other corrected frame counts
``CNT_CORRECTED``, and every frame that leaves without a correction counts
``CNT_UNCHANGED``. Each frame counts exactly one of the three.

FCS and errors
--------------

When ``FCS_PRESENT`` is 1 the stream carries the FCS as its last four octets,
and every frame must then be at least five octets long.
The corrector checks the incoming FCS and writes over the last four octets the
Ethernet CRC-32 of all octets before them as they leave. A frame is damaged
when its incoming FCS is wrong or ``tx_in_tuser`` was high on any of its
beats. A damaged frame leaves with the bitwise complement of that CRC as its
FCS and ``tx_out_tuser`` high on its tlast beat, so a correction never turns a
damaged frame into a good one. When ``FCS_PRESENT`` is 0 the MAC appends the
FCS, the corrector leaves every octet outside the correctionField alone, and
a frame is damaged when ``tx_in_tuser`` was high on any of its beats. Either
way a damaged frame counts ``CNT_DAMAGED`` and sets ``INT_STATUS.DAMAGED``.

While ``ENABLE`` is 0 every frame leaves exactly as it came in, the FCS is
neither checked nor written, and ``tx_out_tuser`` is high on the tlast beat
when ``tx_in_tuser`` was high on any beat of the frame. Such a frame also
counts ``CNT_DAMAGED``. On every other beat ``tx_out_tuser`` is low.

Latency and holding
-------------------

A beat accepted on ``tx_in`` in cycle c is offered on ``tx_out`` in cycle
c + ``DELAY_CYCLES`` when the MAC has taken every earlier beat and the hold
rules below do not apply. With a stream that the switch and the MAC keep busy,
every beat leaves exactly ``DELAY_CYCLES`` after it came in, and no idle cycle
is put into the stream. A beat is held past that cycle only while:

* the MAC has not taken an earlier beat,
* ``FCS_PRESENT`` is 1 and neither the frame's tlast nor the second beat
  after it was accepted three or more cycles before (so that the last four
  octets are known and the incoming FCS is checked), or
* it carries a correctionField octet of a frame that is being corrected, or
  would be if it were long enough, and the new correctionField is not ready.
  It is ready by the latest of cycle x + 4, where x is the cycle in which the
  frame's last correctionField beat was accepted, cycle
  a + ``TX_OFFSET_DELAY`` + 8 and cycle y + 2, where y is the cycle in which
  the beat that settles the frame's length was accepted. That beat is its last
  correctionField beat, or the second beat after it when ``FCS_PRESENT`` is 1,
  or an earlier tlast. A frame that turns out too short is ready in cycle
  y + 2.

Under these rules a continuous stream never meets the third one, whatever its
tags. ``tx_in_tready`` is high while the delay line has room for another beat,
so a MAC stall stalls the switch and nothing is lost. Once the MAC is ready
and the beats that a held beat waits for have been accepted, the beat is
offered within ``DELAY_CYCLES`` + 1 cycles.

Capture records
---------------

A receive record is made for a frame with a valid stamp, of class event, with
``rx_tuser`` low on every beat, that passes the domain filter and whose
messageType bit is set in ``RX_CAPTURE_MASK``, all as configured in the cycle
of its first beat, with ``ENABLE`` 1 then. It holds direction 0, the port, the
messageType, domainNumber and sequenceId, host tag 0 and T_in. It is offered
in the cycle of the frame's stamp.

A transmit record is made for a host frame (ingress port 8) with
``sideband.capture`` set that is a PTP message of either class, with
``ENABLE`` 1 at its first beat. It holds direction 1, the port, the
messageType, domainNumber, sequenceId, the sideband host tag and T_out. It is
offered in the cycle after the MAC accepts the frame's tlast beat.

The capture queue has 16 sources: receive port p is source p and transmit
port p is source 8 + p. With r the first cycle after reset, the drain visits
source (k - r) mod 16 in cycle k. A record offered in cycle t enters the queue
in the first cycle t' >= t in which the drain visits its source, so records
enter in the order of t'. A record that meets a full queue is dropped, counts
``CAPTURE_DROP_COUNT`` and sets ``INT_STATUS.CAPTURE_DROP``. A pop whose
access phase is in cycle p frees its place at the end of that cycle, so a
record that enters in cycle p still meets a full queue and one that enters in
p + 1 is kept. A source that is offered a second record before or in the
cycle in which its first one enters drops the second one the same way. A PTP event message has at least 30
beats, so this cannot happen with well-formed traffic.

The host reads the oldest record from ``CAPTURE_WORD0`` to ``CAPTURE_WORD3``
and removes it by writing ``COMMAND.CAPTURE_POP``. Any access after the pop
reads the next record. A record that entered the queue in cycle t' is counted
in ``CAPTURE_LEVEL`` and readable by every read whose access phase is in cycle
t' + 4 or later, and by no earlier read. While no record is readable,
``CAPTURE_WORD0`` to ``CAPTURE_WORD3`` read 0 and a pop does nothing. A pop
is judged by its access phase like a read, so a pop whose access phase is in
cycle t' + 3 leaves that record in the queue.
``INT_STATUS.CAPTURE_LEVEL`` is 1 in every cycle in which a read of
``CAPTURE_LEVEL`` would return a value at or above a nonzero
``CAPTURE_THRESHOLD``.

Registers
---------

Addresses are byte offsets. Every access completes with no wait state once
``ready`` is high. Bits that a register does not list read as 0 and are
ignored on a write. ``pslverr`` is raised for an unlisted or misaligned
offset and for a write to a read-only register, and an access with
``pslverr`` changes nothing. ``pstrb`` must be ``4'hF`` for a write, else
``pslverr``. ``pprot`` is ignored. A write takes effect in the cycle after its
access phase.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5443_0100
     - Block and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0x4
     - 0 ``ENABLE``, 1 ``MODE`` (0 E2E, 1 P2P), 2 ``FCS_PRESENT``
   * - 0x008
     - ``DOMAIN``
     - RW
     - 0
     - 7:0 ``NUMBER``, 8 ``FILTER``
   * - 0x00C
     - ``MAX_RESIDENCE``
     - RW
     - 10,000,000
     - 30:0 largest residence in ns
   * - 0x010
     - ``TOD_STEP_MIN``
     - RW
     - 10
     - Smallest ``tod_ns`` increment per cycle that is not a step
   * - 0x014
     - ``TOD_STEP_MAX``
     - RW
     - 15
     - Largest ``tod_ns`` increment per cycle that is not a step
   * - 0x018
     - ``TOD_STEP_COUNT``
     - RO
     - 0
     - Steps seen, wrapping
   * - 0x01C
     - ``TOD_EPOCH``
     - RO
     - 0
     - 1:0 current epoch
   * - 0x020
     - ``RX_CAPTURE_MASK``
     - RW
     - 0xC
     - 3:0, bit t makes receive records for messageType t
   * - 0x024
     - ``INT_STATUS``
     - RW1C
     - 0
     - 0 ``CAPTURE_LEVEL`` (not sticky, writes ignored), 1 ``CAPTURE_DROP``,
       2 ``SATURATED``, 3 ``TOD_STEP``, 4 ``RESET_DROP``, 5 ``DAMAGED``
   * - 0x028
     - ``INT_MASK``
     - RW
     - 0
     - 5:0, bit i lets ``INT_STATUS`` bit i raise ``irq``
   * - 0x02C
     - ``CAPTURE_LEVEL``
     - RO
     - 0
     - 10:0 records in the queue
   * - 0x030
     - ``CAPTURE_THRESHOLD``
     - RW
     - 1
     - 10:0 level at which ``INT_STATUS.CAPTURE_LEVEL`` is set, 0 never
   * - 0x034
     - ``CAPTURE_DROP_COUNT``
     - RO
     - 0
     - Records dropped, wrapping
   * - 0x038
     - ``COMMAND``
     - WO
     - 0
     - 0 ``CLEAR_COUNTERS``, 1 ``CAPTURE_POP``, reads 0
   * - 0x040
     - ``CAPTURE_WORD0``
     - RO
     - 0
     - Oldest record's ``wire_time[31:0]``
   * - 0x044
     - ``CAPTURE_WORD1``
     - RO
     - 0
     - ``wire_time[63:32]``
   * - 0x048
     - ``CAPTURE_WORD2``
     - RO
     - 0
     - 15:0 ``sequence_id``, 23:16 ``domain``, 31:24 ``host_tag``
   * - 0x04C
     - ``CAPTURE_WORD3``
     - RO
     - 0
     - 3:0 ``message_type``, 6:4 ``port``, 7 ``direction``, 31 ``VALID``
       (the queue holds a record)

Each port p has a block at 0x100 + 0x40 x p:

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``RX_LATENCY``
     - RW
     - 0
     - Receive MAC latency in correctionField units
   * - +0x04
     - ``TX_LATENCY``
     - RW
     - 0
     - Transmit MAC latency in correctionField units
   * - +0x08
     - ``LINK_DELAY``
     - RW
     - 0
     - Mean link delay of the port's link in correctionField units, added
       to P2P Sync messages that came in on this port
   * - +0x10
     - ``CNT_CORRECTED``
     - RO
     - 0
     - Frames corrected on transmit port p
   * - +0x14
     - ``CNT_UNCHANGED``
     - RO
     - 0
     - Frames passed without a correction
   * - +0x18
     - ``CNT_SATURATED``
     - RO
     - 0
     - Frames whose correctionField was saturated
   * - +0x1C
     - ``CNT_RESET_DROP``
     - RO
     - 0
     - Frame fragments dropped after reset
   * - +0x20
     - ``CNT_DAMAGED``
     - RO
     - 0
     - Frames that left with ``tx_out_tuser`` set

Counters are 32 bits wide and wrap. A frame whose tlast beat leaves in cycle L
is counted by every read whose access phase is in cycle L + 3 or later, and by
no earlier read. The corrector reports the frame from a flop and the counter
adds it at the next edge, so that neither ``tx_out_tready`` nor the 32-bit
increment lies on the path to the read data. ``TOD_STEP_COUNT``,
``CAPTURE_DROP_COUNT``, ``CNT_RESET_DROP`` and the sticky ``INT_STATUS`` bits
show an event at most 3 cycles after it. ``COMMAND.CLEAR_COUNTERS`` clears
every per-port counter, ``TOD_STEP_COUNT`` and ``CAPTURE_DROP_COUNT``, and an
event counted in the same cycle is lost. A sticky ``INT_STATUS`` bit set in
the access cycle of a write-1-to-clear stays set. ``irq`` is high in the cycle
after ``INT_STATUS & INT_MASK`` is nonzero, as a read whose access phase is in
that cycle would show it.

Reset
-----

While ``rst_n`` is low and for two cycles after it rises, ``ready``,
``tx_in_tready``, ``tx_out_tvalid``, ``stamp_valid``, ``pready`` and ``irq``
are low, the receive taps are ignored and no APB transfer completes. The
first cycle after reset (r) is the first with ``ready`` high. In it every
register holds its reset value, the capture queue is empty, the epoch is 0,
an APB access completes, ``tx_in_tready`` is high and every receive tap is
disarmed.

A reset in mid-traffic loses every frame in flight in the engine, every
stamp not yet issued, every record in the queue and every counter. After
reset each corrector:

* offers one null abort beat on ``tx_out`` from cycle r until the MAC takes
  it, so that a MAC left in mid-frame ends that frame as errored, while an
  idle MAC ignores the beat;
* accepts and discards beats until one with ``sideband.start`` set, which is
  the first beat of the first frame it passes, and counts each discarded
  ``tx_in_tlast`` beat in ``CNT_RESET_DROP`` and ``INT_STATUS.RESET_DROP``.

The switch must treat a stamp that never came (its tlast was inside the
reset) as not valid. A frame that then carries an invalid stamp is saturated
when it is corrected.
