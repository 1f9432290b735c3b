Known issues
============

Each line is a failing test, a missed target or a feature not yet built, with
its reason. Figures name the make target that measured them.

Missed targets
--------------

* GATE steps of 32 candidates take up to 118 cycles at the top level against
  a budget of 90 (``make steps``). The engine overlaps batches, but the gate
  unit refills the residual latches only after each acknowledge, 16 cycles
  apart. A second latch set per lane would let the refill run ahead.
* BIRTH steps take 72 cycles at the top level against a budget of 50
  (``make steps``). The step waits for SINCOS (up to 40 cycles) and then for
  the track manager's finish phase of 22 cycles, which does not overlap the
  engine's work.

Open review cases
-----------------

* R2-1 of the design review (greedy association rescans every losing track
  in each round) is not fixed. Frames whose tracks contend for the same
  detections in groups can take more rounds than the frame-time budget
  allows.
* R2-2 of the design review (one detection buffer per client) is not fixed.
  A client with a small partition and long detection lists waits for its
  LOAD at every frame boundary.

Verification gaps
-----------------

* The scheduler's bound is proved by bounded model checking to depth 40 with
  three clients (``make formal``). k-induction does not close, so the proof
  is not unbounded.
* Line and branch coverage is not measured yet, and there is no ``coverage``
  target.
