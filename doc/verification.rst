Durant-MAP verification
=======================

The top-level testbench drives the block through its ports only and compares
everything it sees with a transaction-level reference model. The model is
written from the interface specification alone and shares no code with the
RTL, so it re-derives the hash functions, the sequence distance, the deadline
rounding, the slot order and every register rule. Where the model and the
design disagree, the specification decides which one is fixed.

Testbench structure
-------------------

The bench is ``dv/benches/top.f`` with the top module ``tb_top``. It runs in
Verilator with ``--timing`` and uses plain classes, with no UVM.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/model/dmp_ref_model.sv``
     - Package ``dmp_ref_model_pkg``: constants, the frame parser, hashes,
       sequence and deadline arithmetic, and the class ``dmp_ref_model``
   * - ``dv/tb/dmp_tb_if.sv``
     - Interface with every port of ``dmp_top`` and the cycle counter
   * - ``dv/tb/dmp_goose_frame.svh``
     - GOOSE frame builder with VLAN tag, padding, FCS octets and faults
   * - ``dv/tb/dmp_tap_driver.svh``
     - One driver per tap, sending octet arrays as 16-bit beats
   * - ``dv/tb/dmp_ptp_model.svh``
     - Time-of-day source with a programmable rate and time steps
   * - ``dv/tb/dmp_host.svh``
     - APB4 host, table commands and cuckoo placement
   * - ``dv/tb/dmp_scoreboard.svh``
     - Comparison of verdicts, reads, records and ``irq`` with the model
   * - ``dv/tb/dmp_env.svh``
     - Queue reader and the environment that ties the parts together
   * - ``dv/tb/dmp_tb_dut.svh``
     - Clock, interface and DUT instance, included by this bench and the
       corner bench
   * - ``dv/tb/tb_top.sv``
     - Test selection by ``+TEST``
   * - ``dv/tests/dmp_top_tests_pkg.sv``
     - Test base class, helpers and the test factory
   * - ``dv/tests/top_*.svh``
     - One test class per file

Every input changes at the falling edge of ``clk``. A monitor samples all
inputs and outputs one picosecond later and hands them to the scoreboard as
one observation. The interface counter ``cycle`` labels that observation,
so the inputs driven while ``cycle`` holds n and the outputs seen then belong
to the same cycle n, which is the cycle number used by the specification.

Reference model
---------------

The model is stepped once per cycle with the observation of that cycle. It
never looks inside the design. From the observations it rebuilds the state
that the specification defines:

* The cycle ``rst_n`` rises, the two synchronizer cycles, and ``c_ready``,
  the first cycle with ``ready`` high. The slot counter and the sweeper are
  derived from ``c_ready``.
* Every tap octet, the frame boundaries, acceptance and the tap rule. Each
  accepted frame is parsed in wire order, and its token is placed at
  S0 = the first cycle at or after t0 + 4 with the port's slot.
* Every APB access phase. Register writes apply at the end of the access
  cycle. A write to ``CMD`` places a token at the first host slot at or after
  the second cycle after the write.
* The value of ``tod_ns`` in every cycle, kept in a cycle-indexed history.

In each cycle the model first applies the sweeper decision of that cycle,
then the token at S5 (S0 + 5), then the APB access and the taps. A frame token
looks up the table with the priority rule, checks simulation flag, confRev
and ndsCom, classifies, and on a refresh applies the three cases of the
specification's Refresh at S5 section. A command token executes atomically.
The sweeper honors the cancel rule by remembering the last cycle in which a
token wrote each subscription's supervision state.

A record raised in cycle r is kept or dropped in cycle r + 4, ahead of the
pop of that cycle, and is counted in ``QUEUE_LEVEL`` from cycle r + 6, so
the level, the head, the drop count and ``QUEUE_OVERFLOW`` are predicted in
every cycle.

The model predicts these results:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Result
     - Prediction
   * - Verdict
     - Cycle t0 + 23, action, reason, hit, ``sub_id`` and T for every
       accepted frame, and no verdict otherwise
   * - Records
     - Type, source, subscription and timestamp of every ALARM and CLEAR, in
       queue order, with drops on a full queue
   * - State
     - Config, counters, state-valid, armed, alarm flag and deadline of every
       subscription, read back by STATE_READ and CONFIG_READ
   * - Registers
     - The value of every register read, with a mask of the bits whose value
       is fixed by the specification in that cycle

Some register values depend on timing that the specification bounds but does
not fix. The model then marks the bits unknown and the read is not compared:
``BUSY`` and the ``RESULT_*`` registers between a command's S5 and 24 cycles
after its write, the age source within 7 cycles of a raise, counters within
27 cycles of the tlast of an accepted or overrun frame, and sticky interrupt
bits within the window of the event that sets them. A ``BUSY`` read of 0
tells the model that the command has completed, so the results are compared
from then on.

The model runs a self-test at the start of every test: both hash examples of
the specification, the sequence distance across the wrap, the deadline
rounding and its wrap at 2^46 units, and a minimal frame with a few faults.

Checks
------

The scoreboard fails a test on any of these:

* A verdict that is missing, extra, not exactly 23 cycles after its tlast,
  or with a field different from the model's. Verdict outputs that are not
  zero while ``verdict_valid`` is low.
* A register read whose known bits differ from the model's, a wrong
  ``pslverr``, ``prdata`` not zero outside a read access, or ``pready``
  different from ``psel`` and ``penable`` once the core is out of reset.
* Any output other than zero while ``rst_n`` is low and for two cycles
  after it rises.
* An ``irq`` different from the model's once the expected level has been
  stable for three cycles.
* A queue record different from the model's head record, a queue timestamp
  below the previous one, an ALARM before T + TAL (before T + TAL + 512 ns
  for a sweeper ALARM) unless the time was stepped, or a record the model
  raised that never reached the head.
* A test that exceeds its cycle budget (``+MAX_CYCLES``, 2,000,000 by
  default), which the watchdog ends.

Each test ends by reading the state of every subscription it used with
STATE_READ, draining the queue, and printing a summary with the checked and
predicted reason counts. It prints ``TEST PASSED`` only with no error from the
scoreboard, the host or the model.

Running the tests
-----------------

The top-level tests are listed in ``dv/tests/regression_top.txt``. Run them
with ``make test``, or only this bench with::

    python3 dv/run_tests.py --bench top

To run one test by hand, build the bench and pass the test name::

    verilator --binary --timing --assert -Wno-fatal --x-assign unique \
      --x-initial unique -Mdir build/bench_top -f dv/benches/top.f
    build/bench_top/Vtb_top +TEST=top_random +verilator+seed+3 \
      +verilator+rand+reset+2

``+TOD_START=n`` sets the first ``tod_ns`` value and ``+MAX_CYCLES=n`` the
watchdog limit. ``+TRACE`` prints every checked verdict with its S5 cycle and
every checked record with the cycle it was raised, which is the quickest way
to see how a failing frame was classified.

Writing a test
--------------

A test is a class derived from ``dmp_top_test`` with a task ``body``. Add its
file to ``dmp_top_tests_pkg.sv``, add it to ``create_test`` and list it in a
regression file. The environment ``env`` offers this interface:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Call
     - Effect
   * - ``env.reset(n)``, ``env.wait_ready()``
     - Hold ``rst_n`` low for n cycles, then wait for ``ready``
   * - ``env.wait_cycles(n)``, ``env.wait_until(c)``
     - Advance to a later falling edge
   * - ``goose(key, st, sq, confrev, tal)``
     - Octets of a valid GOOSE frame. ``goose_frame`` returns the builder
       so you can change fields or call ``add_fault`` first
   * - ``env.send(port, octets, start)``
     - Queue a frame whose first beat comes no earlier than cycle ``start``.
       The returned job records the first and tlast cycles
   * - ``env.send_tlast_at(port, octets, t0)``
     - Queue a gap-free frame whose tlast lands in cycle t0
   * - Job fields ``gap_percent``, ``gaps_before``, ``tuser_beat``,
       ``bad_keep_beat``
     - Idle cycles between beats, a MAC error on a beat, or a bad
       ``tkeep`` on a beat
   * - ``env.add_subscription(key, sub, confrev, sim, sup)``
     - CONFIG_WRITE with the clear option, then cuckoo insertion of the key
   * - ``env.host.insert``, ``move``, ``remove``, ``entry_write``
     - Table changes. Every move writes the new place before the old one is
       reused
   * - ``env.host.config_write``, ``state_read``, ``state_reset``,
       ``lookup``, ``config_read``, ``entry_read``
     - One table command each. Results are read back and compared by the
       scoreboard
   * - ``env.host.read``, ``write``, ``access``
     - Single APB transfers
   * - ``env.check_state(sub)``
     - STATE_READ compared with the model
   * - ``env.reader.enabled``, ``stalled``, ``drain``
     - Start, stall or drain the queue reader, which pops and checks records
   * - ``env.ptp.ps_per_cycle``, ``env.ptp.add_step(c, delta)``
     - Time-of-day rate in ps per cycle (12,500 nominal) and a step of
       ``delta`` ns in cycle c
   * - ``tlast_for_s5(target, port, t0)``, ``next_visit(sub, after)``
     - Plan a frame whose S5 falls in a chosen cycle, and find the sweeper's
       decision cycles for a subscription

Subscriptions added through ``env.add_subscription`` are read back at the end
of the test. Add other subscriptions to ``env.used_subs`` yourself.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Covers
     - Measures
   * - ``top_smoke``
     - Reset, ``ready``, ID and the reset value of every register, four
       subscriptions, valid GOOSE frames on all ports
     - Verdict latency
   * - ``top_line_rate``
     - All eight ports with back-to-back 64-octet GOOSE frames, then nine-beat
       frames at the tap-rule limit, with the host adding subscriptions,
       looking up keys and reading state throughout. One frame per port that
       breaks the tap rule
     - L and its variation per phase, command latency (polled, two-cycle
       resolution)
   * - ``top_random``
     - 320 subscriptions (five in the stash) with random actions, counters
       near the wrap, TALs from 0 ms, simulation mode and disabled
       supervision. 12,000 frames of a random mix of new events,
       retransmissions, missed events, duplicates, stale frames, every
       builder fault, non-GOOSE, MAC errors, unmatched keys, simulation,
       confRev and ndsCom mismatches, short frames and tvalid gaps, with
       host config changes, state resets, reads, interrupt acknowledges and
       threshold changes during traffic, and every interrupt source enabled.
       The time of day runs four times fast so that short TALs lapse
     - Reason mix
   * - ``top_adjacent_slots``
     - One subscription on two ports with slot distance 1 to 4, in both
       tlast orders, for a shared new event, two events, two
       retransmissions and a duplicate. Then pairs reordered by up to eight
       cycles, the later tlast in the earlier slot, placed from 10 to 60
       cycles after a refresh with a TAL of 0 so that the deadline falls
       before, between and after their timestamps
     - None
   * - ``top_host_rewrite``
     - Frames of one key on four ports while the entry is pointed at another
       subscription, moved between ways, through the stash, valid in two
       places, its config changed with the clear option, deleted and
       inserted again
     - None
   * - ``top_reset_mid_traffic``
     - Reset with frames in flight and a command pending, an APB access in
       the first cycle out of reset, a frame starting in that cycle, frames
       starting one cycle before and in the cycle ``ready`` rises, a staging
       write before ``ready``, config words kept across reset, a one-cycle
       reset pulse, a command written in the cycle ``ready`` rises, and a
       reset with a sweeper ALARM record in the queue, after which the queue
       reads empty
     - None
   * - ``top_supervision_basic``
     - Sweeper ALARM then frame CLEAR, a late refresh, a refresh in the
       sweeper's decision cycle and one to four cycles before it,
       supervision disabled, a state reset of an alarmed subscription, TAL
       at 0 and at its maximum, and a 1 ms lapse at the nominal rate
     - Alarm lateness after T + TAL
   * - ``top_host_reads``
     - ENTRY_READ of both slots of one bucket in each way and STASH_READ of
       three stash entries, valid and invalid, with noise in the location
       fields the command ignores. Places never written since initialization,
       and places written before a reset, read as zeros. Pops of the empty
       queue after initialization and after it drained. A frame at S5 one
       cycle after the sweeper ALARM of its subscription, repeating the
       counters of the lapsed frame, and sweeper visits with now exactly 1 and
       2 units past the deadline
     - None
   * - ``top_traffic_line_rate_mix``
     - 40 rounds of one subscription on all eight ports with one tlast cycle,
       then 3,200 frames back to back on every port with sizes from 1 octet to
       jumbo, every kind of frame, runts at the tap-rule limit or one to eight
       cycles inside it, ``tod_ns`` off the nominal rate by up to 20 ps a cycle,
       new random actions every 400 frames, TALs of 0 to 3 ms, and the verdict
       and overrun counters of every port. Two seeds
     - Tap occupancy
   * - ``top_reset_held_beats``
     - Resets of 1, 2, 3 and 8 cycles with a beat on every tap in the last
       cycle before ``rst_n`` falls (a tlast, one-beat runts, a first beat
       and middle beats), the taps idle or still streaming through reset and
       ending frames in both synchronizer cycles. No verdict may follow for
       those frames. An access completes in the first cycle out of the
       synchronizer, a frame starting there is ignored, and each frame
       starting in the cycle ``ready`` rises gets one verdict at exactly L
     - None

Results
-------

The figures below come from one run of the eleven tests of the top-level list
with their listed seeds (``make test``, top-level bench), on the RTL with the
taps and the queue records registered. All eleven passed, each in a few
seconds.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Measured
     - Target
   * - Verdict latency L, all tests
     - 23 cycles, variation 0
     - 24 or less, variation 0
   * - Command latency at the tap-rule limit (polled)
     - 12 to 20 cycles
     - 24 cycles or less
   * - Alarm lateness after T + TAL at the nominal rate
     - 12.96 us
     - 15 us or less

Coverage
--------

``make coverage`` builds every bench with line and user coverage, runs the
whole regression once and merges the data of all tests. It then checks the
figures below and fails when one of them misses its target. It also fails
when the regression failed (the figures are still printed), when a data file
is missing or holds a line that cannot be parsed, and when an exclusion has no
reason or matches nothing.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Figure
     - Counted over
     - Target
   * - RTL lines
     - Source lines of ``rtl/`` with a statement
     - 90%
   * - RTL branches
     - Arms of every ``if``, ``else if``, ``case`` and ``?:`` in ``rtl/``.
       An arm counts as hit when any instance in any bench took it
     - 90%
   * - Cover points
     - Every bin of the test-plan covergroups below
     - Each hit at least once

The results are placed in ``build/coverage``: ``merged.dat`` holds the merged
Verilator data, ``merged.info`` the same in lcov form for ``genhtml``, and
``annotated/`` the sources with their counts, where ``%00`` marks a point that
was never hit. The check itself is ``dv/coverage_check.py``, which you can run
again on these files without rerunning the tests.

Cover points
~~~~~~~~~~~~

The cover points are covergroups of the class ``dmp_coverage`` in
``dv/tb/dmp_coverage.svh``. The scoreboard calls it just before and just after
each model step and for every verdict it compares, so every point is sampled
from the reference model's view and never from the design. The class works
out the sweeper decision of each cycle from the state the model holds before
its step, because the model does not keep it. It then fails the test if the
model raised a different sweeper record, so that no sweeper point is counted
on a wrong premise.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Covergroup
     - Sampled
     - Bins
   * - ``verdict_cg``
     - Every verdict compared at a port
     - Every reason on every port (cross), forward, drop and copy to host,
       hit and miss, slot wait S0 - (t0 + 4) of 0 to 8 cycles
   * - ``class_cg``
     - Every frame that matched, at S5
     - The nine classes and checks from INITIAL to NDSCOM, stNum ahead across
       the wrap (NEW_EVENT and MISSED), stNum 0 after 0xFFFFFFFF taken as the
       same, stNum behind across the wrap (STALE), sqNum ahead across the wrap
       (RETRANSMISSION), sqNum 0 after 0xFFFFFFFF (DUPLICATE)
   * - ``adjacent_cg``
     - Every frame that matched, at S5
     - The previous frame of the subscription had its S0 1, 2, 3 or 4 cycles
       earlier (on another port, as the slots imply), and a pair with the host
       slot between them
   * - ``refresh_cg``
     - Every refreshing frame, at S5
     - Alarm flag set (CLEAR), late (ALARM and CLEAR), rearmed on time and
       first arming, each with the config's sup_enable clear and set, and TAL
       0 and 0xFFFFFFFF
   * - ``sweep_cg``
     - Every sweeper decision
     - ALARM with its record, ALARM with the record gated off by the stored
       sup_enable, a frame and a state-writing command at S5 in the ALARM
       cycle
   * - ``cancel_cg``
     - Every sweeper decision that the write window cancels
     - A refreshing frame, a STATE_RESET and a CONFIG_WRITE with
       ``CLEAR_STATE``, each at S5 in c - 3, c - 2 and c - 1. A decision
       counts when the subscription had lapsed before or after the write
   * - ``command_cg``
     - Every command token, at S5
     - Opcodes 1 to 9, CONFIG_WRITE with and without ``CLEAR_STATE``, slot
       wait of 0 to 8 cycles
   * - ``neighbor_cg``
     - Every command and frame token, at S5
     - A frame at S0 one cycle before and one cycle after a command, with the
       command's key (ENTRY_WRITE, STASH_WRITE, LOOKUP) or its subscription
       (CONFIG_WRITE, CONFIG_READ, STATE_READ, STATE_RESET)
   * - ``event_cg``
     - Records, APB writes and verdicts
     - A record dropped on a full queue, a pop of an empty queue, a ``CMD``
       write refused for its opcode, a verdict whose reason has the reserved
       action 3
   * - ``irq_cg``
     - Every cycle with ``irq`` high
     - Each of the five sources set, known and enabled
   * - ``overrun_cg``
     - Every frame that breaks the tap rule
     - Each port
   * - ``reset_cg``
     - Every reset after ``ready``
     - Frames in flight, a command pending, records in the queue
   * - ``time_cg``
     - Every cycle in which ``tod_ns`` jumps by more than 1 us or goes back
     - Forward, forward past half the compare range (2^53 ns), backward

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage_exclusions.txt``, one a line with its
reason. ``point`` excludes cover points by name as the check prints them, and
``line`` excludes one ``rtl/`` line with every branch that starts on it.
There are none at present.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one run of ``make coverage`` inside ``.ci/run``
on the RTL with the registered taps and queue records, over the whole
regression of the three blocks. Only the Durant-MAP figures of ``rtl/`` are
given here.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Figure
     - Measured
     - Target
   * - RTL lines
     - 1,418 of 1,429 (99.2%)
     - 90%
   * - RTL branches
     - 562 of 562 (100%)
     - 90%
   * - Cover points
     - 286 of 286
     - 286 of 286

No exclusion is used.

Interpretations
---------------

The model settles the following points, which the specification leaves open,
in the way shown. A failure on one of them is reported against the
specification before either side changes.

* ``ready`` is expected in cycle r + 2 + 1,024, where r is the first cycle
  with ``rst_n`` high. The model follows the observed ``ready`` and prints a
  note when it rises at another cycle.
* The ``ready`` and ``BUSY`` conditions for ``pslverr`` on a write are taken
  in the write's access cycle.
* A header Length below 8, or exactly 8, is an error at the Length octet,
  ahead of a truncation later in the header.
* An octet that a TLV header needs beyond its parent's end gives BAD_LENGTH
  when it was received and TRUNCATED when the frame ended first.
* A sweeper ALARM sets the alarm flag and leaves the armed bit set.
* The verdict action is the one of the reason at S5 or in the verdict cycle,
  so a change of ``ACTION_*`` with frames in flight may show either.
* An entry that was never written since initialization has a known valid bit
  of 0 and an unknown key and ``sub_id``.
