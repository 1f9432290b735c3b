Known issues
============

Each entry is a failing test, a missed target, a weakness or a check that is
not complete, with its reason. Figures name the make target that measured
them. No data corruption or hang is known in the RTL of this release.

Missed targets
--------------

* A weight-4 client with a 6-slot partition and 1,024-detection lists falls
  5.96 points under its share in the first 20,000-cycle window, against a
  limit of 5 (``make test-fairshare``, scene ``fair_small_partition``, an
  expected failure). That window holds the client's first LOAD, which no
  earlier frame can hide, because its first frame has no track. The same
  frames with that client started ahead of the others stay within 2.35
  points (``fair_small_partition_backlogged``). The shorter GATE, ASSOC and
  BIRTH steps of this release moved the first figure from -5.52 to -5.96.

Layout
------

``make pnr`` has passed on ``ovf_sched`` only, so the release is not signed
off through layout. One run of each unit was made (two of ``ovf_lane``), from
the RTL at commit 769e22c, and the figures below are corner timing of the
last database each reached, with parasitics estimated from placement.

* Ports that pass through a unit without a flop fail the unit constraints,
  which leave such a path 20% of the period: ``bus_addr_i`` to
  ``bus_data_o`` of ``ovf_lane`` (register file read, -0.64 ns),
  ``rd_chk_last_i`` to ``rd_chk_ok_o`` of ``ovf_part_guard`` (client
  multiplexer and limit compare, -1.76 ns), and ``slot_valid_i`` through the
  free-slot priority encoder to ``list_slot_o`` of ``ovf_gate_match``
  (-5.45 ns). Each needs a flop on one side or a port budget that the whole
  block shares, and the whole path is timed today only by ``make synth``.
* ``ovf_gate_match`` has changed since that run so that no input reaches an
  output without a flop. Each client's lowest free slot is searched on the
  next state of the free bits and registered, and the first list read of an
  ASSOC step is offered for every client from flops and picked by the accept
  in ``ovf_gate``. Before placement (ORFS synthesis and OpenSTA with
  ``syn/unit.sdc`` at the slow corner) its worst slack went from -5.14 ns
  (total -332.3 ns) to +2.94 ns, with no path from an input to an output.
  The unit has not been laid out again.
* The minimum input delay of ``syn/unit.sdc`` is taken from an ideal clock,
  while the capturing flops see the clock tree, so the flow puts hold delay
  cells on nearly every input (3,222 in ``ovf_lane``, 2,040 in
  ``ovf_part_guard``), and these then sit on setup-critical paths. In
  ``ovf_track_mgr`` and ``ovf_gate_match`` hold repair stopped near -1 ns.
* ``ovf_track_mgr`` failed global route with an overflow of 13,513 in the
  80 um gaps between the four stacked macros of the output record buffer,
  whose pins all sit on one long edge. In that run the track macro read data
  (9.24 ns at the slow corner) passed the depth multiplexer of
  ``ovf_sram_1p`` and the forwarding merge to the ``rdata_o`` flops
  (-0.84 ns). The read data now goes into flops right behind each macro,
  and the multiplexer and merge follow them, with the port latency
  unchanged. This has been placed once, with an 80 um vertical macro halo
  at 45% utilization, and not routed. That placement doubled the gaps
  between the buffer macros but raised the weighted routing congestion
  estimate of global placement from 1.42 to 1.62, so ``syn/config.mk``
  keeps the default halo (a 100 um halo at 55% left the macro placer no
  tiling). It spread one column of track macros over 3 mm, and after
  timing repair the macro to flop path still had -0.77 ns and the depth
  multiplexer to ``rdata_o`` -2.48 ns. The next step is a flop behind the
  depth multiplexer as well, which adds a cycle to the track port, or a
  macro placement that keeps each column of track macros together.
* The first ``ovf_lane`` run failed in the incremental global route after
  timing repair (GRT-0116 with no overflow left in the last report). The
  second skips that repair (``SKIP_INCREMENTAL_REPAIR``) and was stopped in
  detailed route, unfinished, as was the ``ovf_part_guard`` run.
* Pin access inside global and detailed route took most of the run time on
  the loaded machine. Only the ``ovf_sched`` run reached the end of the flow,
  so ``syn/pnr_report.py`` has read the reports of one real layout.

Weaknesses
----------

* The range marks that keep GATE within its budget behind a fence take 64
  SRAM macros of 64x64 bits in the full build (8 for each detection buffer),
  about 3.2 mm², and half of each macro's rows are unused because a buffer
  has only 32 blocks. A mark for every fourth range instead of every second
  would halve that, but one window position then took 91 cycles against the
  budget of 90, so the step start would have to lose one more cycle.
* An ASSOC step keeps within 3 cycles a proposal because most proposals find
  their next list word fetched ahead. A displacement, or a list word that was
  not fetched ahead, still costs 4 cycles, so a step made mostly of
  displacements would exceed 3 cycles a proposal. No scene is built that way.
* The first GATE step of a rescan reads the list bound before it starts and
  takes about 3 cycles more than a first scan. No scene measures it.
* At a turn boundary the scheduler takes 2 cycles to grant the same client
  again. Before the last GATE change this put two births of one client 52
  cycles apart in the scene ``two_clients`` of ``make steps``, against a
  budget of 50. The final run of ``make steps`` shows at most 50, but nothing
  keeps a turn boundary from falling between two births.
* The worst path before placement (``make synth``, +0.170 ns at the slow
  corner, 65 levels) ran from the scheduler's turn flop through the grant,
  the engine accept and the free-slot search of the matching unit to the
  list SRAM address, because an ASSOC step reads its first list word in the
  accept cycle. The accept now only picks the client's first read, which
  waits in flops, in front of the list SRAM, and the search no longer
  depends on it. ``make synth`` has not been run since, so the block's new
  worst path is not known.
* The birth slot search of the track manager serves one client a cycle,
  lowest first, so a client's free slot can lag about three cycles behind
  while lower clients wait too, and the frame control reads it without a
  freshness check. Births of one client are at least 46 cycles apart and a
  slot is only taken by its own client's births, so a stale slot is one
  that was free a few cycles earlier. This was argued from the RTL, not
  tested, and ``a_birth_into_free`` would catch a wrong slot in simulation.
* The birth candidate search samples the stored count one cycle after the
  held bits. Its result is right while the count stays steady during a
  search, which holds during BIRTH steps. This was read in the RTL, and the
  unit test checks only results whose count was steady.
* With a track count that the client count does not divide, the reset
  partitions of the RTL and the model give every client ``Tracks / Clients``
  slots, rounded down, so that the last slots belong to no client until
  software commits a partition. In the build of 3 clients and 100 tracks,
  client 2 owns slots 66 to 98 and slot 99 is unused (``ends_odd_full``
  reads this back). The specification's formula, with the product taken
  first, would give client 2 slots 66 to 99, so its wording should say
  which is meant.
* The synthesized design is about four times the 150,000 cells that the plan
  expected (611,704), mostly in the matrix engine and in the frame control
  of four clients with two frame contexts each (``make synth``, cells by unit
  in the README).

Not yet done
------------

* The frame in which every track hits after the largest number of proposals
  allowed by the matching alone (7,696) has not been built, and the
  specification (section Frame time) gives the reasons why a frame with
  windows of at most 32 detections may not hold it. The largest built is
  6,912 (``ring_hits`` and ``ring_births`` in ``make test-perf``), and the
  frame-time bound counts 8,192 proposals.
* A top-level scene forces no rescan of a truncated list. Rescans are
  exercised by the gate unit and matching testbenches (``make
  test-gatetrack``, ``make test-gate-match``) and by 40 identical tracks over
  48 detections in ``make test-assoc``.
* One build whose detection count is not a multiple of 32 is simulated:
  the top-level testbench build of 3 clients, 100 tracks and 300
  detections, in the scenes ``ends_odd_full``, ``ends_odd_windows`` and
  ``ends_odd_births`` of ``make test-ends``, and linted and elaborated as
  ``ovf_build_odd``. The birth search has a unit test at 300 detections,
  while the detection store and gate unit tests still run at 256 detections
  only, and no build of 258 to 287 detections (mark rows in flops) or of
  1,000 is simulated (design review SC-1).
* The gate-level checks (``make gl``) ran on the smallest build synthesized
  from commit 8de415d, so a later RTL change is not covered until the
  netlist is made again. The harness drives one client and one short scene,
  and it runs without the cell timing (``-gno-specify``).

Verification gaps
-----------------

* The association one-to-one proofs (``make prove-assoc`` and
  ``prove-assoc4``) let another client start a pass or be cleared in any cycle
  of an ASSOC step, and assume this only of the step's own client, whose frame
  control does both between its steps. They also assume that no step start and
  no list arrives in the first cycle after reset, before the unit has copied
  the partitions. They run at two and at four clients with fixed partitions of
  two slots each, four stored detections and candidate distances below 8 (raw
  binary32 bits), so they say nothing about larger partitions or detection
  counts, or about a partition commit.
* The scene ``assoc_four`` of ``make test-assoc`` places its soft reset by a
  fixed wait, tuned so that an ASSOC step of another client runs while the
  reset client's frame ends. It fails when a change of step timing moves the
  reset out of that window, and the wait must then be tuned again.
* A partition fault in mid-LOAD, and a refused read of a queued frame's list,
  cannot be provoked at the top level, because CHECK tests every address
  against the window before a burst is issued. Both are covered by the frame
  control unit test (``make test-frame``), and the top-level DR-4 case uses a
  budget stop instead.
* No top-level scene makes a detection of the last, partial group of 32 a
  birth candidate. That needs every lower stored detection held, which the
  3/100/300 build cannot reach with 33 slots a client. The birth search is
  checked there by its unit test at 300 detections (design review SC-2).
* Verilator 5.052 counts no arm whose statement is a ``return``, so 25 lines
  of select functions read as missed in ``make coverage``.
* The shipped build wrappers ``ovf_build_min`` and ``ovf_build_mixed`` are
  linted and elaborated, while the top-level tests of those sizes build the
  testbench with the same configuration values through parameter overrides.
