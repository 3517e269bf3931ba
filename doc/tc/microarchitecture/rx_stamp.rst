Receive stamper
===============

``dmp_tc_rx_stamp`` watches one receive tap. It samples the time of every
armed first beat, walks the frame to the PTP common header, and issues the
stamp and, for chosen event messages, a receive capture record exactly two
cycles after the frame's ``rx_tlast`` beat. The top places eight of them,
with ``PORT`` 0 to 7. The unit never stalls the tap.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - n
     - First beat. The unit takes ``tod_ns[47:0]``, the sum of
       ``RX_LATENCY`` and ``rx_offset`` (33 bits), ``ENABLE``, the domain
       filter and ``RX_CAPTURE_MASK``.
   * - n + 1
     - The epoch on ``step_units_epoch_q`` is E(n) and is kept for the frame.
   * - every beat
     - The tag flags, the header word count and the header fields are
       updated, and ``rx_tuser`` is collected.
   * - m
     - ``rx_tlast`` beat. It updates the frame registers like any other beat.
   * - m + 1
     - The wire time is one 64-bit subtract of the kept delay from
       ``{tod_ns[47:0], 16'h0}``. The class, the domain filter and the record
       condition are formed from the frame registers, and the stamp and the
       record are loaded into the output flops.
   * - m + 2
     - ``stamp_valid`` and, for a record, ``stamp_queue_valid`` are high for
       one cycle.

A frame that starts in cycle m + 1 overwrites the frame registers only at
the end of that cycle, after they were read, so back-to-back frames need no
copy. For a one-beat frame the epoch flop is loaded in cycle m + 1 too, so
stage m + 1 takes the epoch straight from ``step_units_epoch_q`` when the
first beat was in cycle m.

Arming
------

An idle counter counts the cycles with ``rx_tvalid`` low, from the first
cycle after reset, and saturates at ``ARM_IDLE_CYCLES``. The tap is armed
when the counter reaches that value or after any ``rx_tlast`` beat, and any
other beat disarms it. A frame starts on an armed beat or on the first beat
after reset. The stamp's ``valid`` bit is the armed flag at the frame's first
beat. The idle rule is applied at any time, not only after reset. Under the
MAC contract both give the same result, because an idle run of that length
cannot occur inside a frame.

Frame walk
----------

Beats are indexed from 0 at the first beat, so beat k holds octets 2k and
2k + 1. The type words that decide the walk are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Beat
     - Use
   * - 6
     - ``81 00`` marks an 802.1Q tag and ``89 2F`` an HSR tag. Any other
       value is the EtherType.
   * - 8
     - With 802.1Q, ``89 2F`` marks an HSR tag. Any other value is the
       EtherType.
   * - 9
     - With HSR alone, the EtherType
   * - 11
     - With both tags, the EtherType

An EtherType of ``88 F7`` starts a count of header words on the following
beats. Word 0 gives messageType and versionPTP, word 2 domainNumber and word
15 sequenceId. The header is whole when word 16 arrives with both octets. A
frame is a PTP message when its EtherType matched, versionPTP is 2 and the
header is whole. The field flops have no reset and no clear, because they are
read only when the header is whole, and then every field was written by the
frame.

Records
-------

A record is offered when the stamp is valid, the class is event,
``rx_tuser`` was low on every beat, and ``ENABLE``, the domain filter and
the ``RX_CAPTURE_MASK`` bit of the messageType pass as they were at the first
beat. It carries the full 64-bit wire time, of which the stamp keeps the low
48 bits.

Reset
-----

Every control flop resets, so a tap is disarmed and the output flops are
zero in the first cycle after reset. A beat in that cycle starts a frame
whose stamp has ``valid`` clear.

Checks
------

``dmp_tc_rx_stamp_checker`` asserts the stamp latency against its own delayed
copy of every ``rx_tlast``, zero stamps outside ``stamp_valid`` and for
``valid`` clear, the class and messageType rules, the arming rule against its
own idle count, and that a record comes only with a valid event stamp whose
messageType and time it repeats.
