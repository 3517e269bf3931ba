Slot scheduler and match table
==============================

``dmp_slot_scheduler`` merges the descriptors of the eight parsers and the
host command into one token stream, one token per cycle at most, and
registers each token before it enters the match table at S0.
``dmp_match_table`` looks every token up in the hash table and the stash,
executes the table commands and hands the token to the state stage in S3.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``rtl/dmp_slot_scheduler.sv``
     - Slot counter, wait count per port, slot multiplexer, S0 register
   * - ``rtl/dmp_match_table.sv``
     - Way SRAMs, stash, compare and priority select, command results
   * - ``rtl/dmp_table_hash.sv``
     - One bucket hash of a command key, as a parity tree
   * - ``dv/checkers/dmp_slot_scheduler_checker.sv``
     - Reference slot counter and wait model, bound to the scheduler
   * - ``dv/checkers/dmp_match_table_checker.sv``
     - Shadow table updated atomically in S0 order, bound to the table
   * - ``dv/formal/dmp_slot_properties.sv``
     - Slot determinism properties for SymbiYosys

Slot scheduler
--------------

The slot counter is a one-hot register of nine bits. It is reset to slot 0
and holds there while ``init_sched_ready`` is low, so the cycle in which ready
rises is slot 0. It then rotates through slots 0 to 8. Slot p (0 to 7)
selects port p and slot 8 the host.

The scheduler keeps no copy of a descriptor. A parser loads its descriptor
register only with ``parser_sched_valid_p2`` and holds it until its next
descriptor, which the tap rule places at least 9 cycles later. Every wait
is at most 8 cycles, so the descriptor is still in the parser when its slot
comes, and the slot multiplexer reads it there. The parser checker asserts
this hold as a property of the parser's interface.

Each port has a valid bit and a wait count. A descriptor whose slot is the
current one is taken at once (wait 0). Otherwise the valid bit is set with a
wait of 1, the wait counts up every cycle, and the descriptor is taken in the
next cycle of its slot with the count as ``slot_wait``. The tap rule keeps
the valid bit clear when the next descriptor arrives, which the checker
asserts.

The host command is taken in a slot 8 cycle in which ``regs_sched_cmd_valid``
is high. ``sched_regs_cmd_taken`` is combinational from the valid and the
slot, so the register block clears its valid at the end of that cycle.

The multiplexer is an and-or over the one-hot slot, and its result is
registered into ``sched_table_token_s0``, so a token reaches S0 one cycle
after the cycle it was taken in. ``valid``, ``host``, ``port`` and
``slot_wait`` are loaded in every cycle, and ``port`` and ``slot_wait`` are
0 for a host token and an idle slot. ``desc`` is loaded in every port slot
and ``cmd`` in every host slot, whether or not a token is taken, so that
neither enable depends on a valid from another unit. The match table clears
the fields a token does not own when it registers the token into S1, so from
S1 on a frame token has a zero ``cmd`` and a host token a zero ``desc``.

The same register holds the initialization pass for the match table
(``sched_table_init_active_s0`` and ``sched_table_init_index_s0``), so the
table clears its buckets one cycle after the other units. The last clear is
written in the cycle in which ``ready`` rises, and no token can reach S0
before the next cycle.

Match table
-----------

Each way is one ``dmp_ram_1p`` of ``BUCKETS`` words of 174 bits. Slot 0 of a
bucket sits in bits 86:0 and slot 1 in bits 173:87, each as a
``dmp_entry_t`` (valid, key, ``sub_id``). The stash is held in flops.

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - S0
     - Select the key and the bucket indexes (the descriptor's hashes for a
       frame, ``dmp_hash0`` and ``dmp_hash1`` of the command key for a
       LOOKUP, the command's bucket for ENTRY_WRITE and ENTRY_READ) and drive
       both way SRAMs. ENTRY_WRITE writes its entry here with a bit mask
   * - S1
     - SRAM access. The read data is registered at the end of S1, before any
       logic, because the macro output arrives 6.4 ns after the clock. In
       the same cycle the stash entries are compared with the key, the
       lowest matching index is kept and registered, and STASH_READ reads
       its entry. STASH_WRITE writes the stash at the end of S1
   * - S2
     - Compare the four way entries with the key, keep the first match in
       priority order or else the stash match, build the command result
   * - S3
     - ``table_rmw_token_s3`` holds the token, ``hit``, ``sub_id`` and
       ``table_result``

A frame with ``goose_ok`` low does not read the SRAMs and leaves with
``hit = 0``. The priority order is way 0 slot 0, way 0 slot 1, way 1 slot 0,
way 1 slot 1, then the stash from index 0.

Ordering
~~~~~~~~

Every token reads and writes each store at a fixed stage, and at most one
token is in each stage, so the table behaves as if each token acted alone at
its S0. The way SRAMs are read and written at the end of S0. The stash is
compared and read in S1 and written at the end of S1. A frame whose S0
follows a write by one cycle therefore reads the new entry, and a frame one
cycle ahead of it reads the old one. Note that the stash write must stay at
the end of S0 or S1, because at the end of S2 the frame behind the write
would still miss it.

Command results
~~~~~~~~~~~~~~~

Host tokens leave with ``hit = 0`` and ``sub_id = 0``. Their outcome is in
``table_result``, and fields a command does not produce are 0.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Command
     - ``table_result``
   * - LOOKUP
     - ``hash0``, ``hash1`` always. On a hit, ``hit``, ``entry`` and the
       location: ``way``, ``bucket`` and ``slot`` for a way hit, or
       ``in_stash`` and ``stash_index`` for a stash hit. The fields of the
       other kind of location are 0, and so is every location field on a
       miss
   * - ENTRY_READ
     - ``entry`` of the addressed way, bucket and slot
   * - STASH_READ
     - ``entry`` of the addressed stash index
   * - Others
     - All zero

Initialization
~~~~~~~~~~~~~~

While ``init_units_active`` is high, the bucket at ``init_units_index`` is
written with zeros in both ways, for indexes below ``BUCKETS``. The stash is
cleared in the same cycles. Every entry therefore reads as all zeros after
initialization, key and ``sub_id`` included. ``BUCKETS`` must not exceed the
length of the initialization pass.

Reduced sizes
~~~~~~~~~~~~~

``BUCKETS`` must be a power of two of at least 2. Below 512, the low bits of
a hash or of the command bucket address the way, and a LOOKUP reports the
bucket that was read. ``STASH_ENTRIES`` can be 1 to 8, and a STASH_WRITE or
STASH_READ to a higher index writes nothing and reads 0.

Timing
------

No logic follows an SRAM output in its own cycle. The S0 paths run from the
scheduler's token register through the address and enable selection of the
match table into the SRAM pins, and for a LOOKUP through the key hash. The
slot multiplexer ends at that register, so no path from the parsers, the
register block or the initialization control reaches an SRAM pin in the
same cycle. The hash is evaluated as nine parity trees over fixed key
masks (about seven XOR levels), because the CRC written as a loop
synthesizes to a chain of about 40 XOR gates. The S1 path compares eight
stash keys and encodes the lowest match. The S2 path compares four way keys
and selects the winning ``sub_id``. The winning entry is not multiplexed,
because its key is the lookup key.

The S0 to S1 register is loaded in every cycle. An enable would put the
token valid, which depends on the slot and pending flags, in front of a
fanout tree of about 480 flops. The later stage registers load only when
their stage holds a token.

Synthesized alone with Yosys at the slow corner and placed roughly with
OpenROAD (global placement, buffering and sizing, ideal clock), the two
units meet 12.5 ns with about 1.4 ns of setup slack, most of the path delay
being fanout buffering.

Verification
------------

The scheduler checker keeps its own slot counter and wait model and asserts
that every descriptor is taken in the first cycle of its slot and reaches S0
one cycle later, unchanged from its arrival and with its wait, that none is
lost, duplicated or overwritten, that the wait is at most 8, that the parser
still holds a waiting descriptor, and that the host command is taken exactly
in slot 8 within one period. It also checks that the table's initialization
pass is the registered copy of the one of the other units. The table checker keeps a shadow table that applies
every command atomically at its S0 and asserts that every token leaves S3
with the outcome the shadow gave it, and that a frame's hashes match its
key.

``make formal`` runs ``dv/formal/slot_determinism.sby``. Its ``prove`` task
proves the scheduler properties without a bound by k-induction (depth 2,
smtbmc with bitwuzla). The environment assumes a reset in the first cycle,
a ready that rises once as the initialization pass ends, the tap rule on
every port, a descriptor that changes only with its valid (the parser's
property) and a command held until taken. The induction is strengthened by
invariants that tie the reference model to the slot counter and the wait
counts. Its ``cover`` task
reaches a wait of 0 and of 8, a host wait of 8 and all eight ports arriving
in one host slot.
