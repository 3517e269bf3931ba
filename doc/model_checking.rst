Durant-MAP model checking
=========================

The stNum and sqNum rules, supervision and the read-modify-write pipeline
that applies them are checked in two Murphi models before the RTL of
``dmp_state_rmw`` and ``dmp_supervision`` is written. The message model
follows frames from one publisher through a faulty network to one
subscription. The pipeline model follows the state stage cycle by cycle and
compares every token with a sequential reference. Both models are in
``dv/murphi`` and are checked with rumur.

Running the models
------------------

You need the Debian package ``rumur`` (``apt-get install rumur``) and a C
compiler. Then run::

   make model

Each model is turned into C, compiled with ``cc -O2 -mcx16`` and run on two
threads, one model at a time. A run passes only when it completes, reports no
error and hits every cover point. A run that takes longer than five minutes
fails. The target then runs twelve variants, each with one rule of the design
broken, and each must stop on its own counterexample. This shows that the
checks can see the faults they are meant to find. Generated files and logs go
to ``build/murphi``. ``make model`` is not part of CI.

.. list-table:: Measured results
   :header-rows: 1
   :widths: 28 18 18 18

   * - Run
     - States
     - Rules fired
     - Time
   * - ``dmp_protocol``
     - 2,884,648
     - 28,257,392
     - 106 s
   * - ``dmp_pipeline``
     - 2,325,930
     - 8,936,895
     - 169 s
   * - ``make model``, all runs
     -
     -
     - 10 min 42 s

The times were measured on a shared machine under heavy load.

Message model
-------------

``dmp_protocol.m`` holds one publisher, one channel and one subscription.

The publisher sends retransmissions, starts new events and restarts its
counters. The channel holds up to two frames and can lose, duplicate and
reorder them. A frame is delivered at most one time unit after it was sent,
or it is lost. On delivery a frame can fail the simulation or confRev check,
in which case nothing changes. A frame that passes is classified with the
class table and the distance rule of the interface specification, and it is
given a timestamp T of now or one unit earlier, which stands for the up to
8 cycles by which slot order can differ from tlast order. The sweeper raises
ALARM once the deadline is two units past, and it must act within one further
unit. The subscription starts with sup_enable set or clear.

.. list-table:: Message model sizes
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Value
     - Full design
   * - stNum and sqNum width
     - 3 bits
     - 32 bits
   * - Channel capacity
     - 2 frames
     - Unbounded
   * - Network delay bound
     - 1 unit
     - Far below TAL
   * - TAL
     - 2 units
     - 1 ms or more
   * - Grace
     - 2 units
     - 2 units (512 ns)
   * - Late margin
     - 1 unit
     - 1 unit (256 ns)
   * - Sends between a frame and the state it meets
     - At most 3
     - Below 2^31

Ghost fields record how many sends and events lie between each frame and the
publisher, and whether the subscription state comes from the publisher's
current counter run. Time is kept relative to now, so the state space is
finite without a bound on time. The model checks these properties:

* In an unbroken stream, a newer frame of the same event is a
  retransmission, the next event is a new event, a later event is a missed
  event, a copy of the last accepted frame is a duplicate and an older frame
  is stale. So every new event is accepted exactly once and the state only
  moves forward, except through INITIAL.
* A frame that matches no row of the class table is an error.
* INITIAL never reloads a frame older than the state it replaces.
* With sup_enable set, the alarm flag is set exactly when an ALARM has no
  CLEAR yet, ALARM and CLEAR alternate, and no ALARM is raised before the
  latest deadline set by any refresh since the subscription was armed.
* From every state, the subscription can return to a valid state with its
  flag clear.

Cover points show that stNum and sqNum wrap, that missed events are found
across the wrap, that late refreshes and lapses happen, and that a publisher
that restarted its counters is accepted again with supervision disabled.

Pipeline model
--------------

``dmp_pipeline.m`` follows the state stage from S4 to S10 and the
supervision unit cycle by cycle. It contains two ports and the host slot, with
the slot counter shortened to period 4 (slots 0 and 1 for the ports, slot 2
for the host and slot 3 idle), and two subscriptions visited by a sweeper of
period 4, whose indexes 2 and 3 hold no subscription. Both counters run with
period 4, so each subscription meets the slots in one fixed alignment, and the
two subscriptions are visited in different slot phases.

The model starts at S4, so the token register of the slot scheduler lies
outside it. That register delays every stage of a token by one cycle against
the sweeper, which only changes the alignment of slots and sweeper visits.
In the design the two periods (9 and 1,024) drift against each other, so
every alignment occurs, and the model checks one of them in either case.

.. list-table:: Pipeline model contents
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Model
   * - Tokens
     - Frames of either subscription, host config writes with and without the
       clear option, and state resets
   * - Config array
     - 1P, written by a host config write at S4 and read by frames at S4
   * - State array
     - 2P, read address sampled at the end of S4, written from the S7
       register. A read and a write of one word in one cycle return garbage
   * - Deadline array
     - 2P, written from the S8 register and read by the sweeper, with the
       same garbage rule
   * - Alarm flags
     - Flops, cleared from the S8 register and set two cycles after the
       sweeper compare. The flag of a token is formed at S5 from the flops
       and the three sweeper decisions in flight, and the decision at S6
       ignores it after a write of the entry in S7, S8 or S9
   * - Sweeper
     - Reads subscription n in cycle v, forwards the deadline writes in S8
       and S9 in v + 1, compares in v + 2 and confirms or cancels in v + 4
   * - Forwarding
     - Newest write-back of the same subscription from the S7, S8 and S9
       registers
   * - Records
     - Sweeper ALARM, frame ALARM and frame CLEAR of each cycle, in that order

Garbage is an undefined value in the model, so any use of it is an error. A
read that a later write has made stale is flagged the same way when it is
used. A sweeper decision built on a garbage or stale word is kept as such, and
it is an error when it is confirmed or when a token's flag depends on it. Time
moves in epochs of at least four cycles. A deadline is the epoch of its
frame's timestamp, a frame is late one epoch past it and the sweeper raises
ALARM two epochs past it.

The reference holds one state word, flag and config per subscription. A token
decides at S6 for its S5 cycle, so in each cycle the reference first applies
the token at S6 and then the sweeper decision of the cycle. The model checks
that every token sees at S6 exactly the state, flag and config that the
reference holds, that the records of every cycle equal the reference records
of the cycle two before in number and order, and that the arrays and flags
equal the reference whenever no write is in flight. Deadlock checking is on.
Cover points show forwarding from S7, forwarding from S9 over a garbage read,
a stale read at S6, a garbage sweeper read, a sweeper forward from S8, a
cancelled sweeper decision, a frame that meets a sweeper ALARM of its S5 cycle
or one that the flops do not hold yet, and a flag ignored after a write.

Forwarding and cancel windows
-----------------------------

A token X is at S4 in cycle c, its state read samples the array at the end of
c, and it decides at S6 in cycle c + 2. A token k slots ahead of X is at S7
in cycle c + 3 - k and writes at the end of that cycle.

.. list-table:: Where X finds each older write
   :header-rows: 1
   :widths: 12 18 40 30

   * - k
     - Write at end of
     - Relation to the read of X
     - Source at the S6 of X
   * - 1
     - c + 2
     - After the read
     - S7 register
   * - 2
     - c + 1
     - After the read
     - S8 register
   * - 3
     - c
     - Same edge, the read returns garbage
     - S9 register
   * - 4 or more
     - c - 1 or earlier
     - Before the read
     - Array

The window S7, S8, S9 is exact. Forwarding from S7 and S8 only, or from S7
only, fails in the model. No forward from S10 is needed, and the 2P wrapper
needs no collision logic of its own on this path, because S9 covers the
garbage read.

The sweeper reads subscription i in cycle v and compares in cycle c = v + 2.
A token at S5 in cycle s writes the deadline array at the end of its S8 cycle,
s + 3. The read sees that write when s is c - 6 or earlier. A token at S5 in
c - 5 writes in the read cycle and makes the read garbage, and a token at S5
in c - 4 writes one cycle after the read. Both sit in S9 and S8 in cycle
v + 1, so the sweeper takes the newer of their words instead of the read.
Forwarding from S8 only, or not at all, fails in the model. Tokens at S5 in
c - 3, c - 2 and c - 1 cancel the decision, and in cycle c + 2 they sit in
S8, S9 and S10. A cancel window of c - 1 alone, or of c - 2 and c - 1, fails
in the model. The token at S5 in cycle c itself is ordered after the sweeper.

The flag of a token at S5 in cycle s is read from the flops in s. They hold
the sweeper decisions up to s - 3, so the three decisions of s - 2, s - 1 and
s are added from the sweeper. The decision of s - 2 is confirmed by then. The
decision of s - 1 can still be cancelled by the tokens at S5 in s - 4 and
s - 3, which are known, and by the one in s - 2, which is not. The state stage
ignores the flag whenever a token at S5 in s - 3 to s - 1 wrote the entry, so
the unknown cancels never matter. Leaving out the sweeper decision of s, the
known cancels of s - 1 or the ignored flag each fails in the model.

Rules for the RTL
-----------------

The models pass with these rules, and each is needed.

* S6 forwards the newest write-back of its subscription from the S7, S8 and
  S9 registers, in that priority. A write-back register is valid only when
  its token writes the arrays.
* Refreshing frames, state resets and config writes with the clear option
  write both arrays and cancel the sweeper. Duplicate, stale and failed
  frames and config writes without the clear option write nothing.
* The sweeper takes the deadline write of the token in S8, else of the token
  in S9, in place of its read, and it takes the flag as clear when the token
  in S8 wrote the subscription.
* The sweeper cancels its decision when the S8, S9 or S10 register holds a
  write to the subscription it decided on, two cycles after the compare.
* The flag of a token is the flag flop, or a sweeper decision in flight for
  the same subscription: the one confirmed in the token's S5 cycle, the one of
  the cycle before unless the tokens in S8 or S9 wrote the subscription, and
  the one of the S5 cycle itself.
* The decision at S6 ignores the flag when the S7, S8 or S9 register holds a
  write of its entry.
* A counter value is the same as the stored one when the distance is 0, not
  when the two are equal. The distance of 0 after 0xFFFFFFFF is 0, so a
  classifier that tests equality finds no row for it.
* A frame is late only when T is at least one unit past the stored deadline.

A sweeper set and a token clear never meet on one flag in one cycle, because
that needs the token at S5 in the cycle before the compare, which cancels the
set. The rule of the earlier design that the token's update wins such a
meeting has therefore no variant.

Decisions
---------

The interface specification leaves these points open or implicit, and the
models take the reading below.

* "Same stNum" and "same sqNum" in the class table mean distance 0. The
  received value 0 after a stored 0xFFFFFFFF is therefore the same value.
* A refresh rearms with its own deadline even when an earlier refresh, taken
  later in slot order, stored a later one. The stored deadline can then fall
  one unit below the latest. The late margin and the grace absorb this, and
  no ALARM comes before the latest deadline.
* A config write with the clear option changes the config at S4 and clears
  the state at S5. Frames ahead of it see the old config and state, and
  frames behind it see the new.
* The network must not deliver a frame later than TAL plus the grace after it
  was sent. Otherwise a frame older than the state can arrive after a lapse
  and is accepted as INITIAL, as the specification requires, so the state
  moves back.

What the models leave out
-------------------------

The message model has one publisher and one subscription, 3-bit counters and
the sizes in its table. Host commands, the pipeline and the latency from
tlast to S5 are left out, and T is the delivery time or one unit before it.
The publisher restarts only when no frame is in flight, and it never sends
more than three frames past the oldest frame still to be compared, which in
32 bits stands for fewer than 2^31 frames. A failed simulation, confRev or
ndsCom check is a delivery outcome that changes nothing, so the three checks
are one case. The grace covers the slot reorder in this model. That it also
covers the latency from tlast to the deadline write follows from the timing
in the specification and is not model-checked.

The pipeline model starts tokens at S3 with their subscription, so the match
table, S0 to S2 and the event queue are left out. The slot and sweep periods
are both 4, so the slot phase in which a subscription is swept is fixed. With
a slot period of 3 against the sweep period of 4, the run passed 4.8 million
states without completing in five minutes. Frames carry stNum 1, sqNum 0 or 1
and confRev 0. MISSED cannot occur, and it writes exactly like NEW_EVENT.
sup_enable is held set so that every record is visible. Host state reads and
config reads are left out because they read what a frame reads. The time of a refresh cannot lapse within the window, because epochs
change only at phase 0.

Cases for directed tests
------------------------

Every counterexample found while the models were written, and every variant,
gives a case that a directed top-level test must cover.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Case
   * - ``forward_s7_s8``
     - Two frames of one subscription with S0 three cycles apart. The second
       frame's state read meets the first frame's write in the same cycle and
       must take the S9 forward
   * - ``forward_s7``
     - Two frames of one subscription with S0 two cycles apart, the first a
       refresh. The second must see it (S8 forward)
   * - Forwarding
     - Two frames of one subscription with S0 1, 2, 3 and 4 cycles apart,
       on two ports, each distance both as new event after new event and as
       retransmission after new event
   * - ``cancel_two``
     - A refresh, a state reset or a config write with the clear option at S5
       three cycles before the sweeper's compare of the same lapsed
       subscription. No ALARM may follow
   * - ``cancel_one``
     - The same with the token at S5 two cycles before the compare
   * - Cancel window
     - The same with the token at S5 one cycle before the compare and in the
       compare cycle itself. In the compare cycle the ALARM comes first
   * - ``sweep_forward_none``
     - A refresh or a state reset at S5 four cycles before the compare of
       the same lapsed subscription. The sweeper must decide on the new word
       (S8 forward), so no sweeper ALARM follows
   * - ``sweep_forward_s8``
     - The same at S5 five cycles before the compare, whose deadline write
       corrupts the sweeper read (S9 forward)
   * - ``sweep_alarm_unseen``
     - A refresh at S5 in the cycle of a sweeper ALARM for its subscription.
       Records are sweeper ALARM then frame CLEAR, the class is INITIAL and the
       flag ends clear. Also one, two and three cycles after the ALARM, before
       the flag flops hold it
   * - ``early_cancel_unseen``
     - A refresh at S5 three cycles before the compare of a lapsed
       subscription, and a second frame at S5 one cycle after the compare. The
       second frame is a retransmission and no ALARM follows
   * - ``flag_unmasked``
     - The same with the first refresh one and two cycles before the compare,
       where the state stage ignores the flag of the second frame
   * - ``late_margin_zero``
     - Two ports, one subscription. A frame with a later T is processed
       first. The next frame of the stream has T one unit earlier, is
       processed second and lowers the stored deadline. A third frame with T
       equal to the stored deadline must not be late
   * - ``same_by_equality``
     - Stored sqNum 0xFFFFFFFF, a frame with the same stNum and sqNum 0,
       which is DUPLICATE. Also stored stNum 0xFFFFFFFF and a frame with
       stNum 0
   * - Counter wrap
     - stNum 0xFFFFFFFF then 1 is NEW_EVENT, 0xFFFFFFFE then 1 is MISSED, and
       sqNum 0xFFFFFFFF then 1 is RETRANSMISSION
   * - ``slow_channel``
     - After a lapse, a frame with an older stNum than the state arrives and
       is accepted as INITIAL
   * - Restart
     - A publisher restarts its counters with sup_enable clear. Its frames are
       STALE until the deadline lapses, then INITIAL, and no record is written
   * - Failed checks
     - An armed subscription receives only frames that fail the simulation
       or confRev check. They do not refresh, and the lapse is reported
