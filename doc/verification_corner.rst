Corner cases
============

The corner bench drives Durant-MAP with modelled IEDs and with frames built
to sit exactly on the limits of the specification. It reuses the top-level
environment and reference model, so every verdict, record and register read
is still compared with the model by the scoreboard. On top of that, each test
checks the outcome it was written for (a reason, a record count, an ``irq``
level) against a value worked out by hand from the specification, and checks
that the model agrees with that value too. The exception is
``corner_host_random_apb``, whose random accesses are compared with the model
only.

The bench is ``dv/benches/corner.f`` with the top module ``tb_corner``. Its
tests are listed in ``dv/tests/regression_corner.txt``. The clock, the
interface and the DUT instance come from ``dv/tb/dmp_tb_dut.svh``, which the
top-level bench includes as well.

IED publisher models
--------------------

A publisher models one GOOSE stream of one IED. It is placed on one port and
holds a template frame with the stream's addresses, APPID, names, confRev and
optional fields.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Class (``dv/tb/ied/``)
     - Contents
   * - ``dmp_ied_frame``
     - Encoder of one frame: Ethernet header, optional 802.1Q tag, GOOSE
       header with Length counted from APPID, and the goosePdu children in
       table order. It records the position of every TLV, and it lets you
       choose the width of each integer, the length form of each TLV and of
       the goosePdu, padding, FCS octets and a truncation point
   * - ``dmp_ied_publisher``
     - Counters, retransmission schedule and faults of one stream
   * - ``dmp_ied_emission``
     - One frame handed to a tap, with its MAC error flag and a note

A publisher starts with stNum 1 and sqNum 1. A state change increments stNum
and sends sqNum 0 at once, then retransmits after the first interval and
doubles the interval on every retransmission up to the heartbeat. Both
counters wrap from 0xFFFFFFFF to 1. A restart sets both counters back to 1.
TAL is either fixed or a factor times the interval to the next frame, rounded
up to whole milliseconds. The ``t`` field carries the time of the last state
change as a UtcTime, and ``allData`` carries valid boolean, bit-string and
integer entries, so that tshark decodes the whole PDU.

Faults are drawn per frame with a percentage, or set for the next frame only:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Fault
     - Effect
   * - Loss
     - The frame is not sent, the counters still advance
   * - Duplicate
     - The frame is sent twice
   * - Reorder
     - The frame is held back and sent after the next one
   * - Corruption
     - One of the faults below is put into the frame
   * - Silent window
     - Nothing is sent between two times, so supervision lapses
   * - Restart
     - Counters go back to 1 with a new burst

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Corruption
     - Change
     - Reason
   * - ``CORRUPT_TRUNCATE``
     - Frame cut inside the goosePdu
     - TRUNCATED
   * - ``CORRUPT_PDU_LENGTH``
     - goosePdu length off by one
     - BAD_LENGTH
   * - ``CORRUPT_CHILD_OVERRUN``
     - allData longer than the goosePdu
     - BAD_LENGTH
   * - ``CORRUPT_HEADER_LENGTH_SHORT``, ``_LONG``
     - Length below 8, or too long with padding
     - BAD_LENGTH
   * - ``CORRUPT_HEADER_LENGTH_EIGHT``
     - Length exactly 8
     - MISSING_FIELD
   * - ``CORRUPT_INDEFINITE``, ``CORRUPT_LONG_FORM``
     - Length octet 0x80, 0x83 or 0x84 on a child
     - UNSUPPORTED_LENGTH
   * - ``CORRUPT_PDU_TAG``, ``CORRUPT_UNKNOWN_TAG``, ``CORRUPT_ORDER``,
       ``CORRUPT_REPEAT``
     - Wrong goosePdu tag, unknown, swapped or repeated child
     - UNKNOWN_FIELD
   * - ``CORRUPT_MISSING``
     - A mandatory child left out
     - MISSING_FIELD
   * - ``CORRUPT_INTEGER_EMPTY``, ``_LONG``, ``_NO_ZERO``
     - Integer of 0 or 6 to 9 octets, or 5 octets without a leading zero
     - BAD_VALUE
   * - ``CORRUPT_BOOLEAN_SIZE``
     - Boolean of 0, 2 or 3 octets
     - BAD_VALUE
   * - ``CORRUPT_MAC_ERROR``
     - ``tap_tuser`` on a random beat
     - MAC_ERROR
   * - ``CORRUPT_BIT_FLIP``
     - One bit flipped after the Ethernet header
     - Any

Times in the publishers are ``tod_ns`` values. To keep runs short, a test can
raise ``env.ptp.ps_per_cycle`` to 1,000,000, so that the time of day advances
1 us per cycle and 300 ms of traffic takes 300,000 cycles. The sweeper then
visits each subscription about once per millisecond of ``tod_ns``, so tests
that run compressed use TAL values of several milliseconds. The storm and
timestamp tests run at the nominal rate, because they measure alarm lateness
and timestamps in real time. The storm test runs the clock 64 times fast only
while every deadline is still more than 20 us away.

Captures and the tshark check
-----------------------------

Every frame a corner test sends is written to
``build/pcap/<test>.seed<n>.pcap``, a classic pcap file with link type
Ethernet, stamped with the time of day of the frame's tlast cycle. A test run
with ``+CASES=<group>`` gets ``<test>.<group>.seed<n>.pcap``, so that runs of one
test in parallel never share a capture. At the end of the test the capture is
decoded with::

    tshark -n -r build/pcap/<test>.seed<n>.pcap -T fields -E occurrence=f \
      -e frame.number -e goose.appid -e goose.length \
      -e goose.timeAllowedtoLive -e goose.stNum -e goose.sqNum -e goose.confRev

For every frame that the reference model parses without error, the APPID,
header Length, TAL, stNum, sqNum and confRev that tshark decodes must equal
the model's parse of the same octets. The dissector reads TAL and confRev as
signed 32-bit integers, so those fields are compared modulo 2^32. Frames whose
integers start with an octet of 0x80 or more are skipped, because BER reads
them as negative while the specification reads them as unsigned. The test
fails when tshark is not installed, exits with an error, prints a line that
cannot be parsed, or prints a line count different from the frame count.

Running the tests
-----------------

Run the corner tests with::

    python3 dv/run_tests.py --bench corner

or build the bench by hand and pass a test name::

    verilator --binary --timing --assert -Wno-fatal --x-assign unique \
      --x-initial unique -Mdir build/bench_corner -f dv/benches/corner.f
    build/bench_corner/Vtb_corner +TEST=corner_review +verilator+seed+1 \
      +verilator+rand+reset+2

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 24 54 22

   * - Test
     - Covers
     - Measures
   * - ``corner_pcap_tshark``
     - Twenty publishers with every combination of goID, simulation and
       ndsCom, tagged and untagged, padded and unpadded, with and without FCS
       octets, integers of 1 to 5 octets and non-minimal widths, bursts and
       heartbeats, one corrupting and duplicating
     - Frames compared by tshark
   * - ``corner_optional_fields``
     - goID, simulation and ndsCom each absent, false and true, on a live
       subscription, and a simulation subscription that needs the flag
       present and true
     - None
   * - ``corner_truncated``
     - Frames cut after every octet of the Ethernet header, tag and GOOSE
       header, after the goosePdu tag and inside its length, and after the
       tag, inside the length, before, inside and after the content of every
       child, for short and long length forms. An unpadded whole frame is
       accepted, a cut frame with a MAC error is MAC_ERROR
     - None
   * - ``corner_length_forms``
     - 0x81 and 0x82 forms, minimal or not, on every child and the goosePdu,
       allData long enough for natural 0x81 and 0x82 lengths, 0x80, 0x83,
       0x84 and 0x85 to 0xFF on every child and the goosePdu, Length 0 to 10,
       Length and goosePdu length off in both directions, Length beyond the
       frame, children past the goosePdu end
     - None
   * - ``corner_rollover``
     - stNum and sqNum across 0xFFFFFFFF to 1, 0 after a wrap, both sides of
       the half range, and four publishers whose retransmissions and state
       changes wrap
     - None
   * - ``corner_tal_limits``
     - TAL 0 in one, two and five octets (lapse, INITIAL with CLEAR, late
       refresh), TAL 0xFFFFFFFF with a time step to 30 us before the lapse,
       and the same with T + TAL wrapping past 2^64 ns. Deadlines are
       compared with the formula of the specification
     - None
   * - ``corner_irq``
     - CMD_DONE, TAP_OVERRUN, QUEUE_LEVEL and QUEUE_AGE with and without
       their enables, W1C with and without strobes, writes to RO bits,
       threshold 0, one ALARM below the level threshold so only the age
       source fires, and byte strobes on every RW register and on ``CMD``
     - Age ``irq`` delay
   * - ``corner_queue_overflow``
     - 32 TAL-0 streams fill the stalled queue past 2,048 records, then
       level, drop count, overflow status and ``irq``, the drain, W1C,
       recovery CLEARs and COUNT_CLEAR
     - None
   * - ``corner_storm``
     - 1,024 subscriptions lapse within 66 us with the host stalled, then
       all recover, so the queue holds exactly 2,048 records
     - ``alarm_lateness_max_ns``, ``alarm_early``, ``records``
   * - ``corner_timestamps``
     - 96 streams with TAL 0 and 1 ms under random traffic, and eight
       cycles with a sweeper ALARM, a frame ALARM and a frame CLEAR at once
     - ``record_timestamp_mismatches``, ``records``
   * - ``corner_publishers``
     - Twelve publishers over 300 ms of compressed time: clean, lossy,
       duplicating, reordering, corrupting, mixed, a silent window that
       lapses and a restart. Two seeds
     - None
   * - ``corner_review``
     - A state reset with its S5 one cycle after to four cycles before the
       sweeper decision, a late frame with its S5 two cycles after to five
       cycles before it, two ports with the deadline between their
       timestamps at eight offsets, simulation and confRev changes with both
       streams running, supervision disabled near the deadline with and
       without the clear option, an unsupervised restart, a lapsed and an
       armed stream across a forward step past the half range and a backward
       step. Every stream here omits simulation and ndsCom
     - None
   * - ``corner_model_cases``
     - The cases that model checking asks of a top-level test, listed
       below. ``+CASES=forwarding``, ``sweeper`` or ``counters`` runs one
       group
     - None
   * - ``corner_sweep_window``
     - The meeting of the sweeper and the state stage just outside the cancel
       window, on subscriptions armed with TAL 0 that have lapsed. A late
       refresh and a state reset each with S5 four and five cycles before the
       sweeper decision (no sweeper ALARM, only the frame's ALARM and CLEAR
       after the refresh), a refresh with S5 one to three cycles after the
       sweeper ALARM (INITIAL with a frame CLEAR), and a late refresh one to
       three cycles before a decision that it cancels, followed by a
       retransmission one cycle after the decision that must not see an
       ALARM. The records and flags of each subscription are checked
     - None
   * - ``corner_stash_order``
     - STASH_WRITE making a key valid and then invalid, only in the stash, at
       stash indices 3 and 7, with one frame of the key at S0 one slot before
       the command (port 7) and one at S0 one slot after it (port 0)
     - None
   * - ``corner_registers``
     - Reset value of every register during initialization and after
       ``ready``, a reset returning written registers, ``pslverr`` on command
       registers before ``ready``, each byte strobe on every RW register,
       ``CMD`` merged from its strobes, illegal opcodes as written and as
       merged, every ``CMD_*`` write while busy, W1C with and without
       strobes, RO status bits and RO registers ignoring writes, every
       unlisted and misaligned offset, tap-rule overruns on two ports
       (counted against the previous accepted frame), result registers
       reloaded by every command (LOOKUP misses of the two hash examples),
       COUNT_CLEAR, and pops of a queue with one record and of an empty
       queue
     - None
   * - ``corner_host_cmd_timing``
     - At every slot phase, a CONFIG_READ whose ``CMD_STATUS.BUSY`` and
       ``STATUS.CMD_BUSY`` are read in each of the 27 cycles after the write.
       BUSY must agree in both registers, fall once, and fall no earlier than
       S5 and within 24 cycles. A staging write gets ``pslverr`` exactly while
       BUSY reads 1, ``RESULT_CONFREV`` and ``CMD_DONE`` keep their old values
       before completion and take the new ones after it, a W1C of
       ``CMD_DONE`` from three cycles before to the completion cycle leaves
       the bit set and one to three cycles after it clears it, and ``irq``
       follows ``INT_STATUS`` and ``INT_ENABLE`` by one cycle. Then the BUSY
       edge and ``CMD_DONE`` of every opcode from 1 to 9 at every slot phase,
       with the result register of each read command one cycle either side
       of completion
     - Completion cycle after the ``CMD`` write, per slot phase and opcode
   * - ``corner_host_table_order``
     - One key sent on every port in every slot the tap rule allows, always
       including the slots just before and just after each table write,
       while ENTRY_WRITE and STASH_WRITE commands add it, point it at another
       subscription, delete and add it again in one place, make it valid in
       several of way 0, way 1 and two stash entries at once, and move it
       from the stash to way 0, new place first. Every frame's reason and
       ``sub_id`` at its port must follow the command order and the priority
       rule, and a LOOKUP after each write must return the place and entry of
       the host's copy of the table. A STATE_READ between frames one slot
       before and one slot after it returns the state left by the frame
       before it
     - None
   * - ``corner_traffic_fields``
     - Integers of 1 to 5 octets whose first octet is 0x80 or more or a
       leading zero, read back as state and deadlines, booleans of 0x01, 0x02,
       0x80 and 0xFE, PCP 7 and DEI set, a priority tag matching an untagged
       key, VID 0xFFF, two stacked tags, 0x88A8 and other EtherTypes, reserved
       fields, the source address and TLV-like octets after the APDU, every one
       of the 76 key bits flipped, and the action at the port under three
       ACTION patterns (3 acting as drop) and the reset values
     - None
   * - ``corner_traffic_long_frames``
     - GOOSE frames of exactly 65,535 octets, tagged and untagged, and of
       65,534, the same APDU with one or two more octets (MAC_ERROR), IPv4
       frames of 65,535 and 65,536 octets, header Length 0xFFFF with every
       length consistent in a frame of 65,535 octets (TRUNCATED), a goosePdu
       length one short in the 0x82 form, and the state after each rejection
     - None
   * - ``corner_traffic_mac_errors``
     - ``tap_tuser`` on the first, a middle, the last and a padding beat,
       ``tap_tkeep`` of 2'b00, 2'b01 and 2'b10 on the first, middle, next to
       last and last beats, a legal 2'b01 on the last beat of odd and even
       counts, three idle cycles before every beat carrying random
       ``tuser``, ``tlast`` and ``tkeep``, MAC_ERROR over non-GOOSE, unmatched,
       confRev, BAD_LENGTH and TRUNCATED, the clean frame after each error, runts
       of 1 to 21 octets, and one-octet runts on every port 9 and 8 cycles
       apart with the verdict and overrun counters
     - None
   * - ``corner_traffic_slot_chain``
     - 60 runs of eight frames in consecutive port slots, starting at a random
       slot so that some runs span the host slot, of two subscriptions with
       random new events, retransmissions, missed events, duplicates, stale
       frames and failed checks, counters crossing the wrap, and reasons
       worked out from the class table. Two seeds
     - None
   * - ``corner_traffic_no_refresh``
     - Duplicate, stale, confRev, simulation, ndsCom, errored and truncated
       frames every 150 cycles on a stream with TAL 3 ms, no alarm before the
       lapse, one sweeper ALARM within one sweep period plus the grace after
       it, and INITIAL with a frame CLEAR on the next retransmission
     - None
   * - ``corner_host_reset``
     - Twelve resets of 1 to 8 cycles during traffic on four ports, each with
       every RW register away from its reset value, nonzero counters, sticky
       interrupt bits set and a CONFIG_WRITE caught before its S5. In the
       first cycle in which transfers complete, a read at its reset value, an
       ``INT_ENABLE`` write that is taken, or a ``CMD_SUB_ID`` write that gets
       ``pslverr`` and is not taken. Then every readable register at its reset
       value before ``ready``, and after ``ready`` the config of the caught
       CONFIG_WRITE unchanged
     - None
   * - ``corner_host_queue_timing``
     - ``QUEUE_LEVEL``, ``QUEUE_HEAD_INFO`` and both timestamp words read
       exactly 6 cycles after a sweeper ALARM raised into an empty queue, the
       level and head 6 cycles after a frame ALARM and CLEAR raised at one
       S5, and the head record and timestamp unchanged in every second cycle
       from 2 before to 7 after a second record arrives. Then 32 TAL-0
       streams fill the stalled queue past 2,048 records: level, drop count,
       the level source at thresholds 0x000, 0x7FF and 0x800 (set) and 0x801
       and 0xFFF (clear), ``QUEUE_OVERFLOW`` set again by a drop after its
       W1C with the queue full, the source set at 0x7FF and clear at 0x800
       after one pop, and the drop count after the drain
     - None
   * - ``corner_queue_entry``
     - The cycles of a record raised in cycle r. Into an empty queue:
       ``QUEUE_LEVEL`` and ``QUEUE_HEAD_INFO`` still empty in r + 5, a pop in
       r + 5 ignored and one in r + 6 taking the record, and the level source
       on ``irq`` in r + 7 but not r + 6. Into a full queue:
       ``QUEUE_DROP_COUNT`` old in r + 4 and new in r + 5,
       ``QUEUE_OVERFLOW`` clear in r + 5 and set in r + 6 with its ``irq`` in
       r + 7, a counter clear in r + 4 winning over the drop and one in r + 3
       not, and a pop in r + 3 making room while one in r + 4 does not
     - None
   * - ``corner_host_age_limits``
     - The age source alone, in ``INT_STATUS`` and on ``irq``: quiet on an
       empty queue with limits 0 and 0xFFFFFFFF, quiet with one fresh ALARM
       at the head and the largest limit and set with limit 0, set with the
       largest limit after backward steps of ``tod_ns`` of 10 ms and to 500 ns
       below the head timestamp, quiet again after the forward steps back,
       and quiet with limit 0 once the queue is drained
     - None
   * - ``corner_host_random_apb``
     - 4,000 random APB accesses during traffic on seven ports: reads of every
       listed register, accesses to unlisted and misaligned offsets, writes
       with random strobes to RW registers, RO registers, ``INT_STATUS`` and
       ``CTRL``, and ``CMD`` writes of any opcode as merged from the strobes,
       with table and config writes replaced by LOOKUP. ``pslverr`` and every
       read are compared with the model, and every counter is read after a
       COUNT_CLEAR and more traffic. Two seeds
     - None
   * - ``corner_review_rtl``
     - A STATE_READ with its S5 two cycles before to two cycles after the
       sweeper ALARM of a lapsed subscription (ALARM read from the decision
       cycle on), and supervision across the wrap of ``tod_ns[53:8]`` at
       2^54 ns: a TAL-0 refresh 2 us before the wrap followed by a late
       refresh 1 us after it (frame ALARM and CLEAR), and a TAL of 1 ms armed
       400 us before the wrap that raises no ALARM until its deadline and the
       grace have passed
     - None

Model-checking cases
--------------------

Every case that the model-checking document lists for a directed top-level
test is covered here. Frames are placed by their S0 cycle, with the slot and
sweeper arithmetic of the specification, and each verdict is checked both in
the model and at the port.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test
   * - ``forward_s6_s7``, ``forward_s6``, forwarding
     - ``corner_model_cases`` (forwarding): S0 1 to 4 cycles apart on two
       ports, within the slot run and across the host slot, as two events,
       an event then a retransmission, and a stale frame then an event
   * - Forwarding and cancel by subscription
     - ``corner_model_cases``: frames of two subscriptions whose numbers
       differ in bit 9, S0 1 to 4 cycles apart, and a refresh of a
       subscription differing in bit 9, 0 or 8 at S5 1 to 3 cycles before
       the sweeper raises another
   * - Host tokens in the pipeline model
     - ``corner_model_cases`` (forwarding): a state reset, a config write
       with the clear option and a confRev change at host slot h, with frames
       at S0 h - 1 and h + 1 to h + 4
   * - ``cancel_s6_s7``, ``cancel_s6``, cancel window
     - State reset at offsets -1 to 4: ``corner_review``. Refresh at offsets
       -2 to 5: ``corner_review``. Config write with the clear option at
       offsets 0 to 4: ``corner_model_cases`` (sweeper)
   * - ``sweep_alarm_unseen``, ``sweeper_flag_wins``
     - ``corner_model_cases`` (sweeper): records in order with one
       timestamp, INITIAL, and the flags read back as valid and armed
   * - ``late_margin_zero``
     - ``corner_model_cases`` (counters): the third frame at the lowered
       deadline is on time, and at one unit past it is late
   * - ``same_by_equality``, counter wrap
     - sqNum 0 after 0xFFFFFFFF, stNum 0xFFFFFFFF then 1 and sqNum
       0xFFFFFFFF then 1: ``corner_rollover``. stNum 0 after 0xFFFFFFFF,
       which keeps the stored stNum, and stNum 0xFFFFFFFE then 1:
       ``corner_model_cases`` (counters)
   * - ``slow_channel``
     - ``corner_model_cases`` (counters), with the state read back
   * - Restart
     - ``corner_model_cases`` (counters) with the frames placed around the
       sweeper visit, and ``corner_review`` with a publisher model
   * - Failed checks
     - ``corner_model_cases`` (sweeper): simulation, confRev and ndsCom
       failures, the last ones at S5 one to three cycles before the sweeper
       decision

Interpretations
---------------

The corner tests expect the following where the specification is not
explicit. Each one is a question for the specification, not a tolerance.

* The distance rule makes 0 after 0xFFFFFFFF the same value (DUPLICATE for
  sqNum) and 0 after 0xFFFFFFFE one ahead, while 0xFFFFFFFF after 0 is behind.
  ``corner_rollover`` expects exactly these results.
* A frame at S5 in the cycle of a sweeper ALARM for its subscription is
  classified INITIAL, because the alarm flag it sees is already set.
* A state reset with its S5 four or more cycles before a sweeper decision
  leaves nothing to raise, so no ALARM follows.
* A forward step of more than half the compare range makes an armed deadline
  look far ahead, so it never lapses and the next frame is on time.
* The age source raises ``irq`` exactly two cycles after the first cycle in
  which ``tod_ns`` minus the head timestamp reaches the limit.
* A header Length of 9 or 10, which leaves no room for the goosePdu length,
  gives BAD_LENGTH.
* A write to ``CMD`` starts a command whatever its strobes, with the opcode
  and CLEAR_STATE merged from the strobed bytes. The opcode check for
  ``pslverr`` applies to the merged opcode.
* ``CTRL`` and ``QUEUE_POP`` are write-only and read 0, their reset value.
