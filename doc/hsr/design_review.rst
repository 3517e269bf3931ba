HSR/PRP design review
=====================

The plan of the HSR/PRP engine was reviewed before design work by a reviewer
who had no part in it and who had only the requirements and the plan. The
reviewer recomputed the latency, the sweep period, the forget time and the
macro area and found them sound, then worked concrete cases through the plan
and reported the faults below. Every fix is part of the specification in
:doc:`interface`.

The Murphi models of the two copies and of the table pipeline were run after
the review. Each counterexample they gave is listed below the review findings
with the decision that it forced into the specification.

The last column names the test or run that covers each case. A name in the
form ``bench/test`` is a line of the regression that ``make test`` runs.

Review findings
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Cut-through flags outlived a MAC error. A bit error turned the A copy
       of SeqNr 0x1234 into 0x1235. Its head token inserted the entry of
       0x1235 with ``sent_b`` set and forwarded the frame, and its end token
       discarded the frame for the MAC error but left the flags. The real
       frame 0x1235 arriving later on A was then taken as a duplicate and
       never forwarded toward B.
     - High
     - The head token's outcome is kept per port for the end token of the
       same frame. An end token with ``MAC_ERROR`` or ``BAD_TAG`` takes back
       the flags that its head token changed from clear to set, in the entry
       of its key (the review also freed an entry that the head token
       inserted, which M2 below replaced).
     - ``hsr_corner/hsr_corner_mac_error``, ``hsr_corner/hsr_corner_truncated``,
       ``hsr_corner/hsr_corner_header_rules`` (runts whose SeqNr octets are
       their FCS) and the table pipeline model of ``make model``
   * - 2
     - Four ways missed the duplicate target. With three taps at line rate
       the table turns over in about 1.4 ms, and at 100 us skew four later
       inserts land in one bucket often enough that about 2.4 in 10,000
       duplicates passed.
     - High
     - Five ways in the same six macros. The bucket index is a bijection on
       10 key bits, so only 54 key bits are stored and the compare stays
       exact. The valid bit is dropped because a free entry has no flag set.
     - ``hsr_corner/hsr_corner_duplicate_target`` (figures
       ``hsr_duplicates_passed`` and ``hsr_own_removed``)
   * - 3
     - Entries left the table by eviction long before they expired, so a
       sweeper-only count of ``CntUniqueA/B`` saw almost nothing with one LAN
       silent, and ``CNT_LIVE_EVICT`` fired under ordinary load.
     - Medium
     - The decision stage counts ``CntUniqueA/B`` whenever an entry seen on
       one LAN only leaves the table, by sweep, reuse or eviction.
       ``CNT_LIVE_EVICT`` counts only entries that still wait for a copy.
     - ``hsr_corner/hsr_corner_prp_load``, ``hsr_corner/hsr_corner_bucket_full``,
       ``hsr_top/hsr_top_sweeper`` (a sweep frees and counts every expired
       entry of its bucket, up to five seen on one LAN only)
   * - 4
     - The enable interlock locked itself, and the flush raced traffic. A
       write of ``ENABLE`` = 0 got ``pslverr`` while ``ENABLE`` was 1. With
       that allowed, a flush stepping one bucket per maintenance slot wiped a
       live entry after ``ENABLE`` went back to 1, and the second copy was
       delivered again.
     - Medium
     - ``ENABLE`` can always be written, and only the mode, ``CUT_THROUGH``
       and ``FCS_PRESENT`` are locked while it is 1. A flush runs only while
       the engine is disabled, at one bucket per cycle with a busy bit, and
       ``ENABLE`` = 1 during it gets ``pslverr``. Disabled tokens do not touch
       the table.
     - ``hsr_corner/hsr_corner_flush_enable``, ``hsr_corner/hsr_corner_mode_change``,
       ``hsr_top/hsr_top_registers`` (interlocks, and a flush refused while
       a read runs)

Model checking counterexamples
------------------------------

The first row is the counterexample on which the message model first
stopped. The other rows are the readings of the plan that :doc:`model_checking`
lists as needed for the models to pass, each with the case it decides. The
interface specification states every decision below.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 28 22

   * - #
     - Case
     - Severity
     - Decision
     - Covered by
   * - M1
     - A head token from A makes the entry, the entry leaves the table
       before the end token, and the end token finds no entry.
     - High
     - The end token looks its key up again. A good end token that misses
       inserts the key with ``seen`` and ``delivered`` of its port and
       delivers the frame.
     - ``hsr_corner/hsr_corner_model_cases`` (eviction and sweep between the
       two tokens), the message model of ``make model``
   * - M2
     - An errored frame whose head token made the entry, with the copy of the
       other port setting flags on that entry before the end token.
     - High
     - A take-back clears only the flags that its head token changed from
       clear to set. The entry is free when no flag remains, and an end token
       never frees an entry because its head token made it.
     - ``hsr_corner/hsr_corner_model_cases``, ``hsr_corner/hsr_corner_mac_error``
   * - M3
     - The key of an errored frame is evicted and inserted again in another
       way before its end token, and another key takes its old way.
     - High
     - A take-back finds the entry by key at the end token and uses no way
       number kept from the head token.
     - ``hsr_corner/hsr_corner_model_cases`` (key moved to another way, an
       own entry in its old way, table read against the model)
   * - M4
     - An errored ring frame whose SeqNr was corrupted into the next own
       SeqNr makes the entry before the frame from I takes that SeqNr.
     - Medium
     - An I-frame end token that finds its key sets ``sent_a``, ``sent_b``,
       ``delivered`` and ``own`` on that entry.
     - ``hsr_corner/hsr_corner_model_cases``
   * - M5
     - A runt whose end token goes before its head token.
     - High
     - The late head token changes no flag and forwards nothing, and the end
       token makes the forward decision as without cut-through. The
       specification extends this to every frame without an enabled head
       token, which includes a head descriptor lost to the tap rule and a
       SeqNr beat while ``ENABLE`` was 0.
     - ``hsr_corner/hsr_corner_runt``, ``hsr_corner/hsr_corner_model_cases``,
       ``hsr_top/hsr_top_tap_rule``, ``hsr_corner/hsr_corner_flush_enable``
   * - M6
     - In PRP, a second copy on the same LAN before the copy of the other LAN.
     - Low
     - A copy whose own LAN flag is set counts as multi whether or not the
       copy of the other LAN came. A later copy on the other LAN counts as
       duplicate.
     - ``hsr_corner/hsr_corner_model_cases``
   * - M7
     - Which flags a head token and a good end token set.
     - Medium
     - A head token that forwards sets ``sent`` of the other port, and a good
       end token sets ``seen`` of its port and ``delivered``. The
       specification also sets ``seen`` on every head token and on the end
       token of an own entry. The models set no ``seen`` from a head token
       that does not forward, and their checks hold for both readings,
       because ``seen`` feeds only the counters and the live-eviction rule.
       The tests follow the specification.
     - ``hsr_top/hsr_top_hsr_basic``, ``hsr_corner/hsr_corner_adjacent_slots``
       (looping copy), ``hsr_corner/hsr_corner_mac_error`` (take-back of a
       head token that hit)
   * - M8
     - A token of the same bucket decided one slot after a write-back whose
       data the SRAM read missed.
     - High
     - Every token writes its bucket back, and every token kind, host reads
       included, takes the bucket from the write-back register when the
       index is equal.
     - ``hsr_corner/hsr_corner_writeback_distance``,
       ``hsr_corner/hsr_corner_adjacent_slots``, ``hsr_top/hsr_top_sweeper``
       (host reads next to tokens of the same bucket)
   * - M9
     - A copy that comes after its entry expired and before the sweeper
       reached the bucket.
     - Medium
     - An expired entry never matches, so the copy is a first copy and is
       inserted again, and the duplicate window does not depend on the sweep
       position.
     - ``hsr_top/hsr_top_sweeper``, ``hsr_corner/hsr_corner_expiry``
