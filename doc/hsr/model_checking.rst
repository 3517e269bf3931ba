HSR/PRP model checking
======================

The duplicate discard of the HSR/PRP engine and the table pipeline that
carries it are checked in two Murphi models before the RTL of
``dmp_hsr_dup_table`` is written. The message model follows the copies of
one frame through the ports A and B, with the own frame of the interlink
coming back around the ring. The pipeline model follows the duplicate table
cycle by cycle, with its slots, its single forwarding path, the sweeper and
eviction. Both models are in ``dv/murphi`` and are checked with rumur.

Running the models
------------------

You need the Debian package ``rumur`` and a C compiler. ``make model`` runs
the HSR/PRP models after the Durant-MAP models, in the same way. Each model
is turned into C, compiled with ``cc -O2 -mcx16`` and run on two threads,
and a run passes only when it completes with no error and hits every cover
point. A run that takes longer than five minutes fails. Then each broken
variant must stop on its own counterexample, which shows that the check can
see the fault. ``make model-hsr`` runs the HSR/PRP part alone. Generated
files and logs go to ``build/murphi_hsr``. ``make model`` is not part of CI.

.. list-table:: Measured results (``make model-hsr``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - States
     - Rules fired
     - Time
   * - ``dmp_hsr_protocol``
     - 3,681,938
     - 28,339,032
     - 187 s
   * - ``dmp_hsr_pipeline``
     - 7,708,145
     - 9,681,048
     - 201 s
   * - ``dmp_hsr_pipeline_store_forward``
     - 4,048,045
     - 5,464,022
     - 126 s
   * - Ten variants
     -
     -
     - 111 s
   * - ``make model-hsr``, all runs
     -
     -
     - 11 min

The times were taken on a machine shared with other jobs. Close to half of each
pass run is the final check of the liveness property.

Message model
-------------

``dmp_hsr_protocol.m`` holds the table of one engine as one entry per key,
with the flags ``seen_a``, ``seen_b``, ``sent_a``, ``sent_b``,
``delivered`` and ``own``. An entry with no flag set is free. A remote
source sends a frame as one copy toward A and one toward B. A frame from I
inserts its own entry, and its two ring copies come back on B and A. The
network can lose any copy and can add one more copy of a frame on either
port, which stands for a looping frame or a repeated PRP copy. A port takes
its waiting copies in any order, one frame at a time, and any frame can end
with a MAC error. A port can also receive an errored frame whose descriptor
carries any key, which stands for a bit error in the SA or the SeqNr of
another frame.

In HSR with cut-through a frame is a head token and an end token, and the
other port and I act between the two. A runt has both descriptors pending
at once, and either token can go first. Without cut-through, and in PRP, a
frame is an end token only. Any entry can leave the table at any time, which
stands for expiry (an expired entry never matches) and eviction. A source
uses a SeqNr again only after its entry has left the table. The three modes
are three start states of one run.

.. list-table:: Message model sizes
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Model
     - Design
   * - Remote keys
     - 1
     - Up to 5,120 entries
   * - Own keys
     - 1
     - Next value of the SeqNr counter
   * - Copies waiting per port and key
     - At most 1
     - Unbounded
   * - Extra copies per frame
     - 1
     - Unbounded
   * - Ports
     - A and B, symmetric
     - A and B

Ghost fields hold, for every key, whether a good copy was delivered and
whether one was forwarded toward A and toward B since its entry was made.
Leaving the table ends that history, and a take-back does not. The model
checks these properties:

* The first good copy from a ring port is forwarded to the other ring port,
  and no good copy is forwarded twice in one direction.
* The first good copy is delivered, and no later copy is delivered.
* An own copy is neither forwarded nor delivered while its entry lives.
* In PRP, a copy counts as multi exactly when a good copy of the same frame
  already came on its LAN.
* From every state, every port can take its waiting copies and go idle.
  Deadlock checking is on as well.

Errored frames are not checked against the first two properties, because
cut-through forwards them before tlast. Cover points show a head token that
forwards a frame ending with an error, an own copy coming back while its
entry lives, an end token before its head token and a PRP copy on a LAN
already seen.

Pipeline model
--------------

``dmp_hsr_pipeline.m`` holds the table as two buckets of two ways in a
single-port RAM, and the scheduler with its six slots at their cycles of the
12-cycle period. The period is not shortened. Each token reads its bucket in
its even cycle s0, the read data is registered at s1, the decision is made
at s2 and the bucket is written back at s3, which is odd. The decision
stage takes the bucket from the write-back register when the token one slot
ahead wrote the same bucket. That is the only forwarding in the model.

.. list-table:: Slots of the pipeline model
   :header-rows: 1
   :widths: 12 18 70

   * - Cycle
     - Token
     - Decision at s2
   * - 0
     - A-head
     - Forward decision of a frame from A
   * - 2
     - B-head
     - Forward decision of a frame from B
   * - 4
     - A-end
     - Delivery, take-back after an error, or the forward decision of a
       frame whose head token has not issued
   * - 6
     - B-end
     - The same for B
   * - 8
     - I-end
     - Inserts or marks the own entry
   * - 10
     - Maintenance
     - Sweep of the bucket at the sweep index, or a host table read of
       either bucket when the last maintenance slot was a sweep

Every token writes its bucket back except a host read. A token X reads in
cycle c. The token one slot ahead writes in cycle c + 1, after the read, and
its result is still in the write-back register when X decides in c + 2. The
token two slots ahead wrote in c - 1, before the read. So the one register
covers every write that the read misses, and no older write-back needs a
forward.

Ages are not counted. Once per period any entry can pass the forget time,
but never ahead of an older entry in its bucket. An expired entry never
matches a lookup. An insert takes the expired way of its own key, else a
free way, else an expired way, else the older way, and a sweep clears every
expired entry of its bucket.

The model keeps no copy of the read data. A read whose bucket is written in
the next cycle is marked stale, and a decision that uses it is an error. Every decision, host reads included,
is also compared with a reference that holds each bucket as the last
decision left it, and the RAM must equal the reference in every even cycle.
The ghost checks of the message model are made at every decision, and every
port must be able to go idle.

.. list-table:: Pipeline model sizes
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Model
     - Design
   * - Buckets
     - 2
     - 1,024
   * - Ways
     - 2
     - 5
   * - Keys
     - 3, all in bucket 0 (two remote, one own)
     - 2^64
   * - Frames per run, with cut-through
     - 4
     - Unbounded
   * - Frames per run, without cut-through
     - 6
     - Unbounded
   * - Period
     - 12 cycles
     - 12 cycles

Bucket 1 holds no key, so it sees only sweeps and host reads. A decision on
bucket 1 that took the write-back of bucket 0 would differ from the
reference, so the index compare is still checked. Frames from I, errored
frames and runts all count toward the frame limit. The limit is there
because the table never empties. In an earlier form of the model a run
without the limit did not complete in five minutes, and a run with five
frames took 198 s, too close to the limit for ``make model``.

Descriptors appear in the odd cycle just before their slot. A descriptor
that appears earlier in the period waits for the same slot, so it gives no
new order. A runt appears after the head slot of its port and before its end
slot, so its end token issues first and its head token one period later.
Errored frames and runts come on A only, and B carries good frames.

Decisions
---------

The plan leaves these points open, and the models take the reading below.
The rules in the next section show which of them the models need.

* An end token looks its key up again and does not rely on the entry of its
  head token. When that entry has left the table since the head token, a
  good end token inserts the key again with ``seen`` of its port and
  ``delivered``, and delivers the frame. The message model first stopped on
  this case with an error for an unexpected state (a head token from A, the
  entry leaves the table, then the end token), and the variant
  ``hsr_protocol_end_miss_unexpected`` keeps that error.
* A take-back clears only the flags that its head token changed from clear
  to set, in the way that holds the frame's key at the end token. The entry
  is free when no flag remains. The end token never frees an entry because
  its head token inserted it, and it uses no way number kept from the head
  token. So the head outcome that travels to the end token is two bits,
  ``seen`` set and ``sent`` set.
* An I-frame end token that finds its key present sets ``sent_a``,
  ``sent_b``, ``delivered`` and ``own`` on that entry and clears nothing.
  An errored ring frame whose SeqNr was corrupted into the next own SeqNr
  can have made it.
* An expired entry never matches, whether or not the sweeper has reached
  it. A copy that comes after the forget time is a first copy, and the
  duplicate window does not depend on the sweep position. A key that is
  inserted again takes the way of its own expired entry, so a bucket never
  holds two entries of one key, and a change of ``FORGET_TIME`` cannot make
  a second one match. The pipeline model inserts the same way, and its
  expiry is one-way, so it does not model a raise of ``FORGET_TIME``. (The
  pipeline model also passed with expired entries matching until the sweep,
  but then the window depends on the sweep position.)
* A head token that issues after the end token of its own frame changes no
  flag and forwards nothing, and the end token makes the forward decision
  as without cut-through.
* A head token that forwards sets ``seen`` of its port, and a good end token
  sets ``seen`` of its port and ``delivered``. The models set no ``seen``
  from a head token that does not forward, while the specification sets it
  on every head token and on the end token of an own entry. ``seen`` feeds
  only the counters and the live-eviction rule, never a forward or a
  delivery, so the checks of the models hold for both.
* In PRP, a copy whose LAN flag is already set counts as multi, whether or
  not the copy of the other LAN has come. A copy whose LAN flag is clear,
  when the entry exists, counts as duplicate.
* Every table token writes its bucket back, even when it changes nothing,
  and therefore every token kind must take the write-back register. A host
  read takes it too, so that it returns what the table holds.

Rules for the RTL
-----------------

The models pass with these rules. With a rule broken, the variant in the
second column stops on the error in the third.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rule
     - Variant
     - Error
   * - The decision stage takes the bucket from the write-back register of
       the token one slot ahead when the bucket index is equal, for every
       token kind
     - ``hsr_pipeline_forwarding_off``
     - decision stage uses a bucket read older than a write
   * - An end token with a MAC error or bad tag takes back the flags that
       its head token set
     - ``hsr_protocol_take_back_off``, ``hsr_pipeline_take_back_off``
     - first copy not forwarded
   * - The take-back clears only those flags, so it frees an entry only
       when no other flag remains
     - ``hsr_protocol_free_if_inserted``, ``hsr_pipeline_free_by_way``
     - own frame forwarded, frame forwarded twice in one direction
   * - A ring copy is delivered only while ``delivered`` is clear
     - ``hsr_protocol_delivered_ignored``, ``hsr_pipeline_delivered_ignored``
     - frame delivered twice
   * - A head token that issues after its end token changes nothing
     - ``hsr_protocol_late_head_acts``, ``hsr_pipeline_late_head_acts``
     - first copy not forwarded
   * - A good end token whose key is missing inserts it and delivers
     - ``hsr_protocol_end_miss_unexpected``
     - end token misses the entry of its head token

What the models leave out
-------------------------

The message model has one remote key and one own key, so two keys meet only
through an errored frame whose descriptor carries the other key. Buckets,
ways, timing and the pipeline are left out, and leaving the table is one
event. Frames from I in PRP, frames without a valid trailer, a wrong LanId,
untagged and link-local frames, and I frames that already carry a tag do not
touch the table and are left out. The counters other than multi are not
checked.

The pipeline model runs HSR only, with four frames per run with cut-through
and six without. Errored frames and runts come on A only. With them on B as
well, the run passed with 8,202,582 states in 120 s while expired entries
still matched. Once they did not, it had passed 16 million states when it
was stopped after four minutes. So the errored cases of B are left to their
mirror images on A. The disabled engine, the flush, the initialization pass and
mode changes are left out. The counters ``CntUniqueA/B`` and
``CNT_LIVE_EVICT`` are not counted, and the sweep index and host reads do not
bound the age of an entry, because ages are not counted. The descriptor,
the parser and the verdict holding registers are left out, since a token
enters the model at its slot.

Cases for directed tests
------------------------

Every counterexample and every variant gives a case that a directed test
must cover. Cycles are those of the token slots, counted from an A-head slot
(cycle 0). A case given without cycles can run at the top level. A case with
cycles needs the unit bench of ``dmp_hsr_dup_table``, or a top-level test
that places tlast and the SeqNr beat so that the tokens take those slots.
K is one {SA, SeqNr}, and every frame below carries K unless it says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Source
     - Stimulus
     - Expected outcome
   * - ``hsr_pipeline_forwarding_off``
     - A good frame from B whose head token issues in cycle 2. A runt from A
       with a MAC error whose end token issues in cycle 4, before its head
       token. The B end token in cycle 6. Then a second copy on B
     - The B frame is forwarded to A and delivered. The A runt is discarded
       and sets nothing. The second B copy is not forwarded and is discarded
       as duplicate. A host read of the bucket shows K with ``seen_b``,
       ``sent_a`` and ``delivered``
   * - Forwarding
     - Two tokens of one bucket in each pair of adjacent slots: A-head then
       B-head, B-head then A-end, A-end then B-end, B-end then I-end, I-end
       then a sweep or a host read, and a sweep then the A-head of the next
       period. Each with the same key and with two keys that both insert
     - Each decision sees the one before it. Two inserts take two ways, and
       a host read in the next maintenance slot returns both entries
   * - ``hsr_pipeline_take_back_off``
     - A frame from A with a MAC error. Its head token (cycle 12) forwards
       it to B and its end token (cycle 16) sees the error. Then a good
       frame from A (head token in cycle 24)
     - The good frame is forwarded to B and delivered
   * - ``hsr_protocol_take_back_off``
     - A frame from A with a MAC error and a SeqNr corrupted into K, whose
       head token forwards it to B. Then the good frame on A, and also with
       the good copy arriving on B while the errored frame is still on A
     - The good frame from A is forwarded to B and delivered once. The B
       copy is forwarded to A
   * - ``hsr_pipeline_free_by_way``
     - A frame from A with a MAC error whose head token (cycle 12) inserts K
       and forwards it. A good frame from B (head token in cycle 14). The A
       end token in cycle 16, the B end token in cycle 18. A second copy on
       B (head token in cycle 26)
     - The first B copy is forwarded to A and delivered. The second is not
       forwarded and is discarded as duplicate. After the A frame ends, the
       entry holds ``seen_b``, ``sent_a`` and ``delivered``
   * - ``hsr_protocol_free_if_inserted``
     - A frame from B with a MAC error whose descriptor carries the own SA
       and the next own SeqNr. Its head token inserts and forwards. Then a
       frame from I that takes that SeqNr. Then the errored B frame ends,
       and the ring copy of the own frame comes back on A
     - The own copy is not forwarded and not delivered, and counts as own
   * - I frame meets its key
     - As in ``hsr_protocol_free_if_inserted``, without the own copy
     - The I frame is sent to A and B with the SeqNr. After the errored
       frame ends, the entry holds ``sent_b``, ``delivered`` and ``own``.
       The take-back clears ``sent_a`` although the I frame set it too, and
       ``own`` still keeps the ring copies from being forwarded
   * - Take-back after eviction
     - A frame from A with a MAC error whose head token inserts K. Before
       its end token, five inserts of other keys into the bucket of K evict
       K, and then the good copy from B inserts it again
     - The take-back finds K in its new way and clears nothing that B set.
       No other entry of the bucket changes
   * - ``hsr_pipeline_delivered_ignored``
     - A good frame from B whose head token issues in cycle 2. A good runt
       from A whose end token issues in cycle 4, before its head token. The
       B end token in cycle 6
     - The A runt is forwarded to B and delivered by its end token, and its
       head token in cycle 12 does nothing. The B frame is forwarded to A
       and discarded as duplicate
   * - ``hsr_protocol_delivered_ignored``
     - Good runts on A and on B whose end tokens both issue before their
       head tokens
     - The first end token delivers and forwards. The second forwards to
       its own direction and discards the frame as duplicate. Neither head
       token does anything
   * - ``hsr_pipeline_late_head_acts``, ``hsr_protocol_late_head_acts``
     - A runt from A with a MAC error whose end token issues in cycle 4 and
       head token in cycle 12. Then a good runt on A (end token in cycle 16,
       head token in cycle 24)
     - The errored runt sets no flag. The good runt is forwarded to B and
       delivered by its end token, and its head token forwards nothing
   * - ``hsr_protocol_end_miss_unexpected``
     - A good frame from A whose head token inserts K, with the entry
       cleared before the end token: by a sweep with ``FORGET_TIME`` of 1
       and the age counter passing a 4,096-cycle boundary during the frame,
       or by five inserts of other keys into the bucket
     - The frame is forwarded to B once and delivered. K is in the table
       again with ``seen_a`` and ``delivered``
   * - PRP multi
     - In PRP, two good copies on A, then one on B
     - The first A copy is delivered. The second counts ``CntMultiA`` and
       is discarded. The B copy counts ``CntDuplicateB`` and is discarded
   * - PRP errors
     - In PRP, a copy on A with a MAC error, then the good copy on B
     - The errored copy sets no flag. The B copy is delivered
