Known issues
============

Each entry is a failing test, a missed target, a weakness or a check that is
not complete, with its reason. Figures name the make target that measured
them. No data corruption or hang is known in the RTL of this release.

Missed targets
--------------

* A weight-4 client with a 6-slot partition and 1,024-detection lists falls
  as much as 8.00 points under its share in the 20,000-cycle windows that
  start before its first completion, against a limit of 5. Those windows
  hold the client's first LOAD, which no earlier frame can hide, because its
  first frame has no track. Their figure therefore depends on what the other
  clients run during the LOAD. In the scene ``fair_small_partition`` of
  ``make test-fairshare`` (an expected failure of that check alone) the
  windows from cycles 590 and 1,090 fall 5.96 and 5.92 points under the
  share, and every window after the first completion stays within 2.37
  points. The same partition, weights and lists beside three clients
  running 40-track frames with 20 further detections gave -5.58 to -8.00
  points in the first window, and every later window stayed within 2.6
  points. These figures were observed in runs with those frames of the
  other clients, which no make target holds. The same frames as in
  ``fair_small_partition``, with that client started ahead of the others,
  stay within 2.32 points (``fair_small_partition_backlogged``).

Layout
------

``make pnr`` passes on ``ovf_sched`` and ``ovf_client_queue`` only. The requirement that the block
be laid out whole or unit by unit, with separate minimum and maximum port
delays, is a listed miss: the measurement unit, the gate unit apart from
its matching unit and the top level's own logic are in no layout run,
``ovf_frame_ctl`` is in ``make pnr`` but has not been run, the matrix
engine was run only to placement, and no other unit reached the end of the flow before the
release was cut. Each is listed with the best figure of its runs. Unless a
stage is named, the slacks are the corner timing of the last finished stage
with parasitics estimated from global route or placement, worst setup and
hold slack in ns at the slow and fast corners. The frame control and the
track manager hold the RTL changes of this release, and neither was laid
out after them.

* ``ovf_apb_regs`` has not been laid out since it began to decode each
  APB request in its setup phase. Its first layout, of the earlier RTL,
  finished global route with slow setup -2.206 (total -67.7), slow hold
  +0.741, fast setup +0.328 and fast hold +0.198, 16,852 instances of which
  2,946 are hold buffers. The failing paths ran from PADDR to PRDATA
  through the read multiplexer. PADDR now ends in flops. The status inputs
  still reach PRDATA and PSLVERR through a multiplexer selected by flops,
  and PSEL and PENABLE reach them and the strobes through a gate, so those
  paths have 20% of the period under ``syn/unit.sdc``, although PSEL and
  PENABLE face the chip's APB, for which ``syn/ovf.sdc`` leaves a third of
  the period on each side. A constraint file for the units with block
  ports is not written. Before placement the unit's worst slow setup slack
  is +1.29 (TNS 0), from the completion valid to PRDATA, short of the
  1.5 ns that placement and wiring are expected to take. The completion
  head and ``soft_reset_busy_i`` paths have +1.38 to +1.40, and every other
  path has at least +1.5.
* ``ovf_axi_mgr``, first layout: global route finished with slow setup
  -1.453 (total -156.3), slow hold +0.709, fast setup +0.715 and fast hold
  +0.197, 9,348 instances. The failing paths ran from a frame control's read
  request (``rd_req_i``) through the 4 KB split and the arbiter to the copy
  of the check slot that the partition guard loads (``rd_chk_next_addr_o``),
  which was combinational in the manager, so they had 20% of the period
  here. Detailed route was at 20% of its first iteration when it was
  stopped. The manager now registers the arbiter's pick and the split
  address, and the next check slot contents leave from those flops. Only a
  few gates remain between the request valids or the AR and AW readies and
  the outputs. Timed after floorplan with ``syn/unit.sdc``, before
  placement, the worst slow setup slack is +1.685, from the request valids
  to ``rd_chk_next_valid_o`` and ``wr_chk_next_valid_o``. The pick
  registers add about 12% to the unit's area after synthesis. The unit has
  not been laid out again.
* ``ovf_client_queue`` passes, but only with 4,601 hold buffers in 14,272
  cells, because nearly every storage flop loads straight from a unit input.
  Hold repair needed more buffers than the resizer's default cap of 20% more
  instances, which ``syn/repair_cap.tcl`` raises for every unit.
* ``ovf_det_store``: the first run stopped in the incremental global route
  after the repair on global route parasitics, with an internal router error
  (GRT-0183, heap underflow in the 3D maze route) and no overflow. The
  second run, without that repair, was stopped in global route. Clock tree
  synthesis had inserted 3,516 hold buffers. After clock tree synthesis the
  worst slow setup slack was -0.181 ns with 176 failing endpoints, all on
  ``stored_o`` and ``fences_o``, which were then combinational from
  ``run_buffer_i``. They now leave from registers, and the unit has not been
  laid out again.
* ``ovf_mx_engine``, with its lanes as hard blocks, was run once to
  detailed placement from the abstract of a placed lane, not of a finished
  one. Setup failed at -3.885 at the slow corner after placement (-1.542
  before it) on paths from ``gate_done_i`` through the sequencer to
  ``fin_valid_o``, ``batch_ack_o``, ``step_done_o``, ``meas_valid_o``,
  ``trk_valid_o`` and the lanes' ``issue_i``. They were combinational from
  the port, so ``syn/unit.sdc`` left them 60% of the period or less, as for
  any unit input, and 20% to an output. Every path from a flop or a lane
  met by +0.140 or more. The engine now registers ``gate_done_i`` and
  ``gate_rsp_i`` before any use, and a path query on a generic Yosys
  netlist of the engine, with the lanes as black boxes, finds no path from
  either port to an output or a lane input. The engine has not been laid
  out again. The lanes of this layout are all one block (Index 7, 48
  registers), so it checks floorplan, power and timing but is not the
  engine's function, which needs one block for each distinct lane. The
  lane's new pin edge and power grid were run only to placement too.
* ``ovf_lane`` and ``ovf_part_guard`` were laid out a sixth time from the
  same RTL and constraints as the fifth runs below. They reached detailed
  route again with slow setup +0.179 and +0.061 and fast hold +0.203 and
  +0.202 after global route, and were stopped after 106 and 113 minutes of
  its first iteration (40% with 16,554 violations and 90% with 11,119).

* ``ovf_lane``, fifth run, from the tracker RTL and constraints of commit
  0a6f97e (port delays counted from a clock pin of the unit's own tree, pins
  on two layers of each edge): global route finished with slow setup
  +0.502, slow hold +0.711, fast setup +4.498 and fast hold +0.200, no
  failing endpoint, 24,226 instances of which 2,999 are hold buffers. Detailed
  route was at 60% of its first iteration with 8,015 violations after 54
  minutes when the release was cut. The fourth run, with ports timed from
  the ideal clock edge, had +0.799, +0.770, +4.593 and +0.200 after global
  route with 3,372 hold buffers, and was also stopped in detailed route. The
  first run failed in the incremental global route (GRT-0116), the second
  failed the bus read path through the unit by -0.64 ns.
* ``ovf_part_guard``, fifth run, same constraints, with hold repaired to
  the common 0.2 ns margin again: global route finished with slow setup
  +0.271, slow hold +0.687, fast setup +1.510 and fast hold +0.199, 14,039
  instances of which 1,975 are hold buffers. Detailed route was at 80% of
  its first iteration with 10,426 violations after an hour when the release
  was cut. The fourth run repaired to 0.05 ns (625 hold buffers, fast hold
  +0.049). The second run failed in clock tree synthesis, because hold
  repair to 0.2 ns reached the flow's limit of delay cells with ports timed
  from the ideal clock edge.
* ``ovf_gate_match``, second run, before this release's free-slot search:
  after clock tree synthesis slow setup -1.015 (total -18.4), slow hold
  -0.959 (total -20.8), fast setup +3.952 and fast hold -0.783 (total
  -91.6), 82,753 instances. The worst setup path ran from
  ``slot_reset_slot_i`` through the free-slot encoder. The search is now
  registered per group of 32 with the group picked from flops, and the
  unit may be laid out at fewer tracks from the same configuration, but it
  was not laid out again.
* ``ovf_track_mgr``, third run, of the RTL before the partition check was
  made per source: after clock tree synthesis slow setup -1.626 (total
  -256.4), slow hold -0.539, fast setup +0.314 and fast hold -0.265, both
  hold figures from one endpoint. Global route then left over 1,800
  overflows after 10 extra iterations, in the upper logic band at the
  corners of the top output buffer macros and over them. The failing setup
  paths ran from the engine and gate requests through the arbitration and
  the partition check to the enables of the write buffer, the macro enables
  and ``acc_ok_q``. The netlist left 3.2 ns on these paths and placement took
  about 4.6 ns of it, mostly in the wire from the request pins on the bottom
  edge to the check in the upper band and in the enable tree, which spans
  both bands. Launch and capture latencies differed by less than 0.2 ns.
  The check is now made for each source and client beside the arbitration,
  and the buffer's wide fields load without it. With the same commands at
  global placement, before any repair, the worst macro enable went from
  -3.17 to -1.22 ns and the write buffer from -2.90 to +0.19. The worst
  endpoint there is now ``slot_valid_o``, from ``frame_ctx_i`` through the
  finish phase (-1.50). The unit was not taken past global placement since.
* The hold failure of that run is at ``A_DIN[43]`` of one track macro,
  driven by its write buffer flop beside it with no cell between. The
  macro's hold time (0.28 ns at the fast corner) and the clock uncertainty
  exceed the clock to Q. Hold repair backs out a buffer that lowers the
  worst setup slack while that slack is negative, or that slows the
  driver's edge, and kept none on this pin.
* Detailed route is the long stage here: 68 minutes for the 6,713 cells of
  ``ovf_sched`` and more than an hour, unfinished, for the first iteration
  of ``ovf_lane`` and ``ovf_part_guard``, on a machine shared with
  synthesis and simulation.

Weaknesses
----------

* The range marks that keep GATE within its budget behind a fence take 32
  SRAM macros of 64x64 bits in the full build (8 for each client, both
  detection buffers in one set), about 1.6 mm². A mark for every fourth
  range instead of every second would halve that again, but one window
  position then took 91 cycles against the budget of 90, so the step start
  would have to lose one more cycle. Marks cut to the upper 16 bits of the
  range would also halve it without moving a scan's start past a candidate,
  but a scan could then start up to a block early and read up to 30 more
  detections, one cycle each.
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
* The birth slot search of the track manager serves one client a cycle,
  lowest first, so a client's free slot can lag about three cycles behind
  while lower clients wait too, and the frame control reads it without a
  freshness check. Births of one client are at least 46 cycles apart and a
  slot is only taken by its own client's births, so a stale slot is one
  that was free a few cycles earlier. This was argued from the RTL, not
  tested, and ``a_birth_into_free`` would catch a wrong slot in simulation.
* The birth candidate search registers the stored count beside its group
  results, so every result answers the held bits and the count of one cycle,
  two cycles later. The count itself comes from the detection store's
  registered copy, one cycle behind the buffer. After a client clear the
  search can therefore still name a detection of the cleared store for three
  cycles. Frame control starts no BIRTH step that soon after a clear, which
  was read in the RTL and is not checked by an assertion. The search's
  assertions and its unit test at 256, 280, 300 and 1,000 detections check
  every result, with the count rising and cleared during searches.
* With a track count that the client count does not divide, the reset
  partitions of the RTL and the model give every client ``Tracks / Clients``
  slots, rounded down, so that the last slots belong to no client until
  software commits a partition. In the build of 3 clients and 100 tracks,
  client 2 owns slots 66 to 98 and slot 99 is unused (``ends_odd_full``
  reads this back). The specification's formula, with the product taken
  first, would give client 2 slots 66 to 99, so its wording should say
  which is meant.
* The synthesized design is about four times the 150,000 cells that the plan
  expected (632,537), mostly in the matrix engine and in the frame control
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
* Rescans of truncated candidate lists run at the top level in three scenes
  of ``make test-assoc`` on the default build (``assoc_rescan_ladder``,
  ``assoc_rescan_ties`` and ``assoc_rescan_two_clients``). They are checked
  against the model and against the number of rescans that the
  specification gives. No frame is ended early or soft-reset while a rescan
  is pending, and no rescan runs on a smaller build.
* One top-level build whose detection count is not a multiple of 32 is
  simulated: the testbench build of 3 clients, 100 tracks and 300
  detections, in the scenes ``ends_odd_full``, ``ends_odd_windows`` and
  ``ends_odd_births`` of ``make test-ends``, and linted and elaborated as
  ``ovf_build_odd``. The other sizes run in unit tests only. The birth
  search unit test (``make test-unit``) is built at 256, 280, 300 and 1,000
  detections, and the detection store and gate unit tests (design review
  SC-1) at 256 (``make test-gatetrack``) and at 300 and 1,000 (``make
  test-gatetrack-sizes``). At every size the store and gate
  tests load a list of the full detection count, so the last block of 32 is
  partial except at 256, and the gate test places windows in that block and
  then births every unmatched detection up to the last one. Only a build of
  256 detections keeps its mark rows in flops (8 rows of 512 bits for each
  buffer). Larger builds put the rows of both buffers in one RAM of macros,
  which these unit builds replace with the behavioural RAM model.
* ``make synth-min`` and ``make gl`` were not run on the RTL of this
  release. Their last passing run was on the netlist of commit e2fc96c,
  before the changes to the frame control's reads, the output record
  writer and the soft reset clear. The full-size ``make synth`` of this
  release was run (commit 1f6b701, without the soft reset clear change).
* The gate-level checks (``make gl``) run on the smallest build only. The
  harness drives one client and one short scene, and it runs without the
  cell timing (``-gno-specify``).

Verification gaps
-----------------

* A read, record or step request that a client withdraws when its frame
  ends is checked by assertions on the client side only (``ovf_frame_rd``,
  ``ovf_track_out`` and ``ovf_frame_run``, and the read proof ``make
  prove-rd``). The checks in the AXI manager and in the scheduler that a
  waiting request is held now accept a request that disappears, so they
  would no longer see a client that drops a request without cause. The
  writer of the output records has no proof, because the track proof stubs
  it.
* Yosys with ``read_slang`` types a bit-select or part-select of a value of
  a signed named type (a signed typedef, or a struct field of one) as
  signed and sign-extends it in a wider context, although such a select is
  unsigned in SystemVerilog. The RTL zero-extends each such select with a
  concatenation. ``make test-rdp-netlist`` simulates the netlists of the
  FFT butterfly and the twiddle multiplier against their RTL. The other
  units are checked against this hazard by a scan of the elaborated
  selects, which is not part of the flow, and by no netlist simulation.
* The association one-to-one proofs (``make prove-assoc`` and
  ``prove-assoc4``) let another client start a pass or be cleared in any cycle
  of an ASSOC step, and assume this only of the step's own client, whose frame
  control does both between its steps. They also assume that no step start and
  no list arrives in the first cycle after reset, before the unit has copied
  the partitions. They run at two and at four clients with fixed partitions of
  two slots each, four stored detections and candidate distances below 8 (raw
  binary32 bits), so they say nothing about larger partitions or detection
  counts, or about a partition commit.
* The track check proof (``make prove-track``) runs at two clients of eight
  slots, with the track memory and the output buffer as stubs and the
  partitions free. A write is therefore checked against its client's range
  in the cycle it is taken, not in the later cycle in which the write buffer
  stores it. The engine waits at most 20 cycles for the port in every case.
  The gate unit's bound of 56 cycles holds only while the engine requests
  for at most two cycles in a row and starts a finish after at least two
  idle cycles of the finish phase, and the finish phase's own accesses have
  no bound.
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

Range-Doppler engine
--------------------

The engine's features are all in the RTL and every scene of ``make
test-rdp`` passes on the three builds, with no listed failure. No data
corruption or hang is known. Its closure work is not yet done: coverage of
its RTL, its layout and the gate-level checks.

* The engine misses the plan's size of under 100,000 cells beside its
  macros. ``make synth-rdp`` of the default build (commit 1f6b701) gives
  234,442 cells beside 45 macros, after a first run at 285,030 that kept the
  FFT's smaller delay lines and the Doppler window table in flops. The window
  and FFT take 76,186 cells (about 49,400 of them in the four twiddle
  multipliers at commit a73ee77), the CFAR 72,575, the sequencer 32,686 and the AXI manager
  30,482, whose three write-stream FIFOs of 32 beats stay in flops. A
  complex multiply of three real products instead of four would save about
  9,000 cells with bit-identical results and is not made.
* 35 of the 45 SRAM macros of the default build are half used or less: the
  26 banks of the CFAR row ring (128 of 256 words each, one bank per ring
  row), the two macros of the AXI read buffer (128 of 256 beats), the five
  of the CFAR column sums and the FFT delay lines of 64 and 128 samples,
  which still take less area than the same lines in flops. Two ring rows a bank would halve the ring's
  macros, with a bank schedule that is not yet designed.
* A pass ends when the FFT has put out its last vector, every write segment
  of the pass has been issued and answered, and every unit's idle flag has
  held for four cycles. The idle flags are registered at different depths,
  so the four cycles stand in for an exact count of what is in flight. For
  every frame that writes a buffer the write responses already make the end
  exact. Only a Doppler pass that writes nothing relies on the idle flags
  alone.
* Before clock tree synthesis, hold at the slow corner with ideal clocks is
  -0.896 ns on 2,618 endpoints, worst on the AXI read data that go from the
  port straight to the read buffer macro. This is not part of the timing
  before placement, and the fast corner was not checked.
* On the shipped builds both queue depths are 4, so the completion
  reservation refuses a push before the descriptor queue can fill. The
  scene ``queues_full`` fills the descriptor queue to three frames behind
  the running one.
* The register access after a soft reset lands in the first or second cycle
  after it ends, because the testbench sees the end through STATUS reads
  over APB, which take two cycles each (scene ``soft_reset_phases``).
