Duplicate table
===============

``dmp_hsr_dup_table`` holds the entries of {SA, SeqNr} that the engine has
seen and decides every token that the scheduler issues. All table changes
are made in one decision stage, in token order, and every token gets one
result on ``table_verdict_result_s3``. The unit also runs the
initialization pass, the flush, the sweeper, the age counter, the
sequence counter of frames from I and the head-outcome store.

The module has two parameters.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Parameter
     - Default
     - Meaning
   * - ``BUCKETS``
     - 1,024
     - Number of buckets. The bucket index is the low ``$clog2(BUCKETS)``
       bits of the 10-bit bucket, so you can run the unit with a small table
       for formal proofs. Below 1,024 buckets the stored tag no longer gives
       back the whole key, so use reduced sizes only where key aliasing does
       not matter.
   * - ``STAMP_UNIT``
     - 4,096
     - Cycles of one age stamp unit, a power of two. ``dmp_hsr_top`` passes
       its own ``STAMP_UNIT`` down. A small unit lets a testbench take the
       16-bit stamp through its wrap in simulation. ``FORGET_TIME`` counts in
       this unit, so only the default meets the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Contents
   * - ``dmp_hsr_dup_table.sv``
     - Pipeline, RAM port, forwarding, sequence counter
   * - ``dmp_hsr_table_decide.sv``
     - Decision logic of one token (combinational)
   * - ``dmp_hsr_table_control.sv``
     - Initialization pass, flush, age counter, sweep pointer
   * - ``dmp_hsr_head_outcome.sv``
     - Head outcome per ring port and frame parity

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Store
     - Size
     - Access
   * - Table RAM
     - ``BUCKETS`` x 380 (``dmp_ram_1p``)
     - One bucket of 5 entries of 76 bits per word, way 0 in the low bits.
       Read by every token in its slot cycle, written back two cycles
       later, cleared by the initialization pass and the flush. Under
       ``DMP_SRAM_MACROS`` the wrapper maps it to six 1P 1024x64 macros.
   * - Head outcome
     - 4 x 3 bits of flops
     - Written by every head token, read by the end token of the same
       port and parity
   * - Age counter
     - 28 bits
     - Counts cycles from ``ready``. The stamp is bits 27:12 (16 bits above
       ``$clog2(STAMP_UNIT)``).
   * - Sequence counter
     - 16 bits
     - Next SeqNr of a frame from I, with a pending host write

Pipeline
--------

A token is valid on ``sched_table_token_s0`` in its slot cycle s, which is
always even after ``ready`` rose.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - S0 (s)
     - The RAM address is formed and the bucket is read. For a frame from I
       the address is ``sa_hash ^ CRC10({48'b0, counter[15:10]}) ^
       counter[9:0]`` with the current sequence counter, and the tag is
       built from the counter too. A maintenance token reads the host
       bucket or the sweep pointer, which then steps.
   * - S1 (s + 1)
     - The RAM output is registered at the end of the cycle with no logic
       in front of it. In parallel the token is compared with the
       write-back register, which holds the bucket decided in cycle s:
       bucket match, five tag compares, free and expired vectors and the
       ages against the stamp of cycle s + 2. These are registered too.
   * - S2 (s + 2)
     - The same compares are made on the registered RAM data, and the
       forwarded or the RAM set is chosen by the registered bucket match.
       The decision follows, and the new bucket, the result and the host
       read data are registered.
   * - S3 (s + 3)
     - The write-back register is written to the RAM (odd cycle), and the
       result and the host read data are valid.

Forwarding
~~~~~~~~~~

A token read in cycle s sees every write-back up to the end of cycle s - 1,
which covers every token decided in cycle s - 2 or earlier. The only token
it can miss is the one decided in cycle s, two cycles ahead, whose bucket is
in the write-back register from the end of cycle s until cycle s + 2. The
token takes that register instead of the RAM data when the register is
valid and holds the same bucket. The register is valid for every token that
writes (lookups, take-backs and sweeps). A host read, a disabled token or a
token that needs no table leaves it invalid, and then the RAM data is
current. Tokens 4, 6 and 12 cycles apart need no forwarding.

The decision stage sees only the 2-to-1 choice of precomputed vectors on the
forwarded side. On the RAM side it needs no subtract before the way choice.
A stamp is expired when it lies on the circular range from the current
stamp + 1 to the current stamp minus ``FORGET_TIME``, and both ends of that
range are registered a cycle ahead, so expiry is two 16-bit compares per
way. The oldest way is chosen from the signs of the pairwise stamp
differences. This is exact because the choice by age is made only when no
way is free or expired, so every age is below ``FORGET_TIME`` and so below
2^15 units. The longest path then runs from the registered RAM data through
one 54-bit tag compare, the hit and way priority, the flag update and the
380-bit next-bucket multiplexer into the write-back register.

RAM port
~~~~~~~~

The single RAM port is given, in this order, to the initialization pass,
the flush, the write-back and the token read. Reads come only in even and
write-backs only in odd cycles, so the last two never meet. A write-back
that meets the flush is dropped, because the flush clears its bucket in the
same pass.

Decisions
---------

Every token is decided by the verdict tables of the HSR/PRP engine
interface specification. The table follows these rules where the tables
leave the implementation a choice. The rules on the end token's lookup, the
take-back, the frame from I and PRP counting are the readings under which
the Murphi models of the table pass (see :doc:`../model_checking`).

* A hit needs an entry that is not free, is not expired and has the same
  54-bit tag. A matching expired entry is treated as absent.
* A token that misses and finds an expired entry with its tag inserts into
  that way, ahead of any free way. Every insert does so, and no other write
  adds a tag, so a bucket never holds two used entries with one tag. The
  choice reuses the tag compare of the lookup, and at most one way can
  qualify, so it adds one 2-to-1 multiplexer behind the compare and no
  priority encoder.
* A head token of a frame whose mode is PRP or whose ``cut_through`` is 0
  changes nothing and returns a result with ``valid`` = 0, so no head
  verdict is given. A disabled head token in HSR with cut-through returns
  ``DISABLED``.
* An end token of A or B uses the head outcome only when ``head_done`` is 1
  and the stored outcome says that the head token decided (it was enabled,
  not ``frame_ended`` and not met by a flush). Otherwise the end token makes
  the forward decision itself, as with cut-through off.
* An end token that makes the forward decision takes its reason from the
  delivery, as in the end verdict column. A copy that is forwarded but not
  delivered gets ``to_a`` or ``to_b`` only, reason ``DUPLICATE`` and edit 0.
  Edit 1 is given only with ``to_i``.
* A good tagged end token looks its key up again. When the entry has left
  the table since the head token, the end token inserts the key with its own
  ``seen`` bit and ``delivered`` and delivers the frame.
* A take-back clears exactly the flags that the head token changed from
  clear to set, in the live way that holds the frame's key at the end token.
  The entry is freed when no flag is left, which is the case when the head
  token inserted it and no other token touched it since. An entry that the
  copy from the other port hit in the meantime keeps that copy's flags, so
  the copy is not forwarded or delivered again. The head outcome therefore
  holds only whether the head token decided and which of its two flags it
  set, and no way number.
* A frame from I in HSR mode that hits a live entry of its key sets
  ``sent_a``, ``sent_b``, ``delivered`` and ``own`` on it and keeps its stamp.
* In PRP a copy whose own LAN flag is already set counts ``multi``, and a
  copy that finds ``delivered`` set without its own LAN flag counts
  ``duplicate``.
* A good HSR end token whose head token decided counts ``multi`` when the
  head token found its own ``seen`` bit already set, which the head outcome
  holds. The entry that the head token saw can expire or be replaced before
  the end token, so the end token's own lookup does not decide this.
* A freed entry is written as all zeros, so a host read shows tag, flags and
  stamp 0 for every free way.
* The end verdict carries the frame's own SeqNr when the frame has one (a
  complete HSR tag in HSR mode, a good trailer in PRP mode) and 0 otherwise,
  unless edit 2 gives the new SeqNr.

Events
~~~~~~

The ``events`` field of the result carries one bit per counter event,
except ``unique_a`` and ``unique_b``, which are counts of 0 to 5.
``unique_a``, ``unique_b`` and ``live_evict`` can come with any token that
inserts (head, end and interlink tokens) and with sweep tokens, whose
results are valid with kind ``KIND_MAINT``. An insert counts at most one
leaving entry. A sweep frees every expired entry of its bucket in one
write-back and counts each entry seen on one LAN only, so one sweep result
can carry up to five in the two counts together.

Initialization and flush
------------------------

After reset the initialization pass writes zeros to one bucket per cycle,
starting in the first cycle with ``rst_n`` high, and ``table_units_ready``
rises ``BUCKETS`` cycles after that cycle. The age counter and the sweep
pointer start from 0 in the cycle in which ``ready`` rises.

A pulse on ``regs_table_flush_start`` in cycle f starts a flush when the
table is ready and no flush runs. ``table_regs_flush_busy`` is high from
f + 1 to f + 1026. The flush writes bucket k in cycle f + 1 + k, and the
two last busy cycles cover the tokens whose read met the flush. Every token
decided while the busy bit is high is handled as disabled: frame tokens
return ``DISABLED`` and change nothing, a frame from I takes no SeqNr, a
sweep frees nothing and a host read returns an all-zero bucket. The sweep
pointer and a pending sequence counter write still advance.

Sequence counter
~~~~~~~~~~~~~~~~

A pulse on ``regs_table_seq_write_valid`` stores the value as pending. The
first maintenance token decided in a later cycle loads it into the counter.
A frame from I takes the counter in its decision cycle, and the counter
steps by one, wrapping at 16 bits, when the frame takes a SeqNr.
``table_regs_seq_counter`` shows the counter.

Verification
------------

The unit testbench (``dv/hsr/unit/table``, bench ``hsr_table``) drives the
token port as the scheduler does and compares every result and every host
read with a reference of the table written from the interface
specification. The bound checker ``dmp_hsr_dup_table_checker`` keeps a
shadow of the table and asserts that every decision sees the bucket that
the earlier tokens left, one RAM access per cycle with reads even and
write-backs odd, no token before ``ready``, that the initialization
pass and the flush keep tokens out of the table, that no bucket that a
token reads or writes holds two used entries with one tag
(``a_one_entry_per_key`` and ``a_write_one_entry_per_key``), and that the
sweeper takes at least every second maintenance slot and visits every bucket
within 2 x ``BUCKETS`` maintenance slots (``a_sweep_every_second_slot`` and
``a_bucket_visit_bound``). Run the tests with:

.. code-block:: sh

   DMP_BUILD=build/table python3 dv/run_tests.py --bench 'hsr_table*' --jobs 2

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - ``table_init``
     - RAM cleared after reset from random contents, ``ready`` timing, a
       frame in the first slot after ``ready``
   * - ``table_hsr_rows``
     - Every HSR row from A and from B, cut-through on and off, frames
       from I
   * - ``table_prp_rows``
     - Every PRP row from A and from B, frames from I
   * - ``table_adjacent``
     - Both copies in adjacent slots of one period, HSR and PRP
   * - ``table_distance``
     - A token of the same bucket 2, 4, 6 and 12 cycles behind a write-back
   * - ``table_slot_pairs``
     - Two tokens of one bucket in every pair of adjacent slots, with one
       key and with two inserting keys, including an interlink insert
       followed by a sweep or a host read, and a sweep that frees an entry
       followed by the A-head token of the next period
   * - ``table_full_bucket``
     - Insert into a bucket of five live entries, oldest stamp and tie
       rules, ``live_evict`` in PRP and HSR, an end token whose entry was
       evicted after its head token
   * - ``table_expire``
     - An entry expiring between two copies, which the copy after expiry
       replaces in its way, an end token whose entry was swept after its
       head token, and a second copy on B whose entry expires between its
       head and end tokens and which counts ``multi``
   * - ``table_forget_raise``
     - ``FORGET_TIME`` 0, then raised to 1,000 after repeated inserts of one
       key: two frames on A, copies on A and B in four adjacent slots, an own
       key inserted twice from I after counter writes, and a take-back of a
       head token that reused the expired entry. Each bucket holds one entry
       of the key, and the copy after the raise sees it
   * - ``table_sweep``
     - Sweeper frees expired entries and counts ``unique_a`` and
       ``unique_b``, with a bucket of five entries seen on one LAN only
       that one visit empties
   * - ``table_takeback``
     - MAC error and bad tag after a forwarding head token, with a correct
       and a corrupted SeqNr, followed by the real frame
   * - ``table_runt``
     - End token before its head token, with and without a MAC error
   * - ``table_model_cases``
     - The directed cases that the Murphi models of the table give, at
       their slot cycles
   * - ``table_seq_rollover``
     - Counter write and roll-over at 16 bits, HSR and PRP
   * - ``table_host_read``
     - Host read two cycles behind an insert, reads of random buckets
   * - ``table_flush``
     - Flush with frames decided during it and a host read pending
   * - ``table_reset``
     - Reset in mid-traffic, then traffic again
   * - ``table_random``
     - Random token streams of A, B and I on fixed seeds, mode and
       configuration phases, flushes, host reads and counter writes
   * - ``table_stamp_wrap``
     - Bench ``hsr_table_wrap``, built with ``STAMP_UNIT`` = 8. Two wraps of
       the stamp, each with random traffic and host reads before and after
       it, and one bucket filled from 5 units before to 8 units after the
       wrap, in PRP at the first wrap and HSR at the second. The sixth insert
       evicts the oldest entry from before the wrap, copies of the entries
       just before and just after the wrap are duplicates, and a copy after
       an entry expired across the wrap is a first copy

The SymbiYosys job ``dv/formal/dmp_hsr_forwarding.sby`` (run by
``make formal``) proves by k-induction of depth 12, with 4 buckets, that every
decision sees the bucket that the earlier decisions left and that the RAM
holds every bucket except the one whose write-back is in flight. The same
forwarding property runs in simulation as ``a_forward_exact`` of the
checker.
