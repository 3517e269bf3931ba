Known issues
============

This list holds every test that is known to fail, every target not yet met
and every weakness that is known but not fixed, each with its reason. The
regression runner reads the failing tests from the first list by their
``bench/test`` names, runs them and reports them as known failures without
failing the regression.

Failing tests
-------------

No test is known to fail.

Targets and sign-off steps
--------------------------

* The full design is not laid out as a whole. It has about 102,000 cells and
  22 SRAM macros after ``make synth``, well past the 40,000 cells up to which
  the layout flow is run whole, so ``make pnr`` lays out one unit at a time
  (``PNR_TOP``) and takes the whole design through placement only
  (``PNR_STAGE=3_3_place_gp`` or ``place_repair_timing``).
* The whole design misses setup after placement by 0.72 ns after global
  placement alone (``make pnr PNR_TOP=dmp_top PNR_STAGE=3_3_place_gp``) and
  by 0.02 ns after the flow's resizing, detailed placement and setup repair
  (``PNR_STAGE=place_repair_timing``), on the RTL with the registered taps and
  records. This is the first attempt on that RTL. The failing path runs from
  ``tod_ns`` through placement buffers across the die into the sweeper's
  deadline compare (``sweep_overdue_sw2``) and on to ``sweep_raise_sw3`` and
  ``sup_rmw_flag_s6``. Every one of the 73 unit pairs meets setup at both
  stages, and the tap inputs, which missed by 1.45 ns before, now end at the
  parsers' input registers. The fix is a register on ``tod_ns`` at the
  sweeper, with now(c) taken from ``tod_ns`` of cycle c - 1. That moves an
  ALARM by at most one cycle (12.5 ns) later against the 512 ns grace, so no
  alarm becomes early, but the specification, the reference model and the
  sweeper tests must follow it, and it has not been made.
* The unit layouts were run once under the current constraints, in which
  ``rst_n`` of a unit has the budget of a flop output and the recovery and
  removal checks time its release. The frame parser, the slot scheduler, the
  verdict stage and the three transparent-clock units that were signed off before (receive
  stamper, step detector, corrector) were routed and met every check
  (Timing, Reset release in the unit layouts). The match table, the event
  queue, supervision, the register block and the state stage had positive setup, hold,
  recovery and removal slack after global routing, with wires estimated,
  but their runs were ended in detailed routing, with 0 (state stage) to
  20,858 violations left, because the time for the runs was over. Their earlier
  sign-offs had ``rst_n`` unconstrained and no longer stand, and the event
  queue and supervision have never been signed off under their current
  budgets. Each is still to be run to the end (``make pnr PNR_TOP=<unit>``).
  Eleven layouts shared one machine of 8 cores, and detailed routing took
  more than an hour for each of these five.
* The state stage needs a core utilization of 20 percent and a placement
  density of 0.45 (``PNR_UTILIZATION``, ``PNR_DENSITY``) to route around its
  six SRAM macros. At the default of 40 percent global routing stopped on
  congestion.
* ``make synth`` reports negative hold slack before clock tree synthesis at
  SRAM data inputs. The layout flow repairs hold, and the unit layouts end
  with positive hold slack at both corners.

Weaknesses
----------

* Two of the 30 mutants are waived as equivalent. ``m012`` writes a default
  that every field assignment below it overrides, and
  ``dv/mutants/equiv.sh m012 dmp_match_table -G BUCKETS=2 -G STASH_ENTRIES=2``
  proves it equivalent with eqy at a reduced table size. ``m001`` captures the APB
  read data in every cycle instead of only while ``psel`` is high, which is
  observable only for an access phase without a setup phase, and APB4 forbids
  that. eqy cannot prove ``m001`` equivalent, because it has no model of the
  protocol.
* The supervision enable that the sweeper uses is the one stored at the last
  refresh, while a frame uses the current config. A change of ``sup_enable``
  without the clear option can leave an ALARM without its CLEAR, or a CLEAR
  without its ALARM. The interface specification tells you to use the clear
  option.
* The block neither detects nor corrects steps of the time of day. A forward
  step of more than half the compare range hides a pending lapse until the
  next refresh.
* The Murphi pipeline model holds ``sup_enable`` set, shortens the slot and
  sweep periods to 4, which fixes the slot phase in which each subscription is
  swept, and leaves out the match table, the event queue and host reads, so
  those parts are covered by simulation and the formal proofs only.
* The parser's content properties (field values) do not close by induction
  and are not part of ``make formal``. Its timing properties are proved
  without a bound outside the make target only.
* The rules for a counter clear and an increment in one cycle, and for a
  write-one-to-clear and a new event in one cycle, are checked at the ports
  for ``CMD_DONE`` only. Its event cycle follows from ``BUSY``, while the
  specification bounds the increment and set cycles of the counters,
  ``TAP_OVERRUN`` and ``QUEUE_OVERFLOW`` only by a window.
* No test wraps a 32-bit counter, which would take about 4 billion verdicts.
* ``dv/mutants/run.sh`` and ``dv/formal/run.sh`` write under ``build/``
  whatever ``DMP_BUILD`` says, so two runs of either cannot share one tree.

HSR/PRP engine
--------------

* The layout of the whole HSR/PRP engine (``make pnr PNR_TOP=dmp_hsr_top``)
  has not been run on the current RTL, which counts tap octets in 13 bits,
  pairs a head with the end of its own frame and inserts a key into the way
  of its own expired entry. It is not signed off, and release 1.0 of the
  engine is not marked for this reason. The last layout, on the RTL before
  these changes and on the macro-row floorplan, ended detailed routing with
  0 violations and was ended in antenna repair, before extraction and the
  sign-off check. ``make synth SYNTH_TOP=dmp_hsr_top`` and ``make gates
  GATES_TOP=dmp_hsr_top`` were run on the current RTL.
* The Murphi pipeline model expires an entry once and for all, so it has no
  raise of ``FORGET_TIME``. One entry per key after such a raise is checked
  by the bound assertions ``a_one_entry_per_key`` and
  ``a_write_one_entry_per_key`` in simulation only, and by
  ``hsr_corner_forget_raise``, ``hsr_top_random_forget`` and the table
  bench. The forwarding proof does not state it.
* The duplicate table pairs a head outcome with its end token by the
  one-bit ``frame_parity`` of the port. This holds because a later frame of
  the same parity cannot have its head token taken before the end token of
  the earlier one. That argument is not asserted or proved on its own. The
  scheduler checker numbers the head descriptors of each port and checks
  that an end pairs with its own head.
* The specification gives no N for a frame of fewer than 4 octets on the
  tap with ``FCS_PRESENT`` set. The random test ``hsr_top_random_limits``
  keeps such frames only where their end descriptor is lost.
* With ``FCS_PRESENT`` set, a runt whose SeqNr octets are its FCS octets
  on the tap is taken by the model as a frame with a complete HSR tag, and
  ``verdict_end_seq`` then carries those octets. The rule that a frame that
  ends inside its SeqNr has none does not settle whether the FCS counts
  there.
* Unit budgets are not met inside the engine. Synthesized alone under the
  unit budgets, the scheduler misses by about 1 ns on its combinational path
  from ``table_units_ready`` to ``sched_regs_read_taken``. The engine is laid
  out whole, so no unit budget applies, and the path meets setup in ``make
  synth SYNTH_TOP=dmp_hsr_top``.
* The age stamp wrap is simulated at stamp units of 8 and 16 cycles
  (benches ``hsr_table_wrap`` and ``hsr_top_wrap``), not at the default of
  4,096 cycles, whose wrap takes 268 million cycles.
* The Murphi models set no ``seen`` flag from a head token that does not
  forward, where the specification sets it. ``seen`` feeds only the
  counters and the live-eviction rule. The pipeline model takes errored
  frames and runts on port A only, and the message model has one remote and
  one own key, to stay within five minutes.
* Two of the 30 HSR/PRP mutants are waived as equivalent without a proof.
  ``m041`` also clears the middle SA word on idle cycles, and every
  descriptor reads the SA only after the first beat of its frame. ``m055``
  sets the lowest bit of the scheduler's token by default, which only
  maintenance tokens keep (as ``frame_parity``), and the table reads the
  parity of head and end tokens only. eqy cannot prove either on its own
  unit, because the unit's state or token output differs, and a proof of the
  scheduler with the table behind it (two buckets) was stopped unfinished.
* ``make mutants`` does not repeat the eqy proofs that the waivers of
  ``m012``, ``m040`` and ``m057`` name, because eqy splits ``m012`` at its
  reduced table size into 3,856 partitions, about three hours of proofs.
  ``make mutants MUTANT_PROOFS=1`` runs them. The proofs of ``m040`` and
  ``m057`` take a few minutes each.
* Two bins of the HSR/PRP cover points in the bound checkers are reached by
  one directed corner test each, and by no other test of the five HSR/PRP
  lists in the last full coverage run.
  ``hsr_reset_cg.state_cp.in_synchronizer`` (``rst_n`` falling again within
  two cycles of its release) is hit 3 times by ``hsr_corner_reset_bounce``,
  and ``hsr_scheduler_cg.all_pending_cp.five_pending`` (head descriptors of
  A and B and end descriptors of A, B and I waiting at once) is hit 83 times
  by ``hsr_corner_five_pending`` in runs of the two tests alone. ``make
  coverage`` over the whole regression counts all 309 HSR/PRP cover points
  as hit.
* Four table cases are reached only by the table benches, which drive tokens
  into ``dmp_hsr_dup_table`` directly, and by no test at the ports: the reuse
  of an expired way whose entry was not seen on one LAN only
  (``hsr_lookup_cg.expired_reuse_cp.uncounted``), an insert by an end token
  of A into an expired way, a host read during a flush, which the registers
  refuse, and a hit on an entry stamped before the wrap of the age stamp
  (``hsr_table_wrap`` only).
* ``hsr_top_reset_edges`` checks ``STATUS.READY`` from two cycles after
  ``ready`` rises. The specification now states that a read returns the
  values of its setup cycle, so a read whose setup cycle comes before
  ``ready`` rises returns ``READY`` 0, but the test does not yet check that
  first read exactly.
* The cycle in which an interrupt event reaches ``IRQ_STATUS`` is not
  visible at the ports. ``hsr_corner_irq_clear`` therefore checks that no
  event is lost when its bit is cleared next to it and that the outcome
  changes once over the offsets, but not that the write in exactly the event's
  cycle keeps the bit. The register checker only counts that case in a cover
  point.

Transparent-clock engine
------------------------

* ``m069``, one of the 30 transparent-clock mutants, is waived as
  equivalent without a proof. It loads the receive stamper's stamp flops in
  every cycle, and they already hold zero whenever ``stamp_valid_p2`` is
  low. eqy fails on it because it starts the ``stamp_p2`` partitions from
  states that the design never reaches. ``make mutants`` repeats the proof
  of the other equivalent row, ``m081``, only with ``MUTANT_PROOFS=1``.
* Verilator counts no line point on a continuous assignment, so the line
  figure of ``rtl/tc/`` covers the procedural blocks only. A ``?:`` in an
  ``assign`` counts as a branch.
* The whole engine misses setup by 0.09 ns after global placement alone
  (``make pnr PNR_TOP=dmp_tc_top PNR_STAGE=3_3_place_gp``). The worst path
  runs at the slow corner from ``pstrb[0]`` through the partial-write check
  and the write-enable tree of the register block to
  ``u_regs.regs_units_port_config[161]``, 9 logic gates and 3 placement
  buffers at the gate sizes of synthesis. Carried on through the flow's
  resizing, detailed placement and setup repair
  (``PNR_STAGE=place_repair_timing``), the engine has +0.66 ns and nothing is
  negative. Every one of the 79 unit pairs meets setup at both stages. Only
  one global placement was run, and the RTL is unchanged. Capturing the
  partial-write check with the select in the setup phase, when APB4 already
  holds ``pstrb`` stable, would take it off the path without moving any
  write by a cycle.
* The whole engine is placed but not routed. It has about 106,600 cells after
  placement, past the size at which the layout flow is run whole, so its
  units are laid out one at a time.
* The register block layout (``make pnr PNR_TOP=dmp_tc_regs``) is not
  signed off after two attempts. The combinational path from the APB4 inputs
  through the access checks to ``regs_queue_pop`` has 2.25 ns in the unit.
  The first attempt had +0.06 ns setup after global routing with a 0.58 ns
  hold buffer on ``psel``, and its detailed routing left 5,324 Metal2 shorts
  and spacing faults after two passes and had not ended. The second, with a
  placement density of 0.45, a quarter of every layer kept for the detailed
  router and a setup margin of 0.3 ns, had -0.14 ns from ``pstrb[3]`` after
  global routing, and its detailed routing left 8,323 faults after its first
  pass. Capturing the partial-write check, the write flag and the
  command bits in the setup phase would leave only ``psel`` and ``penable``
  on the path.
* The capture queue layout (``make pnr PNR_TOP=dmp_tc_capture_queue``) misses
  sign-off by one DRC violation after two attempts on the macro rows. The
  first stopped in hold repair at the flow's limit of a fifth of the
  instances. The second, with that limit raised to half, routed globally
  without overflow with +0.37 ns setup and +0.18 ns hold, but detailed
  routing kept one Metal3 spacing fault between the ``clk`` pin and the
  record pin one track beside it, because the clock's root net carries a
  non-default rule that doubles its spacing. It was stopped, so there are no
  figures with extracted parasitics. A stretch of the east edge kept for
  ``clk`` alone, a few tracks clear of the other pins, would remove the
  fault. That change has not been run.
* The capture queue layout needs about 3,000 hold buffers, nearly one for
  each record input, because the minimum input delay of a unit leaves out
  the clock latency of the driving flop in the stamper or corrector. In the
  engine both flops hang on one tree, so the buffers are not needed there.
* The engine is large for its function: 17,789 flops and 1.86 mm² of logic
  before layout (``make synth SYNTH_TOP=dmp_tc_top``), about 0.13 mm² for each
  corrector. Most of it is the pipelined residence and correction arithmetic
  and the record fields. Registers could be shared between the residence and
  the link-delay sum, and this has not been done.
* The correction stage reads the frame context that the corrector latched at
  the first beat until cycle a + 7 without a copy of its own. The corrector
  checker asserts in every transparent-clock testbench that a frame whose
  correction or transmit record is used had no other frame's first beat
  accepted before that last read, and the corrector's ``context`` proof shows
  it without a bound for frames of up to 32 beats. The rule still rests on
  the frame lengths (15 beats for a correction, 24 for a record). A 15-beat
  frame has exactly one cycle of margin, so a deeper correction pipeline or
  delay line would break it, and the assertion and the proof would then
  fail.
* The corrector's hold-bound proof with free gaps and stalls (``bound``) is
  bounded at 21 cycles, because the invariants over the slot ages and the
  correction pipeline that its induction would need have not been written.
  Within that depth the followed beat is one of the first 12 beats of a
  frame, so the bound of a correctionField beat is proved only by
  ``bound_busy``, which assumes a busy switch and a ready MAC. The count,
  context, framing and octet proofs hold without a bound.
  The proofs hold the time inputs constant and cover neither a second reset
  nor the discard before the first start bit, which the corrector bench
  checks against the model. The capture-drain proof reaches depth 12, so a
  full queue and whole drain rounds are covered only by the tests.
* ``queue_regs_drop`` is one bit, so two records dropped in one cycle would
  count once. Every record belongs to a frame of at least 24 beats, so this
  cannot happen, and the capture queue checker asserts it.
* The corrector bench drives one port and changes the epoch only while the
  MAC stalls. The top bench reads counters under traffic only in
  ``tc_top_counters_traffic`` and within the model's bounds, checks ``irq``
  only in cycles in which the model knows ``INT_STATUS`` (and, in
  ``tc_top_event_timing``, in the cycle after a read of it), turns the
  wire-time check off across time steps and with a drifting ``tod_ns``, and
  does not compare with tshark the few PTP messages cut short of their
  messageLength.
* The model's bounds for a frame counter and for ``INT_STATUS.SATURATED`` and
  ``DAMAGED`` open at the frame's first beat on ``tx_in``. The interface
  specification gives only the latest cycle for the sticky bits, and the
  exact cycle of a frame counter is checked only by ``tc_top_event_timing``,
  because the model does not place a count against a clear in the same
  cycle. With frames that overlap on a port a read under traffic is
  therefore checked loosely.
* The rules that a count in the cycle of ``COMMAND.CLEAR_COUNTERS`` is lost
  and that a sticky bit set in the access cycle of a write-1-to-clear stays
  set are checked only within the model's bounds. The specification gives
  the cycle of a sticky bit and of the step and drop counts only as a latest
  cycle, and the model does not take the exact cycle of a frame count. No
  test places an event in exactly the cycle of the write.
* ``CNT_RESET_DROP`` is tested with at most one cut frame per stream after a
  reset. More discarded tlast beats would need a switch that sends a frame
  without its start bit, which the switch's side of the contract excludes and
  the corrector port checker rejects.
* The register blocks of the three blocks repeat the same APB decode, because
  each block builds alone from its own file list and shares only the RAM
  wrappers and the reset synchronizer.
* The gate-level reset bench (``make gates GATES_TOP=dmp_tc_top``) requires
  ``prdata`` outside the access cycle of a read only to be known, because the
  interface specification gives no value for it there.
