HSR/PRP engine verification
===========================

The top-level testbench drives ``dmp_hsr_top`` through its ports only and
compares everything it sees with a transaction-level reference model. The model
is written from the HSR/PRP engine interface specification alone and shares no
code with the RTL. It takes the package ``dmp_hsr_pkg`` for types, widths,
register offsets and the bucket hash, and derives the rest (frame fields, slot
order, table rules, registers and counters) itself. Where the model and the
design disagree, the specification decides which one is fixed.

Testbench structure
-------------------

The bench is ``dv/benches/hsr_top.f`` with the top module ``tb_hsr_top``. It
runs in Verilator with ``--timing``, binds the checkers listed in
``dv/hsr/checkers/checkers.f`` and uses plain classes, with no UVM. The classes
sit in packages with a virtual interface handle, so another bench top can reuse
them (the corner-case bench ``hsr_corner`` does).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``dv/hsr/model/dmp_hsr_model_pkg.sv``
     - Package ``dmp_hsr_model_pkg``: the frame parser, the slot scheduler,
       the duplicate table with sweeper and host reads, the verdict rules,
       registers, counters and interrupt status, in the class
       ``dmp_hsr_model``
   * - ``dv/hsr/tb/dmp_hsr_tb_if.sv``
     - Interface with every port of ``dmp_hsr_top`` and the cycle counter
   * - ``dv/hsr/tb/dmp_hsr_tb_dut.svh``
     - Clock, interface and ``dmp_hsr_top`` instance, included by both bench
       tops. A bench that defines ``DMP_HSR_STAMP_UNIT`` gets an engine with
       that stamp unit, and the model follows it.
   * - ``dv/hsr/tb/dmp_hsr_tap_driver.svh``
     - One driver per tap: octet arrays as 16-bit beats at an exact cycle,
       gaps, random idle data, the MAC error bit, and frames that break the
       tap rule on request
   * - ``dv/hsr/tb/dmp_hsr_host.svh``
     - APB4 host with wait states, ``pslverr`` checks and table reads
   * - ``dv/hsr/tb/dmp_hsr_monitor.svh``
     - Feeds every sampled cycle to the model and checks verdicts, APB
       responses, ``ready``, ``irq`` and the outputs in reset
   * - ``dv/hsr/tb/dmp_hsr_env.svh``
     - The environment that ties the parts together, with the traffic,
       register and read-back calls that tests use
   * - ``dv/hsr/tests/dmp_hsr_top_tests_pkg.sv``
     - The test base class with frame and random traffic helpers, and one
       ``.svh`` per test

Frames are built with the frame class of the publisher models
(``dv/hsr/tb/publishers``), which also writes them to pcap for the tshark
check of the corner-case bench.

How the model works
-------------------

The monitor samples the ports once per cycle, after the drivers have set the
inputs, and passes the sample to the model. The model sees every tap beat with
its cycle, every completed APB transfer and the reset pin, so it needs no
information from the tests. It predicts the cycle in which ``ready`` rises
(1,026 cycles after the first cycle with ``rst_n`` high), places every head and
end descriptor in the first slot of its kind at least 4 cycles after its beat,
and decides the tokens in slot order. Each decision adds an expected verdict
for cycle t + 20 of its beat.

The monitor matches the verdicts of each port and kind to the expected ones in
order. A verdict within 10 cycles of its expected cycle is still taken as that
frame's, so a wrong latency is reported and measured rather than shown as a
missing and an extra verdict. Every field is compared, and a verdict without an
expected one is an error.

APB reads are predicted from the model state. Where the specification leaves
the exact cycle of an internal update open, the model does not predict the
value near it, and the read counts as open. The bits affected and the margins
are listed below. Bits that a register does not list are always predicted as
0, and a read of ``COUNT_CLEAR`` is predicted as 0 with no ``pslverr``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Value
     - Not predicted
   * - Counters
     - Within 30 cycles of a count, and until the next clear when a count came
       within 30 cycles before a ``COUNT_CLEAR`` write
   * - ``IRQ_STATUS`` and ``irq``
     - Within 30 cycles of an event, and after a clear that came within 30
       cycles of an event of the same bit
   * - ``STATUS.FLUSH_BUSY``
     - The first 2 and the last 4 cycles of the 1,024-cycle flush, and 8
       cycles after it
   * - ``STATUS.READ_BUSY``, ``TABLE_DATA``
     - From the maintenance slot of the read to 8 cycles later. The model
       places the read in the first maintenance slot at least 2 cycles after
       the ``TABLE_CMD`` write, or in the one after when the slot before
       carried a read.
   * - ``SEQ_COUNTER``
     - Before a written value has reached the counter, and within 8 cycles of
       an end token of I
   * - Tag and stamp of a free way
     - Always, only its flags are compared

Choices where the specification is silent
-----------------------------------------

The model makes the following choices. Each one is an open question for the
specification, and none of them has been seen to disagree with the RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Model
   * - Edit of an end verdict that forwards to the other ring port but does
       not deliver
     - Edit 0, because there is no copy to I to strip
   * - With ``FCS_PRESENT`` set, whether FCS octets count as arrived for the
       six DA octets and for the HSR EtherType at octet 13 + V
     - They count, because header fields are read from the octets on the tap

A token whose slot comes in the access cycle of an accepted ``FLUSH`` write or
later is handled as disabled, and a token whose slot comes earlier is decided
as usual. The model follows the interface specification here, which states
this rule in its Ordering section.

A good HSR end token whose head token decided counts ``CntMultiA`` when that
head token found ``seen_a`` already set, also when the entry expired or was
replaced between the two tokens and the end token inserts it again. The HSR
mode section of the interface specification counts a copy as multi when
``seen_a`` was set by an earlier frame from A, and the head token's outcome
holds exactly that, so the model and the RTL both take it from there.

Tests of the top-level bench
----------------------------

Every test uses a fixed seed, prints its progress and ends with ``TEST PASSED``
or ``TEST FAILED``. The monitor checks verdicts, APB responses and reset
behaviour in every test, so the table lists only what each test adds.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``hsr_top_smoke``
     - Reset, register reset values and one HSR frame pair
   * - ``hsr_top_registers``
     - An access in the first cycle after reset, table commands before
       ``ready``, every register offset with unlisted, misaligned, read-only
       and partial-strobe accesses, reserved bits written as 1 and read as 0,
       ``COUNT_CLEAR`` reading 0, the ``CTRL`` interlocks, the
       ``FORGET_TIME`` limit, ``SEQ_COUNTER`` locked while enabled and rolling
       over, ``TABLE_CMD`` rules, a flush refused while a read runs, a flush
       with its interlocks, ``IRQ_STATUS`` clearing and ``COUNT_CLEAR``
   * - ``hsr_top_hsr_basic``
     - With and without cut-through: both copies in either order and in the
       same cycle, single copies, a copy seen twice, VLAN tags, own frames
       from I coming back, link-local and untagged frames with both
       ``UNTAGGED_DELIVER`` values, tagged frames from I, MAC errors and bad
       tags with their take-back, and a MAC error on the copy whose head token
       inserted the entry after the other copy was delivered
   * - ``hsr_top_prp_basic``
     - With and without the FCS on the taps: first copy delivered, duplicates
       in either order, a copy seen twice on one LAN, wrong LanId, frames
       without a good trailer, VLAN tags, MAC errors, and trailers added to
       frames from I
   * - ``hsr_top_disabled``
     - Reason ``DISABLED`` in HSR and PRP, the table read back empty, the same
       frames then taken as first copies, and ``ENABLE`` cleared with frames
       on the taps
   * - ``hsr_top_counters_table``
     - Random traffic with faults in HSR with and without cut-through and in
       PRP, then every counter and the buckets in use against the model
   * - ``hsr_top_reset_mid_traffic``
     - Three resets at random points of traffic with a host read pending, an
       APB transfer held over the reset, an access in the first cycle after
       reset, frames starting in the cycle in which ``ready`` rises, register
       values, counters and buckets after reset, then traffic again
   * - ``hsr_top_line_rate``
     - 1,500 frames of 64 octets on each tap, one every 54 cycles, copies on
       A and B up to 11 cycles apart, and the latency figures
   * - ``hsr_top_stamps``
     - Age stamps of head and end tokens on both sides of a stamp unit
       boundary
   * - ``hsr_top_sweeper``
     - The bucket the sweeper visits in each maintenance slot, a host read
       taking a slot, expiry at exactly ``FORGET_TIME``, buckets with two
       expired entries seen on A only swept in one visit next to tokens of
       other buckets, a bucket of five entries seen on one LAN only (three on
       A, two on B) whose visit adds 3 and 2 to ``CntUniqueA`` and
       ``CntUniqueB``, host reads with
       a token of the same bucket just before and just after their slot, and a
       copy that comes after its entry expired and before the sweeper reached
       it
   * - ``hsr_top_tap_rule``
     - Frames on each port and on all three at once that end or complete their
       SeqNr 11 cycles after the last kept descriptor, frames that end on
       their SeqNr beat and lose both descriptors (two overruns), the end
       token that forwards a frame whose head descriptor was lost, the
       overrun counters and ``IRQ_STATUS.OVERRUN``
   * - ``hsr_top_random``
     - Long random traffic with every fault: lost, repeated and corrupted
       copies, MAC errors, bad sizes, frames cut inside the tag, runt frames,
       bursts that break the tap rule, own frames, a short ``FORGET_TIME`` so
       that the sweeper and expired ways count, full buckets with live
       evictions, host reads and counter reads under traffic, mode changes and
       a flush
   * - ``hsr_top_maintenance``
     - Maintenance slots under traffic with a ``FORGET_TIME`` of 1 unit: 48
       single copies on A and B in HSR and then in PRP with host reads of
       random buckets between them, two and four entries seen on A only in
       shared buckets, and two full sweeper rounds in each mode with host
       reads while they run, after which the table and counters must match the model and the
       model must have swept at least the 48 entries of each mode. Then
       entries in buckets 0 and 1,023, a flush that empties both, and the same
       keys taken again as first copies
   * - ``hsr_top_take_back``
     - Four rounds of a 1,500-octet frame on A that ends with a MAC error,
       whose entry five keys of the same bucket on B evict before its end
       token, so that the take-back finds no entry. The bucket and the
       counters are read back, and the model must have seen a take-back that
       finds no entry
   * - ``hsr_top_read_wrap``
     - Bench ``hsr_top_wrap`` (stamp unit 16 cycles). Host reads requested
       for every maintenance slot for more than one wrap of the stamp
       (1,048,576 cycles), while single copies on A expire with a
       ``FORGET_TIME`` of 64 units. The B copies of 48 keys come one wrap and
       8 units after their A copies and must be first copies
       (``CntDuplicateB`` 0, ``CntRxB`` 48). Sampled ``TABLE_DATA`` words,
       every verdict and the counters are compared with the model, and the
       test checks that the reads and the sweeper each got every second slot
   * - ``hsr_top_reset_edges``
     - A reset during the initialization pass, ``TABLE_CMD`` reads and
       flushes in the cycle before and the cycle in which ``ready`` rises,
       ``STATUS`` read with its access one cycle before and one and two cycles
       after that cycle (the read in it is printed only), frames whose first
       beat comes one cycle before or with ``ready`` on every tap, a reset during a flush (no
       ``FLUSH_BUSY`` or ``FLUSH_DONE`` after it, ``ENABLE`` accepted, entries
       inserted after it kept), a ``SEQ_COUNTER`` write cut by reset before
       its maintenance slot, ``TABLE_DATA`` and ``IRQ_STATUS`` reading 0 after
       reset, ``COUNT_CLEAR`` writes with bit 0 clear or a partial strobe,
       ``IRQ_STATUS`` bits cleared one at a time, ``ENABLE`` set together with
       a new mode, and a one-cycle reset in traffic with a write in the first
       cycle after it
   * - ``hsr_top_beat_gaps``
     - 150 copy pairs in each of five modes (HSR with and without
       cut-through, HSR and PRP with and without the FCS) with idle cycles
       between beats, always before the SeqNr beat and the last beat, with
       runts, VLAN tags, MAC errors, missing copies and frames from I
   * - ``hsr_top_enable_toggle``
     - Random traffic with faults in HSR and PRP while ``ENABLE`` is cleared
       and set again every 20 to 400 cycles, with ``CUT_THROUGH`` changed and
       ``SEQ_COUNTER`` written while disabled, so that head and end tokens of
       one frame see different ``ENABLE`` values
   * - ``hsr_top_reset_random``
     - Ten resets of 1 to 6 cycles at random points of traffic in HSR and
       PRP, during a flush, with a host read pending or just after
       ``COUNT_CLEAR``, some followed by a second reset inside the
       initialization pass, each with a random access in the first cycle out
       of reset, then register, counter and bucket read-back
   * - ``hsr_top_forget_max``
     - Bench ``hsr_top_wrap``. ``FORGET_TIME`` at 32,767 units: B copies
       decided at an age of 32,763 units are duplicates and those at 32,770
       units (past 0x8000) are first copies, and a sweep after the last expiry
       frees every old entry, with ``CntUniqueA`` 5 and ``CntDuplicateB`` 3
   * - ``hsr_top_way_choice``
     - Bench ``hsr_top_wrap``. Five own entries of I in one bucket evicted
       oldest first by new keys (live eviction unless both copies came back,
       ``CntUniqueA`` for the one seen on A only), then expired ways reused
       lowest first, a late copy taking back its own expired way, a free way
       left by a take-back chosen before expired ways, and the counts of the
       next sweeper visit
   * - ``hsr_top_random_limits``
     - Six phases of random traffic in HSR with and without cut-through and
       in PRP, with and without the FCS, in which nearly half the frames on
       every port are 4,086 to 4,104 octets long and others reach 6,000, with
       good and wrong LSDU sizes. Bursts of short frames on A, B and I break
       the tap rule, and the test checks that descriptors were lost at every
       phase of the period and that the model counted exactly the overruns
       that the bursts planned
   * - ``hsr_top_random_forget``
     - Random traffic in HSR and PRP over 36 keys of 12 buckets, with copies
       up to 20,000 cycles apart, repeated copies, own frames coming back and
       buckets filled on A, while ``FORGET_TIME`` is written between 0 and
       32,767, sometimes in runs of writes 10 to 38 cycles apart. Host reads
       of the pool buckets run alongside, and the test requires inserts into
       expired ways, evictions, sweeps and take-backs

Tests of the corner-case bench
------------------------------

The corner-case bench (``dv/benches/hsr_corner.f``, top module
``tb_hsr_corner``) reuses the environment. On top of the model's checks, its
tests record every verdict and compare the ones that the case is about with
expectations worked by hand from the specification, and print how many of
them held.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``hsr_corner_adjacent_slots``
     - Both copies at every phase of the period and up to 3 cycles apart, in
       HSR with and without cut-through and in PRP, so that their tokens take
       adjacent slots, and a looping third copy. Without cut-through the
       second copy is forwarded with reason ``DUPLICATE``.
   * - ``hsr_corner_mac_error``
     - A MAC error on a forwarded frame with a correct SeqNr, with a SeqNr
       corrupted into the next one and in each of its 16 bits, then the real
       frame of that key, a head token that hit, the other copy in flight,
       a bad size in place of the MAC error, and no forwarding without
       cut-through
   * - ``hsr_corner_writeback_distance``
     - Pairs of tokens of one bucket at every slot distance behind a
       write-back, with the same key, two keys and an own entry
   * - ``hsr_corner_bucket_full``
     - Five live keys and a sixth that evicts, the oldest stamp evicted rather
       than the lowest way, complete entries evicted without a count, and PRP
       entries of one LAN counting ``CntUniqueA`` and ``CNT_LIVE_EVICT``
   * - ``hsr_corner_expiry``
     - A second copy within the forget time, after expiry and sweep, after
       expiry but before the sweep, one unit apart across the boundary, and
       with a forget time of 0
   * - ``hsr_corner_rollover``
     - The sequence counter rolling over in HSR and PRP, with the ring copies
       of the own frames removed
   * - ``hsr_corner_truncated``
     - Frames cut inside the HSR tag, with and without VLAN, inside the
       EtherType, and PRP frames cut inside the trailer and the FCS
   * - ``hsr_corner_runt``
     - Runts of 18 to 40 octets at every phase, the end token first or the
       head token first, with and without a MAC error, and runt pairs
       forwarded once each way and delivered once
   * - ``hsr_corner_flush_enable``
     - A flush against ``ENABLE`` with traffic running, writes during the
       flush, the table empty after it, and a frame whose SeqNr beat came
       while disabled and whose ``tap_tlast`` came after ``ENABLE`` was set,
       whose end token forwards it
   * - ``hsr_corner_mode_change``
     - Locked fields refused while enabled, and mode changes with traffic
       running
   * - ``hsr_corner_prp_load``
     - PRP at line rate with LAN B silent, where ``CntUniqueA`` counts every
       entry that leaves, and with both LANs healthy, where
       ``CNT_LIVE_EVICT`` stays unchanged
   * - ``hsr_corner_model_cases``
     - The cases of the Murphi models: an entry evicted or swept between the
       head and end tokens, a take-back that keeps the flags of the other
       copy, a take-back that finds its key in another way, a frame from I
       that finds its key, a runt head token after its end token, and PRP
       multi and duplicate counts
   * - ``hsr_corner_header_rules``
     - A DA cut before its sixth octet, short frames from I whose LSDU size
       wraps modulo 4,096, HSR-tagged link-local frames on A, B and I,
       4,200-octet frames against the saturated length, and runts with the
       FCS on the tap whose SeqNr octets are their FCS, at every phase
   * - ``hsr_corner_pcap_tshark``
     - Node frames and the frames that the switch makes from the verdicts,
       written to pcap and decoded by tshark, against the model's fields
   * - ``hsr_corner_publishers``
     - Ring and LAN node models with every fault, two seeds
   * - ``hsr_corner_duplicate_target``
     - All three taps at line rate over more than 200,000 frames with copies
       up to 100 us apart, the share of duplicates passed and of own frames
       removed
   * - ``hsr_corner_sweep_adjacent``
     - A sweeper visit of a bucket whose five entries seen on A only have
       expired, with a token of the same bucket 4 or 2 cycles before the
       visit (B end, I end) or 2, 4 or 6 cycles after it (A head, B head,
       A end): ``CntUniqueA`` rises by exactly 5, the token's key is in way 0
       and the other ways are free, and the own frame of I comes back as
       ``OWN``
   * - ``hsr_corner_config_edge``
     - ``CTRL`` writes one cycle before, in and one cycle after the SeqNr
       beat or the ``tap_tlast`` beat: ``ENABLE`` set and cleared,
       ``CUT_THROUGH`` cleared and ``MODE`` changed while disabled, and
       ``ENABLE`` set in PRP
   * - ``hsr_corner_irq_clear``
     - ``IRQ_STATUS`` clearing writes at every cycle across an ``OVERRUN``,
       ``READ_DONE``, ``LIVE_EVICT`` and ``FLUSH_DONE`` event. Every event is
       either still set after the write or was seen on ``irq`` before it, and
       no write keeps the bit that is later than one that cleared it
   * - ``hsr_corner_seq_write``
     - ``SEQ_COUNTER`` writes 6 and 1 cycles before a maintenance slot, with
       and without a host read in that slot, two writes before one slot, and
       writes 1 cycle after a slot. The frame from I decided 10 cycles after
       the slot takes the written value, or the old one when the write came
       after the slot, and a later frame from I the value that follows
   * - ``hsr_corner_tag_compare``
     - For each of the 54 tag bits, in HSR and in PRP, a key on A and then on
       B a key of the same bucket whose tag differs in that bit only, which
       must be a first copy, and the B copy of the first key, which must be a
       duplicate
   * - ``hsr_corner_flush_edge``
     - A ``FLUSH`` written 6 cycles before to 6 cycles after the slot of an
       enabled end token on A, whose frame ended one cycle before ``ENABLE``
       was cleared, in buckets 0, 1, 2 and 1,023 with and without
       cut-through: the bucket reads empty after the flush whether the token
       was decided before it or met it, and some of the tokens meet it
   * - ``hsr_corner_da_class``
     - Each of the 48 DA bits flipped in ``01-80-C2-00-00-00`` on A, B and I
       in HSR and PRP, supervision DAs, two 802.1Q tags and an S-tag in front
       of the HSR tag, PRP trailers at 19 to 24 octets with and without VLAN
       and FCS, LanIds other than ``A`` and ``B`` counted as wrong, and
       HSR-tagged and errored frames from I in PRP
   * - ``hsr_corner_reset_bounce``
     - Four resets with registers changed, entries in the table and frames on
       every tap, in which ``rst_n`` rises for 1, 2, 1 and 3 cycles and falls
       again before its release, with a counter read held over the reset. The
       held read completes in the first cycle out of reset (within the bounce
       when it lasts 3 cycles) and reads 0, ``ready`` rises 1,026 cycles after
       the release, and no verdict comes before it. The monitor must have
       checked the outputs as in reset in exactly the cycles with ``rst_n``
       low, the bounce cycles still inside the synchronizer and the two
       synchronizer cycles after the release. Every register, ``TABLE_DATA``
       word and counter reads its reset value, with ``irq`` low, before
       traffic is taken again
   * - ``hsr_corner_five_pending``
     - Runts of 18, 20 and 24 octets on A and B at every phase of the period,
       up to one cycle apart and with a frame from I ending beside them, and
       back-to-back 64-octet frames on A and B with a frame from I ending 0 to
       14 cycles before the A end slot, some with MAC errors. Head
       descriptors of A and B and end descriptors of A, B and I must all wait
       for their slots at once for the 18-octet runts that come together and
       for the frames from I that end 4 to 11 cycles before that slot. The
       table is read back at the end
   * - ``hsr_corner_long_frames``
     - Frames of 4,094 to 4,100 and 4,200 octets on A and B, with and
       without VLAN tag and FCS, in HSR and PRP. Both copies of one key carry
       the LSDU size that N, saturated at 4,095, gives and those of the next
       key a wrong one, and a frame from I beside each pair must get the LSDU
       size N + 6 - 14 - V modulo 4,096. A 4,096-octet frame with FCS on A
       must be accepted
   * - ``hsr_corner_lost_descriptors``
     - Six patterns of frames of 1 to 40 octets on A and on B at every phase
       of the period, in which head, end or both descriptors are lost to the
       tap rule. Lost verdicts must be missing, a lost head lets the end
       token forward, a runt whose end token goes first gets
       ``FRAME_ENDED``, and the overrun counters must match the plan
   * - ``hsr_corner_forget_raise``
     - One key twice on A at ``FORGET_TIME`` 0 and then its copy on B after
       a raise to 1,000, and five keys of one bucket in HSR and PRP while
       the forget time is lowered and raised. Each key must be held in one
       way with the flags worked by hand, and ``CntUniqueA`` must count the
       three replaced entries
   * - ``hsr_corner_options_timing``
     - An untagged frame on A and on B in HSR with an
       ``OPTIONS.UNTAGGED_DELIVER`` write whose access cycle is 1 cycle
       before to 2 cycles after the end slot, in both directions. The verdict
       must take the new value for a write up to 1 cycle after the slot and
       the old one for a write 2 cycles after it
   * - ``hsr_corner_interlink_seq``
     - Frames from I that take no new SeqNr, in HSR and PRP: link-local,
       with a MAC error and while disabled. ``verdict_end_seq`` must carry
       the SeqNr of a complete HSR tag in HSR mode and of a good trailer in
       PRP mode, and 0 for the other mode's field

Tests of the unit benches
-------------------------

The parser and the duplicate table have unit benches of their own
(``hsr_parser``, ``hsr_table`` and ``hsr_table_wrap``), each with a reference
of its unit. You find their tests in the Verification sections of the Parser
and Duplicate table microarchitecture documents, among them
``hsr_parser_long`` and ``table_forget_raise``.

Cover points
------------

The cover points that watch the RTL are covergroups in the checkers of
``dv/hsr/checkers/``. The top-level and corner-case benches bind every
checker into ``dmp_hsr_top``, and the parser and table benches bind the
checker of their unit, so the unit tests count toward the same bins. A
covergroup is sampled on every rising clock edge out of reset, except
``hsr_reset_cg``, which looks at the state of the cycle before ``rst_n``
fell.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Bins
   * - ``hsr_parser_cg``
     - Per port: a head descriptor lost to the tap rule (A, B), an end
       descriptor lost (A, B, I), both lost on one beat (A, B), the end
       descriptor of a frame whose head descriptor was lost (A, B), a head
       and an end descriptor from one beat (A, B), a first beat in the cycle
       in which ``ready`` rises and a first beat before it (A, B, I)
   * - ``hsr_scheduler_cg``
     - Tokens of each frame kind crossed with a slot wait of 0, 1 to 10 and
       11 cycles, a head descriptor overtaken by the end token of its frame
       (A, B), a host read taken in its maintenance slot and one that leaves
       the slot to the sweeper because the slot before carried a read, a
       head or end descriptor captured in the cycle in which the one before
       leaves, and all five frame descriptors pending at once
   * - ``hsr_lookup_cg``
     - The lookup outcome (hit, insert into a free way, into an expired way,
       by eviction) crossed with the token kind and with the mode, eviction
       of a complete entry, of a live entry and of a live entry seen on one
       LAN, reuse of an expired way with and without a unique count,
       ``DUPLICATE`` results of each ring port by mode and cut-through, the
       multi, duplicate, wrong-LAN and own events of each ring port, each
       take-back outcome (entry freed, flags cleared, key found in another
       way than the head token's, no entry), good end tokens that miss
       their head token's entry or decide the forward themselves (without
       cut-through, after a disabled head token, without a head token), an
       end verdict that forwards without delivering, two tokens of one key
       in adjacent slots (A head and B head, B head and A end, A end and B
       end), and the forwarded write-back seen by each token kind
   * - ``hsr_maintenance_cg``
     - Sweeps that free no, one, several or all five entries and that count
       one, several or five entries seen on one LAN only, host reads of a
       bucket not written in the period, written earlier in the period,
       written by the token just before and read during a flush, a token of
       the bucket just after its host read, a token decided during a flush,
       a write-back dropped by the flush, a matching entry exactly at
       ``FORGET_TIME`` and one unit younger, a copy after its entry expired,
       a lookup with ``FORGET_TIME`` 0, the wrap of the age stamp, the expiry
       limit above and below the stamp, a hit on an entry stamped before the
       wrap, the SeqNr counter wrapping and a written SeqNr loaded
   * - ``hsr_verdict_port_cg``
     - Every reason that each verdict port can give, a head verdict that
       forwards on A, on B and on both in one cycle, the end route on A and
       B (none, deliver, forward, both), an end verdict of I to the ring with
       and without edit, a head and an end verdict in one cycle, and two and
       three end verdicts in one cycle
   * - ``hsr_counter_cg``
     - A count lost to ``COUNT_CLEAR``, a unique count of one and of several
       entries, a live eviction counted, an overrun counted on each port
   * - ``hsr_apb_cg``
     - Reads and writes with and without ``pslverr``, each of the 17 reasons
       for ``pslverr`` (unlisted and misaligned offset, read-only register,
       partial strobe, ``CTRL`` locked field and ``ENABLE`` during a flush,
       ``FORGET_TIME`` range, ``SEQ_COUNTER`` while enabled, ``TABLE_CMD``
       with neither or both commands, ``READ`` before ``ready``, during a read
       and during a flush, ``FLUSH`` before ``ready``, while enabled, during a
       flush and during a read), an access in the first cycle out of reset, a
       flush started, read data returned, a ``SEQ_COUNTER`` write passed on
       and a counter clear
   * - ``hsr_irq_cg``
     - Each ``IRQ_STATUS`` source set, an event in the cycle of a write that
       clears its bit, and ``irq`` low and high
   * - ``hsr_reset_cg``
     - ``rst_n`` falling in the reset synchronizer, during initialization and
       while ready, while ready with and without frames in flight, during a
       flush, with a host read pending and in an APB transfer, and tap beats
       ignored in reset

You check the bins of this block from the coverage data of the six HSR/PRP
benches, which run the tests of the five HSR/PRP lists. Run each bench with
``--coverage`` into one build folder, then merge the data and check this block
alone::

   for bench in hsr_top hsr_corner hsr_top_wrap hsr_table hsr_table_wrap hsr_parser; do
     DMP_BUILD=build/hsr python3 dv/run_tests.py --coverage --bench $bench
   done
   verilator_coverage --write build/hsr/coverage/merged.dat build/hsr/coverage/tests/*.dat
   verilator_coverage --write-info build/hsr/coverage/merged.info build/hsr/coverage/merged.dat
   python3 dv/coverage_check.py --info build/hsr/coverage/merged.info \
     --data build/hsr/coverage/merged.dat --exclusions dv/coverage_exclusions.txt \
     --block "HSR/PRP engine"

The figures below come from these commands, run one bench at a time on 71
tests of the five lists, all of which passed. The checkers hold 247 bins, and
245 of them were hit. The lists now hold 76 test runs, and the tests added
since that run, ``hsr_corner_reset_bounce`` and ``hsr_corner_five_pending``
among them, are not part of these figures. The table gives the bins that each
bench hits alone. The table and parser benches bind only the checker of their
unit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bench
     - Bins hit
   * - ``hsr_top``
     - 229 of 247
   * - ``hsr_corner``
     - 193 of 247
   * - ``hsr_top_wrap``
     - 100 of 247
   * - ``hsr_table``
     - 96 of the 102 bins of ``hsr_lookup_cg`` and ``hsr_maintenance_cg``
   * - ``hsr_table_wrap``
     - 87 of 102
   * - ``hsr_parser``
     - 17 of the 17 bins of ``hsr_parser_cg``

In that run two bins were hit by no test. ``hsr_corner_reset_bounce`` and
``hsr_corner_five_pending`` were added to reach them, and the known issues name
the two bins with the hits that each of these tests gave in a run of its own.
The bins that only the table benches reach are listed there as well. A host
read during a flush can be reached in the table bench only, because
``TABLE_CMD`` refuses a read while a flush runs and a flush while a read runs.

The model counts cover points of its own, and the environment prints them at
the end of every test, with the errors of the test summed by what failed. The
class ``dmp_hsr_coverage`` samples them at the end of every top-level and
corner-case test into the covergroups ``hsr_verdict_cg``, ``hsr_slot_cg``,
``hsr_table_cg``, ``hsr_take_back_cg``, ``hsr_end_token_cg``,
``hsr_overrun_cg`` and ``hsr_host_cg``. They show which cases the traffic
reached as the model decided them, and all 62 of their bins were hit in the
run above. A test fails when a model cover point that it requires was not hit.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Cover point
     - Required by
   * - Both copies of a key in adjacent slots (heads, ends)
     - ``hsr_top_line_rate``, ``hsr_top_random``
   * - End token taken before its head token (runt frame)
     - ``hsr_top_random``
   * - Take-back that leaves the entry free, and one that clears flags only
     - ``hsr_top_random``
   * - End verdict that forwards without delivering
     - ``hsr_top_random``
   * - Insert by eviction, live eviction, sweep frees an entry, flush
     - ``hsr_top_random``
   * - Overrun of a head and of an end descriptor
     - ``hsr_top_tap_rule``, ``hsr_top_random``
   * - Both descriptors of one beat lost, end token forwards after a lost head
     - ``hsr_top_tap_rule``
   * - End token forwards after a disabled head token
     - ``hsr_top_enable_toggle``, ``hsr_corner_flush_enable``
   * - Host read of a bucket that a token changed in the same period, sweep
       that counts several entries seen on one LAN only, or a full bucket of
       them, host read that waits for a sweep
     - ``hsr_top_sweeper``
   * - Sweep that counts a full bucket of entries seen on one LAN only,
       insert into an expired way
     - ``hsr_corner_sweep_adjacent``
   * - Take-back that finds no entry
     - ``hsr_top_take_back``
   * - Take-back that finds its key in another way, good end token that
       misses the entry of its head token
     - ``hsr_corner_model_cases``
   * - Take-back that leaves the entry free
     - ``hsr_corner_header_rules``

A head token of one port cannot be taken before the end token of the frame
ahead of it on that port. Under the tap rule the head slot always falls at
least 8 cycles after that end slot, so there is no cover point for it.

Running
-------

You run the bench with the regression runner, in a build folder of your
choice::

   DMP_BUILD=build/hsr python3 dv/run_tests.py --bench hsr_top --jobs 2

The three tests at a stamp unit of 16 cycles (``hsr_top_read_wrap``,
``hsr_top_forget_max`` and ``hsr_top_way_choice``) run on their own build of
the bench (``--bench hsr_top_wrap``), which defines ``DMP_HSR_STAMP_UNIT=16``.

Add ``+MODEL_TRACE`` to a test's command line to print every decision of the
model, ``+TRACE`` to print every verdict checked, ``+TRACE_READS`` to print
every APB read with its prediction, and ``+ALL_BUCKETS`` to make every table
check read all 1,024 buckets.

Results
-------

The figures below come from a run of both benches with the command above
(add ``--bench hsr_corner``), against the RTL in the tree at the time.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Figure
     - Target
     - Measured
   * - Head verdict latency L_H
     - 24 or less, no variation
     - 20, variation 0 (``hsr_top_line_rate``)
   * - End verdict latency L_E
     - 24 or less, no variation
     - 20, variation 0 (``hsr_top_line_rate``)
   * - Duplicates passed
     - Below 1 in 10,000
     - 0 of 50,178 copies (``hsr_corner_duplicate_target``)
   * - Own frames removed
     - All
     - 33,734 of 33,734 (``hsr_corner_duplicate_target``)

The two lists then held 29 test runs (12 top-level and 17 corner-case runs),
and 28 of them passed. ``hsr_top_registers`` failed because the register
checker asserted that a ``FLUSH`` command is accepted while a host read runs,
which the specification refuses and the RTL refused. The register checker now
refuses that command as well, and ``hsr_top_registers`` passed in the coverage
run above. The two lists now hold 44 runs (18 top-level and 26
corner-case runs), and the tests added since are not part of these figures.
