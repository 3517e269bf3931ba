Transparent-clock engine formal proofs
======================================

Two SymbiYosys jobs prove properties of the corrector and of the capture
queue at their ports. Each job has a harness module in ``dv/formal`` that
instantiates one unit, drives its inputs freely within the rules that the
interface specification sets for the switch, the MAC and the host, and
checks the outputs with immediate assertions. Yosys reads the RTL with
``read_slang`` from ``rtl/tc/dmp_tc.f``, so the proofs always see the RTL of
the engine's own file list. Every property also runs in simulation as a
concurrent assertion of the port checkers in ``dv/tc/checkers``, which are
bound in every transparent-clock testbench.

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
and the FCS of every tag layout. ``tod_ns``, ``step_units_epoch_q``, the
port configuration and ``out_offset`` keep one free value for the whole
trace, because no property here depends on them.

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
   * - ``framing``, ``framing_busy``
     - The followed beat leaves in its place, after exactly the beats that
       came in before it, with its ``tkeep`` and ``tlast``, so no beat is
       lost or duplicated
     - ``beat_framing_kept``
     - Full, and busy
   * - ``octets``, ``octets_busy``
     - Every octet of the followed beat outside the correctionField and FCS
       windows leaves unchanged, and with ``ENABLE`` 0 every octet does
     - ``octets_outside_windows_kept``
     - Full, and busy
   * - ``bound``, ``bound_busy``
     - Once the MAC is ready and the beats that the hold rule waits for have
       come in (the beat two places on or the tlast when ``FCS_PRESENT`` is
       1, and for a correctionField octet the last correctionField beat
       and the beat that settles the frame's length), the followed beat is
       offered within ``DELAY_CYCLES`` + 1 cycles
     - ``offered_within_bound_when_ready``
     - Full, and busy

The busy tasks add two assumptions: the switch offers a beat in every cycle
and the MAC is ready in every cycle. They cover the traffic of line rate to
a greater depth than the full environment allows.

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
including the drops of a full queue and of a busy source.

Results
-------

The run times below were measured with ``FORMAL_JOBS=2 bash dv/formal/run.sh
'dmp_tc_*'``, the runner of ``make formal``, on a shared eight-core machine,
two tasks at a time. Every task passed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 22 28

   * - Task
     - Engine
     - Depth
     - Run time
   * - ``dmp_tc_corrector/count``
     - ``abc pdr``
     - Unbounded
     - 87 s
   * - ``dmp_tc_corrector/framing``
     - ``abc bmc3``
     - 17 cycles
     - 30 s
   * - ``dmp_tc_corrector/framing_busy``
     - ``abc bmc3``
     - 40 cycles
     - 39 s
   * - ``dmp_tc_corrector/octets``
     - ``abc bmc3``
     - 14 cycles
     - 45 s
   * - ``dmp_tc_corrector/octets_busy``
     - ``abc bmc3``
     - 34 cycles
     - 108 s
   * - ``dmp_tc_corrector/bound``
     - ``abc bmc3``
     - 18 cycles
     - 101 s
   * - ``dmp_tc_corrector/bound_busy``
     - ``abc bmc3``
     - 40 cycles
     - 94 s
   * - ``dmp_tc_capture``
     - ``smtbmc yices``
     - 12 cycles
     - 58 s

The corrector proofs work on frames of at most 24 beats and the capture
proof on the full queue of 1,024 records. To check that no assumption makes
a proof pass vacuously, one assertion of each kind was altered on purpose
and run once: a line of seven beats (``count``), the tlast compared for
inequality (``framing``), an octet compared for inequality (``octets_busy``),
the bound two cycles short (``bound_busy``) and the popped head compared for
inequality (``dmp_tc_capture``). Each then failed.

Limits
------

The full-environment tasks of the corrector are bounded at a depth of 14 to
18 cycles, because the number of ways in which gaps and stalls can fall grows
too fast for a deeper search within the time budget. At these depths the
followed beat can be any of the first ten or so beats of a frame, so the
correctionField and FCS windows are reached only by the busy tasks, at depths
of 34 and 40 cycles. ``count`` is the only unbounded proof. The proofs do
not cover a reset after the first one, the discard of beats until a start
bit, or the values written into the correctionField and the FCS, which the
corrector testbench compares with the reference model.

The capture proof is bounded at 12 cycles. Within it, a record offered by
one of the first sources that the drain visits can reach the head, so the
proof says nothing about a full queue, about records that wait for a whole
drain round, or about a source that is offered a second record too early.
