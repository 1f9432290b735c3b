Known issues
============

Each entry is a failing test, a missed target or a check that is not yet
complete, with its reason. Figures name the make target that measured them.

Missed targets
--------------

* A weight-4 client with a 6-slot partition and 1,024-detection lists falls
  5.52 points under its share in the first 20,000-cycle window, against a
  limit of 5 (``make test-fairshare``, scene ``fair_small_partition``, an
  expected failure). That window holds the client's first LOAD, which no
  earlier frame can hide, because its first frame has no track. The same
  frames with that client started ahead of the others stay within 2.25
  points (``fair_small_partition_backlogged``).
* ASSOC steps take 3.27 cycles a proposal on average in the scenes of
  ``make steps``, against a budget of 3. Those steps make about six
  proposals each, and the start and end of a step cost about 8 cycles. A
  step log of ``contend_32x8``, taken before the last gate unit changes,
  gave 2.13 cycles a proposal for steps of 64 proposals.
* A GATE step whose window starts just past a fence reads up to 31
  detections below the window before its first residual, so a step of 32
  candidates that all pass took about 123 cycles in a step log of
  ``contend_32x8``, against 86 in ``make steps``. Finer fences or two buffer
  reads a cycle would cut it.
* BIRTH is charged 46 cycles a birth (``make steps``), but a birth's record
  copy drains for about 17 cycles after its step, and the next step waits for
  it so that the charge does not depend on scheduling. Births therefore start
  about 63 cycles apart.

Not yet done
------------

* The figures of ``make synth`` in the README come from the RTL before the
  last gate unit changes (two-cycle detection buffer reads, batches filled
  ahead, list writes behind the step end) and before the output buffer grew
  to four records per client. The full-size synthesis of the final RTL has
  not been repeated. The run showed 586,660 cells, about four times the
  150,000 that the plan expected, mostly in the matrix engine (193,548) and
  in the frame control of four clients with two frame contexts each
  (135,125).
* The frame in which every track hits after the largest number of proposals
  (7,696) has not been built. With range windows, one sliding chain forces
  the tracks' own distances close to the gate threshold. The frame-time tests
  reach 6,016 proposals with every track hitting (``chain_hits`` and
  ``chain_births``) and 7,696 proposals with 32 hits (``shared_window``),
  all under 200,000 cycles (``make test-perf``).
* A top-level scene forces no rescan of a truncated list. Rescans are
  exercised by the gate unit and matching testbenches (``make
  test-gatetrack``, ``make test-gate-match``) and by 40 identical tracks over
  48 detections in ``make test-assoc``.
* The gate scan's batch acknowledge reaches the residual request through
  combinational logic, and Verilator reports the engine and gate unit as one
  circular block (UNOPTFLAT) while Yosys finds no loop (``make elab``). The
  path crosses two units and is unconfirmed by a timing report.

Verification gaps
-----------------

* The association one-to-one invariant is proved only to depth 20 (``make
  prove-assoc``, 2 clients of 2 slots and 4 detections, with the birth
  encoder replaced by a combinational model). abc pdr does not close it
  within 30 minutes.
* A partition fault in mid-LOAD, and a refused read of a queued frame's list,
  cannot be provoked at the top level, because CHECK tests every address
  against the window before a burst is issued. Both are covered by the frame
  control unit test (``make test-frame``), and the top-level DR-4 case uses a
  budget stop instead.
* Verilator 5.052 counts no arm whose statement is a ``return``, so 25 lines
  of select functions read as missed in ``make coverage``.
* The shipped build wrappers ``ovf_build_min`` and ``ovf_build_mixed`` are
  linted and elaborated, while the top-level tests of those sizes build the
  testbench with the same configuration values through parameter overrides.
