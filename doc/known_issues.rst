Known issues
============

Each entry is a failing test, a missed target or a feature not yet built,
with its reason. Figures name the make target that measured them.

Missed targets
--------------

* Frames whose tracks contend for the same detections miss the frame-time
  target. With 256 tracks in 32 groups of 8 identical tracks over 32
  detections each, a frame takes 216,142 cycles from push to interrupt
  against 200,000 (``make test-review``, scene ``contend_32x8``, an expected
  failure). With 8 groups of 32 it takes 406,037 (``make review-long``,
  ``contend_8x32``). The nearest-candidate lists cut the rescans, but a group
  larger than the five-entry list still rescans its window. A longer list, or
  GATE steps at their budget, would close the first case.
* A weight-4 client with a 6-slot partition and 1,024 detections per frame
  falls 5.2 points under its share in the worst 20,000-cycle window, against
  a limit of 5 (``make review-long``, ``fair_small_partition``, an expected
  failure). Its next list can only load after its BIRTH pass, because each
  client has one detection buffer, and the deficit it keeps while waiting is
  capped at its weight times QUANTUM.
* GATE steps of 32 candidates take up to 123 cycles against a budget of 90
  (``make steps``). The engine overlaps batches, but the gate unit refills
  the residual latches only after each acknowledge, 16 cycles apart. A second
  latch set per lane would let the refill run ahead.
* BIRTH steps take 69 cycles against a budget of 50 (``make steps``). The
  step waits for SINCOS and then for the track manager's finish phase of 22
  cycles, which does not overlap the engine's work.

Not yet done
------------

* ``make synth`` has not completed on the full-size build. The flat run was
  still in ABC mapping after more than 70 minutes and the hierarchical run
  was stopped in Yosys optimization, so there is no cell count, area, macro
  count or worst slack yet, and no failing path has been fixed from a timing
  report. Paths found by reading the RTL were pipelined (the free-slot
  search, the commit check behind PSLVERR and the measurement multiplier).
* The adder of the third stage of the measurement unit's multiplier is 64
  bits wide, and its depth depends on the adder structure that synthesis
  chooses. It is unconfirmed at 80 MHz.
* The microsequencer's fetch loop (hazard check, ROM and next-address
  selection in one cycle) and the gate unit's fence search are long paths by
  reading, unconfirmed by a timing report.
* Line and branch coverage is not measured in CI. ``make coverage`` runs
  every suite on a coverage build (10 to 30 minutes). Its last complete run
  measured 97.6% of lines and 95.5% of branches, but the target failed its
  own check that the sources match the coverage data, and it has not passed
  cleanly since. Verilator 5.052 counts no arm whose statement is a
  ``return``, so 25 lines of select functions read as missed. No cover
  points of a test plan exist yet.
* The mutants run with ``make mutants`` (about four minutes on four jobs,
  28 killed and 2 proved equivalent), not in CI. With them CI took more
  than its ten minutes on this machine, so they were taken out of the CI
  command until the test builds are faster.

Verification gaps
-----------------

* The scheduler's bound is proved by bounded model checking to depth 40 with
  three clients (``make formal``). k-induction does not close, so the proof
  is not unbounded.
* A partition fault in mid-LOAD cannot be provoked at the top level, because
  CHECK tests every address against the window before a burst is issued. The
  DR-4 case is covered with a budget stop instead (``test-multi``,
  ``dr4_budget_load``) and by the frame control unit test.
* The shipped build wrappers ``ovf_build_min`` and ``ovf_build_mixed`` are
  linted and elaborated, while the top-level tests of those sizes build the
  testbench with the same configuration values through parameter overrides.
