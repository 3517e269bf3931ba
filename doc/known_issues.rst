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

* The full design is not laid out. It has about 106,000 cells and 22 SRAM
  macros after ``make synth``, well past the 40,000 cells up to which the
  layout flow is run whole, so ``make pnr`` takes one unit at a time
  (``PNR_TOP``). The frame parser and the state stage are the units laid out
  so far, and the other units are not laid out yet. The setup slack that ``make synth`` reports for the whole design is
  measured without wires.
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
