Transparent-clock engine formal proofs
======================================

Two SymbiYosys jobs prove properties of the corrector and of the capture
queue at their ports. Each job has a harness module in ``dv/formal`` that
instantiates one unit, drives its inputs freely within the rules that the
interface specification sets for the switch, the MAC and the host, and
checks the outputs with immediate assertions. Yosys reads the RTL with
``read_slang`` from ``rtl/tc/dmp_tc.f``, so the proofs always see the RTL of
the engine's own file list. Every property also runs in simulation as a
concurrent assertion of the checkers in ``dv/tc/checkers``, which are bound
in every transparent-clock testbench. The corrector harness also reads a few
of the corrector's internal registers by hierarchical name, for the context
property and for the helper invariants that let induction close.

Running the proofs
------------------

``make formal`` runs every job in ``dv/formal``, the transparent-clock jobs
with the others. You can run only these two with::

   FORMAL_JOBS=2 bash dv/formal/run.sh 'dmp_tc_*'

``FORMAL_JOBS`` limits how many tasks of a job run at once. Each task is
judged on its own, and a task that does not finish, or ends with any status
but ``PASS``, counts as a failure. The results are in
``build/formal/<job>_<task>/``.

Corrector
---------

The job ``dmp_tc_corrector.sby`` instantiates ``dmp_tc_corrector`` for port 3
in ``dmp_tc_corrector_properties.sv``. The harness follows one input beat,
chosen freely among all the beats of the trace, and counts the beats that
are ahead of it in the corrector. It walks the tags of every frame as the
Frame walk section does, so it knows where the correctionField of an
EtherType 0x88F7 frame lies. It latches ``ENABLE`` and ``FCS_PRESENT`` at
each first beat to know whether the frame has a correctionField window and
an FCS window.

The environment follows the specification. The corrector is reset in the
first cycle and never again. The switch holds ``in_tvalid`` and the beat
until ``in_tready``, uses the two legal ``in_tkeep`` values, sets the start
bit on the first beat of every frame only, and may leave gaps anywhere. The
configuration struct may change in any cycle. The MAC may stall on any beat
until it chooses to become ready, and from then on stays ready. Frames are
at most 24 beats (48 octets) long, which is enough for the correctionField
and the FCS of every tag layout, and at most 32 beats in the ``context``
task, which reaches the end of the common header of every tag layout.
``tod_ns``, ``step_units_epoch_q``, the port configuration and ``out_offset``
keep one free value for the whole trace, because no property here depends
on them.

.. list-table::
   :header-rows: 1
   :widths: 16 42 18 24

   * - Task
     - Property
     - Checker assertion
     - Environment
   * - ``count``
     - No beat leaves that did not come in, no null beat leaves after the
       abort beat, and the corrector never holds more than
       ``DELAY_LINE_BEATS`` beats
     - ``no_beat_invented``, ``null_only_after_reset``,
       ``ready_while_room``
     - Full
   * - ``context``
     - A frame whose correction or transmit record is used (its tlast leaves
       with ``corrector_line_correct_q`` or ``record_pending_q`` set) was
       computed from its own first-beat context. No other frame's first beat
       is accepted after the frame's own first beat and before cycle a + 7,
       the last cycle in which the correction stage reads the context, and
       that cycle has passed when the tlast leaves
     - ``context_kept_until_last_read``, ``context_reads_done_before_use``,
       ``first_taken_after_capture``
     - Full
   * - ``framing``
     - The followed beat leaves in its place, after exactly the beats that
       came in before it, with its ``tkeep`` and ``tlast``, so no beat is
       lost or duplicated
     - ``beat_framing_kept``
     - Full
   * - ``octets``
     - Every octet of the followed beat outside the correctionField and FCS
       windows leaves unchanged, and with ``ENABLE`` 0 every octet does
     - ``octets_outside_windows_kept``
     - Full
   * - ``bound``, ``bound_busy``
     - Once the MAC is ready and the beats that the hold rule waits for have
       come in (the beat two places on or the tlast when ``FCS_PRESENT`` is
       1, and for a correctionField octet the last correctionField beat
       and the beat that settles the frame's length), the followed beat is
       offered within ``DELAY_CYCLES`` + 1 cycles
     - ``offered_within_bound_when_ready``
     - Full, and busy

The ``bound_busy`` task adds two assumptions: the switch offers a beat in
every cycle and the MAC is ready in every cycle. It covers the traffic of
line rate to a greater depth than the full environment allows.

The context property holds for the frame in the correction stage, which is
the last frame whose first beat the MAC took. The stage reads the context
captured at the first beat in cycles a + 1 to a + 7 (``TX_OFFSET_DELAY`` + 4
cycles), so a first beat of another frame that is accepted before cycle
a + 7 overwrites a context still in use. A frame that is corrected has at
least 15 beats and a frame that is recorded at least 24, so no legal frame
can meet this. Runts and cut frames can overwrite the context of the stage,
but their corrections and records are never used. The directed test
``tc_corrector_runt_next`` sends cut frames of one octet up to 12 octets past
the correctionField, each right before and after frames that are corrected
and recorded, with a ready MAC, with a MAC that stalls every first beat for
12 cycles and with a MAC that is ready 60 percent of the time, and compares
every frame with the reference model.
Lengthening the checker's read window by one cycle still passes that test
and by two cycles fails it, so the test reaches the frame of 15 beats whose
next frame starts one cycle after the last read.

Induction
^^^^^^^^^

The tasks ``count``, ``context``, ``framing`` and ``octets`` are proved
without a bound, by k-induction of depth 4 with ``smtbmc``. Induction closes
because the harness asserts helper invariants that tie its own counters to
the corrector's state, each of them an assertion that is proved along with
the property:

* The harness's beat count equals the held count of the delay line, which
  equals the slots in use plus a beat in the output register. The slots in
  use equal the write index minus the read index, and every held beat has a
  nonzero ``tkeep``. The abort beat is in the output register until it is
  taken. The followed beat's slot, or the output register once it moves
  there, holds its ``tkeep`` and ``tlast``.
* The followed beat's slot also holds its data and its enable and FCS
  flags, and its correctionField flag only inside the window. The two beats
  behind it carry the tlast that settles its FCS window, and the frame's
  length is known exactly when its tlast is in. The corrector's walker
  agrees with the harness's frame walk (the beat index, the VLAN and HSR
  tags, the EtherType and the header position), and a frame is a candidate
  only if it is enabled and PTP.
* The first beats held equal the first beats accepted and not yet taken.
  Every held beat after a tlast is a first beat, and the beats of the input
  frame in the line equal its index. While the input frame is in the
  correction stage it has at most 15 beats less the stage's reads left, and
  a frame marked as corrected or recorded is in the stage with its context
  kept and the reads done.

The ``count`` and ``framing`` tasks use the first group, ``octets`` the first
two and ``context`` the first and the last.

Capture queue
-------------

The job ``dmp_tc_capture.sby`` instantiates ``dmp_tc_capture_queue`` at its
full depth of ``CAPTURE_DEPTH`` records in ``dmp_tc_capture_properties.sv``.
The queue has no depth parameter, so its 1,024 entries are kept. The harness
follows one record, offered by a source that is chosen freely, and models
the drain of the specification: the drain visits source (k - r) mod 16 in
cycle k, and a record enters in the first visit of its source at or after its
offer. Counting the records that entered before the followed one and the
pops since, it asserts the following:

* no record is ever dropped, because the queue cannot fill within the depth
  of the proof;
* the followed record is at the head, and is the one popped, when every
  record ahead of it has been popped;
* once it has been in the queue for four cycles and no pop was taken in the
  last two cycles, the head is valid and equal to it;
* no head is shown when no record has entered.

The sources offer a second record only after the first one has entered, as
well-formed traffic does, and the host pops at most every third cycle. Every
record but the followed one is zero, so that the followed record can only be
told from the others by its place. The simulation checker
``dmp_tc_capture_port_checker`` checks the same drain for every record,
including the drops of a full queue and of a busy source. Like the reference
model, it counts a record that is popped in the cycle in which another one
meets a full queue as still held, so the newcomer is dropped.

Results
-------

The run times below were measured with ``FORMAL_JOBS=2 bash dv/formal/run.sh
'dmp_tc_*'``, the runner of ``make formal``, on a shared eight-core machine,
two tasks at a time. Every task passed, and the whole run took 6 min 40 s.

.. list-table::
   :header-rows: 1
   :widths: 30 20 22 28

   * - Task
     - Engine
     - Depth
     - Run time
   * - ``dmp_tc_corrector/count``
     - ``smtbmc yices``
     - Unbounded (k-induction, depth 4)
     - 12 s
   * - ``dmp_tc_corrector/context``
     - ``smtbmc yices``
     - Unbounded (k-induction, depth 4)
     - 47 s
   * - ``dmp_tc_corrector/framing``
     - ``smtbmc yices``
     - Unbounded (k-induction, depth 4)
     - 14 s
   * - ``dmp_tc_corrector/octets``
     - ``smtbmc yices``
     - Unbounded (k-induction, depth 4)
     - 78 s
   * - ``dmp_tc_corrector/bound``
     - ``abc bmc3``
     - 21 cycles
     - 315 s
   * - ``dmp_tc_corrector/bound_busy``
     - ``abc bmc3``
     - 40 cycles
     - 69 s
   * - ``dmp_tc_capture``
     - ``smtbmc yices``
     - 12 cycles
     - 82 s

To check that no assumption makes a proof pass vacuously, one assertion of
each kind was altered on purpose and run once with ``abc bmc3``: the tlast
compared for inequality (``framing``, failed at step 8), an octet compared
for inequality with the busy environment (``octets``, failed at step 9), an
assertion that no used correction or record ever leaves (``context`` with the
busy environment, failed at step 22) and the read window lengthened to a + 9
(``context`` with the busy environment, failed at step 22). A line of seven
beats (``count``), the bound two cycles short (``bound_busy``) and the popped
head compared for inequality (``dmp_tc_capture``) failed in the same way when
they were checked on the earlier form of the jobs, in which ``count`` was
proved with ``abc pdr``.

Limits
------

``bound`` is the only corrector task with gaps and stalls that is bounded,
at 21 cycles. Its induction would need invariants over the ages of the slots
and the steps of the correction pipeline, which have not been written. Each
cycle of bounded search took two to three times as long as the one before,
and the search to depth 21 took 297 s of solver time. Because the bound runs
for ``DELAY_CYCLES`` + 1 cycles after the followed beat is free, the followed
beat is then one of the first 12 beats of a frame, so the bound of a
correctionField beat, which also waits for the correction, is proved only by
``bound_busy``, at 40 cycles with a busy stream and a ready MAC. The
``context`` task limits frames to 32 beats, and longer frames are covered by
the simulation checker only. The proofs do not cover a reset after
the first one, the discard of beats until a start bit, or the values written
into the correctionField and the FCS, which the corrector testbench compares
with the reference model.

The capture proof is bounded at 12 cycles. Within it, a record offered by
one of the first sources that the drain visits can reach the head, so the
proof says nothing about a full queue, about records that wait for a whole
drain round, or about a source that is offered a second record too early.
