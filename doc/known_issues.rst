Known issues
============

This list holds every test that is known to fail, every target not yet met
and every weakness that is known but not fixed, each with its reason. The
regression runner reads the failing tests from the first list by their
``bench/test`` names, runs them and reports them as known failures without
failing the regression.

Failing tests
-------------

* ``corner/corner_publishers``: seed 2 fails its own scenario check, while the
  block agrees with the model on all 465 verdicts and 22 records. The state
  stage now decides at S6, which moves when host commands complete and when
  records reach the queue, so the test's publishers start 100 cycles later
  and its random draws fall differently. In the new draw the restarting publisher (subscription
  306) makes no state change before its restart at 161.7 ms, so its restarted
  frames carry stNum 1 like the stored state. They are STALE only until its
  next event (stNum 2), which is a NEW_EVENT at 181.8 ms, and the stream never
  lapses. The test expects at least two INITIAL verdicts and a lapse for that
  publisher, which its stimulus does not ensure. Seed 1 passes.

Targets and sign-off steps
--------------------------

* The full design is not laid out as a whole. It has about 106,000 cells and
  22 SRAM macros after ``make synth``, well past the 40,000 cells up to which
  the layout flow is run whole, so ``make pnr`` lays out one unit at a time
  (``PNR_TOP``) and takes the whole design through global placement only
  (``make pnr PNR_TOP=dmp_top PNR_STAGE=3_3_place_gp``).
* The whole design misses setup after global placement, with -3.60 ns at the
  slow corner from ``tod_ns`` through the sweeper deadline compare of
  ``dmp_supervision`` and ``sup_rmw_flag_s5`` into the S5 decision of
  ``dmp_state_rmw``, and -3.53 ns from ``tod_ns`` to the sweeper. The compare
  uses ``tod_ns`` of the current cycle, which fits without wires but not
  across the placed die, so the RTL of the sweeper must take the compare off
  the port path. Paths from ``tap_tdata`` into the BER walker of two parsers
  have up to -1.13 ns before timing repair. Every path between units meets
  setup, the tightest with +0.19 ns (``dmp_supervision`` to
  ``dmp_state_rmw``).
* The slot scheduler layout misses sign-off after two attempts. Under an
  even split of the boundaries its S0 multiplexer from the parser inputs to
  the output cannot meet setup (-3.50 ns after clock tree synthesis). Under
  the flop budget (Timing, Unit boundaries) setup is met (+0.002 ns after clock
  tree synthesis), but the flow stopped in hold repair at its limit of 3,208
  buffers with -0.066 ns left on the 2,512 inputs that ``pending_desc_q``
  captures. The minimum input delay of the unit budget leaves out the clock
  latency of the driving parser flops, so these hold paths do not exist in
  the whole design. The parser holds its descriptor register for nine cycles
  under the tap rule, longer than any slot wait, so the scheduler could
  select the descriptor straight from the parser and drop the pending copy
  with its 2,512 flops. That change needs the scheduler checker and the slot
  proof to assume the held descriptor.
* The match table and the event queue were not routed. At 20 percent
  utilization and a placement density of 0.45 their first layouts had
  +0.43 ns and +0.19 ns of setup slack after clock tree synthesis, but
  global routing stopped on congestion, with 1,358 and 5,733 overflowed
  routing cells. A second layout of the match table under the new budgets,
  with the global router allowed past congestion (``-allow_congestion`` in
  ``GLOBAL_ROUTE_ARGS``) so that the detailed router judges the routing, met
  setup after clock tree synthesis (0.00 ns, estimated wires) and has not
  been routed to the end. The event queue has had one layout only.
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
* The corner testbench top (``dv/tests/corner/tb_corner.sv``) repeats the
  clock, reset and instance code of ``dv/tb/tb_top.sv``.
