Capture queue
=============

``dmp_tc_capture_queue`` collects the capture records of the eight stampers
(sources 0 to 7) and the eight correctors (sources 8 to 15) and keeps up to
``CAPTURE_DEPTH`` of them, oldest first, for the register block. The records
are kept in a two-port RAM of 1,024 words of 104 bits.

Holding and drain
-----------------

Each source has one holding register. A 4-bit drain counter that resets to
0 names the visited source, so source (k - r) mod 16 is visited in cycle k.
In a visit the held record, or failing that a record offered in the same
cycle, is written to the RAM in that cycle, and that cycle is t'. A record
offered outside its source's visit is held. A record offered while its
source still holds one is dropped, also in the cycle in which the held
record leaves.

A record is also dropped when it meets a full queue, that is when 1,024
records are stored. ``queue_regs_drop`` is a flop, one cycle after the drop.
It is a single bit, so it counts one drop a cycle. Sources cannot drop
records in practice, because every record belongs to a frame of at least
24 beats, so the checker asserts that no two drops fall in one cycle.

Memory and head
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Meaning
   * - ``stored_count_q``
     - Records in the queue, for the full test. A write adds one at t', a
       pop removes one at its access edge.
   * - ``unread_count_q``
     - Records in the RAM that have not been read
   * - ``fetch_q``
     - A read was issued at the last edge, so its data is on the RAM output
   * - ``head_q``, ``next_q``
     - The oldest record and the one behind it

A read is issued when the RAM holds an unread record and at most one of
``head_q``, ``next_q`` and ``fetch_q`` is busy. The fetched record moves at
the next edge into ``head_q`` when the head is free or popped and
``next_q`` is empty, else into ``next_q``. The RAM output therefore reaches
a flop through one select only, which leaves about 4 ns after the 7.4 ns
clock-to-output of the macro.

A record that is written at edge t' can be read at edge t' + 1 at the
earliest, so no address is read in the cycle it is written. The only other
way for the read and write addresses to meet is a RAM holding 1,024 unread
records, and then the queue is full and no write happens.

A pop arrives in the access cycle of the ``COMMAND`` write. The register
block sends it only when the head was valid in the setup cycle, so that a
record that reaches the head in the access cycle stays. ``head_q`` takes
``next_q`` at that edge, so the next record is in place before the setup
phase of any later access. The next pop cannot come before the following
access cycle, two cycles later, and by then a new record has been fetched
behind the head.

Level
-----

``queue_regs_level`` counts a record from cycle t' + 3, two edges after its
write, and drops it at the edge of its pop. The register block captures read
data in the setup phase, so a read whose access phase is in cycle t' + 4 is
the first to see the record. When the queue was empty the same record reaches
``head_q`` at edge t' + 2, so level and head agree.

Reset
-----

The counters, pointers, valid flags and the drain counter reset. The record
flops (holding, head and next) have no reset, because each is read only
under its valid flag.

Checks
------

``dmp_tc_capture_queue_checker`` asserts the drain order from reset, that a
held record leaves at its visit, the drop rules and the single drop pulse,
that no address is read while it is written, that a read finds an unread
record and a write finds room, the pointer distance, that the stored count
equals the unread count plus the busy registers, that the level lags it by
exactly the records of the last two writes, and that a counted record is on
the head.
