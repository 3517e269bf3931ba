Event queue
===========

``dmp_event_queue`` keeps the ALARM and CLEAR records in the order in which
they were raised and shows the oldest one to the register block. A record
passes through three stores:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Store
     - Size
     - Role
   * - Staging FIFO
     - 16 records, flops
     - Takes up to three records per cycle and hands up to four per cycle
       to the head slots or the banks
   * - Record banks
     - 4 x ``QUEUE_RECORDS``/4 records, ``dmp_ram_1p``
     - Bank ``i mod 4`` holds record ``i`` at address ``(i / 4) mod
       (QUEUE_RECORDS / 4)``
   * - Head slots
     - 8 records, flops
     - Slot ``i mod 8`` holds record ``i`` once it is fetched, and the head
       slot drives ``queue_regs_head``

Every accepted record gets the next record index. Three indexes walk
through the index space: the write index (the record at the staging front),
the fetch index (the first record not yet fetched from the banks) and the
head index (the oldest record). The banks hold the records between the fetch
index and the write index, and the head slots hold those between the head
index and the fetch index. The decisions use the distances between the
indexes (records in the banks, records fetched and records past the head),
which are kept in their own registers, so no index subtraction lies on the
drain path. Each full bank maps to one RM_IHPSG13_1P_512x64 and one
RM_IHPSG13_1P_512x16 macro.

Normal operation
----------------

Records arrive on ``sup_queue_valid`` and ``sup_queue_record`` in the order
sweeper ALARM, frame ALARM, frame CLEAR. They enter a register at the unit's
input (``arrival_valid_q``, ``arrival_record_q``) with no logic in front of
it, and are admitted from that register. They are accepted in that order while
the queue holds fewer than ``QUEUE_RECORDS`` records, counting the staging
FIFO, the banks and the head slots. A record that finds the queue full is
dropped, so the records of one cycle that get in are always the earlier ones.

While the banks are empty, the staging front is written straight into its
head slot (the bypass), as long as the slot lies less than eight records
past the head. Once a record has gone to the banks, every later record goes
there too until the banks are empty again, which keeps the order.

A read of the banks always fetches the whole group at the fetch index, that
is ``min(n, 4)`` records where ``n`` is the number of records in the banks.
It is issued in the first cycle in which the head slots have room for the
group, and it takes priority over the staging writes. The group lands in its
head slots at the end of the cycle after the read, directly from the macro
outputs through a two-input multiplexer.

A pop advances the head index by one and frees the head slot. A pop while
``queue_regs_level`` is zero is ignored.

Timing
~~~~~~

Take a record raised in cycle r. The supervision unit drives it on
``sup_queue_valid`` in cycle r + 3 from its S8 and sweeper registers.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - r + 3
     - On the ports. Input register loaded at the end of the cycle
   * - r + 4
     - Accepted or dropped against ``queue_held_q``. Staging tail written
       at the end of the cycle
   * - r + 5
     - ``queue_regs_drop`` and ``queue_regs_drop_count`` show a drop.
       The record leaves the staging FIFO if it is the front
   * - r + 6
     - Counted in ``queue_regs_level``, and at the head if every older
       record has been popped

These are the cycles that the interface specification fixes (Event queue).
The level follows a fixed rule that a testbench can check exactly: the
internal count of held records minus ``queue_regs_level`` always equals the
number of records accepted in the previous cycle. A pop changes both counts
in the same cycle, so a pop in cycle r + 3 or earlier makes room for the
record and a later one does not.

``queue_regs_head`` reads zero while ``queue_regs_head_valid`` is low. A
count clear (``regs_units_count_clear``) sets the drop count to zero at the
end of its cycle, even when records are dropped in that cycle.

Why four banks
--------------

Each cycle can raise three records, and two 1P banks write at most two. A
long excess over two per cycle is possible. The sweeper raises at most one
ALARM per cycle, and each frame token raises at most two records (a late
frame writes ALARM and CLEAR). When every subscription lapses at about the
same time and the publishers come back while the sweeper is still on its
way round, the sweeper raises one ALARM per cycle while the returning frames
ahead of it are late and raise two records each. With eight frame tokens in
every nine cycles this gives 25 records per 9 cycles for as long as there are
late subscriptions ahead of the sweeper, about 540 cycles at 1,024
subscriptions. A two-bank queue would then need a staging FIFO of several
hundred records. Four banks write up to four records per cycle, so the
staging FIFO stays small.

Staging bound
-------------

In every cycle the banks offer ``4 - k`` write slots, where ``k`` is the
number of records read that cycle. This holds because a read always takes
the whole group in front of the write index (when ``n < 4``) or every bank
(when ``n >= 4``), so the banks it leaves free are exactly the next ones in
write order. Bypassed records use no bank at all.

Let cycle t0 be the last cycle in which the staging FIFO was drained
completely. It then holds at most three records, those that arrived in t0.
In each of the W cycles after t0 it drains at least ``4 - k`` records and
receives at most three, so after them it holds at most ``3 + sum(k) - W``.
The records read in those cycles can never exceed the eight head slots plus
the records popped, and at most one record is popped per cycle, so
``sum(k) <= 8 + W`` and the staging FIFO never holds more than 11 records. It
has 16 entries. The checker asserts both the bound of 11 and that the FIFO
never overflows. The bound does not depend on how often the host pops.

Head availability
-----------------

``queue_regs_head_valid`` is ``queue_regs_level != 0``, and the head slot must
hold a record whenever the level is not zero. A bypassed record is loaded in
the cycle in which it becomes countable. Records go to the banks only while
the head slots are full or the banks are not empty, and a group read is
issued as soon as the head slots have room for it, which happens while at
least four fetched records remain. The group lands two cycles later, and at
most two records can be popped in between, so a pop never uncovers an empty
head slot. The checker tracks the loaded slots and asserts that the head
slot is loaded whenever the level is not zero.

Timing
------

The longest paths start at the macro outputs and end in the head slots, or
start at the distance registers and end at the macro address and enable
pins. The record inputs from supervision end at the input register, so the
admission logic has the whole cycle. Synthesized alone with the layout flow at full size and timed before
placement at the slow corner, the unit had 5.3 ns of setup slack at 80 MHz.

Checker
-------

``dv/checkers/dmp_event_queue_checker.sv`` is bound to every instance. It
asserts that the level and the held count never exceed ``QUEUE_RECORDS``,
that the staging FIFO never overflows and stays within 11 records, that the
head valid equals a nonzero level and the head slot is loaded, that no bank
is read and written in one cycle, that the input register holds the port
records of the previous cycle, that each registered arrival is either
accepted or dropped and drops happen only on a full queue, and the level
timing rule above. It also asserts that at most eight records are fetched and that the
distance registers agree, so that the records in the banks and the fetched
ones add up to the records past the head, and those and the staging FIFO to
the held count. In simulation it keeps its own list of accepted records,
compares the head with the oldest one in every cycle and checks the drop
count.
