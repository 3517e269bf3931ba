Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who had only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
against the requirements added two cases (rows 10 and 11), the queue design
added row 12, the unit layouts added rows 13 and 15 and the placement of
the whole design added row 14. The two input registers of rows 14 and 15
were reviewed in the same way, which added rows 16 and 17. Every fix below
is part of
the specification in :doc:`interface`.

The last column names the test or run that covers the case. A name in the
form ``bench/test`` is a line of the regression that ``make test`` runs.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An alarm flag could outlive its lapse. A host state reset while the
       sweeper held a stale deadline read let the sweeper set the flag after
       the reset. A stream silent for longer than the compare half range, or
       a backward time step, made the returning frame look on time, so the
       flag was never cleared and every later frame was classed initial.
     - High
     - A refreshing frame that finds the flag set always clears it and writes
       CLEAR. Any token that writes supervision state cancels the sweeper
       decision in flight for that subscription.
     - ``corner/corner_review``, ``corner/corner_model_cases``, ``corner/corner_sweep_window`` and the pipeline model of ``make model``
   * - 2
     - A CLEAR could carry an earlier timestamp than its ALARM, when a late
       frame was still in flight while the sweeper raised ALARM.
     - Medium
     - Every record is stamped with ``tod_ns`` in the cycle it is raised. The
       frame keeps its own timestamp on the verdict.
     - ``corner/corner_review``, ``corner/corner_timestamps``
   * - 3
     - Every conforming GOOSE frame would be rejected, because the header
       Length was taken as the APDU length after the header.
     - High
     - The APDU ends Length octets after the start of APPID.
     - ``corner/corner_pcap_tshark``, ``corner/corner_length_forms``
   * - 4
     - Mode changes were not atomic. A change of simulation mode, confRev or
       supervision enable took two commands, and frames between them were
       classified against the wrong counters.
     - Medium
     - A config write can also reset the state in the same token.
     - ``corner/corner_review``
   * - 5
     - A lone record could wait forever below the interrupt level.
     - Medium
     - A second interrupt source fires when the head record is older than a
       programmable time.
     - ``corner/corner_irq``
   * - 6
     - Forwarding missed the token directly ahead, so two frames of one
       subscription in adjacent slots could both count as new events.
     - High
     - Every token has one decision point, which acts for its S5 cycle. It
       forwards the newest of the three write-backs ahead of it and sees
       every sweeper ALARM up to its S5 cycle.
     - ``top/top_adjacent_slots``, ``corner/corner_model_cases``, the forwarding proof of ``make formal`` and the pipeline model of ``make model``
   * - 7
     - A later frame processed first looked late, because slot order can put
       it up to 8 cycles ahead of an earlier frame of the same subscription.
     - Medium
     - A refresh is late only when T is at least one 256 ns unit past the
       stored deadline.
     - ``corner/corner_review``
   * - 8
     - Host commands could starve when every port slot held a descriptor.
     - Low
     - The slot period is 9 and slot 8 belongs to the host.
     - ``top/top_line_rate`` (command latency at the tap-rule limit)
   * - 9
     - The event queue could not hold one storm of 1,024 ALARMs and their
       1,024 CLEARs.
     - Low
     - The queue holds 2,048 records.
     - ``corner/corner_storm``
   * - 10
     - With supervision disabled, a publisher that restarted its counters was
       classed stale indefinitely, because only the alarm flag lets a stream
       restart and it was never set.
     - High
     - Every subscription is timed and its flag set on a lapse. The
       supervision enable only gates the records.
     - ``corner/corner_review``, ``corner/corner_model_cases``
   * - 11
     - GOOSE frames that omit the simulation or ndsCom booleans (both DEFAULT
       FALSE) were rejected as missing a field.
     - High
     - Both booleans are optional and read as false when absent. The order
       check still applies to fields that are present.
     - ``corner/corner_optional_fields``, ``corner/corner_pcap_tshark``
   * - 12
     - Two queue banks could not keep up with one storm. When every
       subscription lapses together and the publishers return ahead of the
       sweeper, records arrive at up to 25 per 9 cycles for about 540 cycles,
       against two bank writes per cycle less the head reads, so the staging
       FIFO would need several hundred entries. Found while the queue was
       designed.
     - Medium
     - Four banks of 512 records, record i in bank i mod 4, with a 16-entry
       staging FIFO whose occupancy is bounded at 11 and asserted.
     - ``corner/corner_storm``, ``corner/corner_queue_overflow``
   * - 13
     - The state stage and supervision boundaries missed the clock. The array
       addresses came straight from the input token, and the supervision
       update and the alarm flag were formed by logic on both sides of the
       unit edge, the flag through the ``tod_ns`` compare. Found by the unit
       layouts.
     - High
     - Every output of both units leaves from a register. The state stage
       decides at S6 for the token's S5 cycle, forwards from S7 to S9 and
       ignores the flag after a write within that window. The supervision unit
       forwards two deadline writes to the sweeper, confirms its decisions two
       cycles after the compare and adds the decisions in flight to the flag
       of a token. A record is counted in ``QUEUE_LEVEL`` five cycles after
       its raise (six since row 15).
     - ``corner/corner_sweep_window``, the ``rmw`` bench, the forwarding proof
       of ``make formal``, the pipeline model of ``make model`` and
       ``make pnr`` of both units
   * - 14
     - The tap inputs missed the clock. ``tap_tdata`` reached the walker
       state through about twenty gate levels, and the whole design missed
       setup by 1.45 ns on it after global placement. Registering the taps
       brings a new failing case of its own: a beat held in the input
       register when reset asserts could reach the walker after reset as
       part of a frame that no longer exists.
     - High
     - Every tap signal and ``tod_ns`` pass through one flop stage at the
       parser's input, and L grows from 22 to 23 cycles. The registered
       valid bit is reset, so a beat presented in the last cycle before
       ``rst_n`` falls is discarded.
     - ``parser/parser_reset``, whose every fourth reset asserts while a
       tlast beat is in the input register, the input register assertions
       of the parser checker, ``top/top_reset_mid_traffic`` and
       ``make pnr PNR_TOP=dmp_frame_parser``
   * - 15
     - The event queue layout missed setup by 0.17 ns from
       ``sup_queue_valid`` into the staging records. The records went from
       the supervision registers through the queue's admission logic in one
       cycle, under half the period, and the minimum input delay of the
       unit budget put about 2 ns of hold buffers on that path. Found by the
       event queue layout.
     - Medium
     - The queue registers the records and their valid at its input, so
       the boundary is flop to flop and is budgeted as driven from flops.
       A record is kept or dropped four cycles after its raise and counted
       in ``QUEUE_LEVEL`` after six. Its timestamp is still taken when it is
       raised.
     - ``corner/corner_host_queue_timing``, ``corner/corner_timestamps``,
       ``corner/corner_storm``, ``corner/corner_queue_overflow`` and
       ``make pnr PNR_TOP=dmp_event_queue``
   * - 16
     - A frame could be accepted across the rise of ``ready``. With the taps
       registered, a first beat presented in cycle r - 1, while ``ready`` is
       still low, reaches the parser in cycle r, when ``ready`` is high. A
       parser that judged the beat by the current ``ready`` would parse the
       frame and give it a verdict, which the acceptance rule forbids.
     - Medium
     - The ready level goes through the input register with the tap
       signals, so each beat is judged by the ``ready`` of its own tap
       cycle.
     - ``top/top_reset_held_beats``, which starts frames in the cycle before
       ``ready`` rises and in the cycle in which it rises
   * - 17
     - The registered records met host pops without a rule. A record raised
       in cycle r reaches the queue one cycle later than before, so a queue
       that is full in r and popped in r + 1 could either keep or drop it,
       and ``QUEUE_LEVEL``, ``QUEUE_OVERFLOW``, ``QUEUE_DROP_COUNT`` and the
       level interrupt could move in either of two cycles.
     - Medium
     - The specification gives the exact cycle of each step for a record
       raised in r: kept or dropped in r + 4 against the pops up to r + 3,
       counted in ``QUEUE_DROP_COUNT`` from r + 5, and in ``QUEUE_LEVEL``, at
       the head and in ``QUEUE_OVERFLOW`` from r + 6.
     - ``corner/corner_queue_entry``, which checks both sides of each step
       with the queue empty and full
