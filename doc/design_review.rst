Design review
=============

The architecture plan was reviewed before the RTL was written by reviewers who
worked concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and the cycle budgets. Each row
below is a fault that was shown with a failing case, the change made to the
plan, and the test or run that covers it. A second reading of the plan added
rows R2-1 to R2-5, and the review of the change to deferred acceptance over
candidate lists with two detection buffers per client added the DA rows.

.. list-table::
   :header-rows: 1
   :widths: 8 32 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-1
     - Track A gates d1 (d^2 = 1) and d2 (2), track B gates only d2 (3). A
       rule of "each detection keeps its nearest track" leaves d2 marked as
       A's, so B misses and d2 is neither matched nor born.
     - high
     - Greedy matching in increasing (d^2, slot, detection index), now
       computed by deferred acceptance over candidate lists (first by rounds
       of GATE and PICK, replaced after R2-1). Every unmatched detection is a
       birth candidate.
     - ``test-e2e`` scenario ``dr1_greedy`` and the gate unit test; the
       ``clutter`` and ``dr5_order_and_wall`` scenes compared pair by pair
       with the model.
   * - DR-2
     - With velocity relative to the sensor in the state, a stationary target
       seen from a moving ego is predicted with the ego motion twice and fails
       its gate every frame.
     - high
     - Velocity over ground in the state; the descriptor carries the ego
       velocity, which MODEL takes out of the radial velocity and a birth puts
       back.
     - ``test-e2e`` scenario ``turning_ego``.
   * - DR-3
     - A track flagged below r_min (or not positive definite) still gates and
       takes a detection from a second track, which then misses.
     - medium
     - Flagged tracks take no part in association.
     - ``test-e2e`` scenarios ``dr3_flagged_track``, ``minimum_range`` and
       ``npd_zero_covariance``.
   * - DR-4
     - A frame ended with reads outstanding; the next descriptor read of the
       same client (same AXI ID) takes stale detection beats as its
       descriptor.
     - high
     - A per-client FIFO with one entry per read burst steers every R beat;
       beats of an ended frame are dropped and the error completion waits for
       them.
     - ``test-frame`` drop case; ``test-multi`` scene ``dr4_budget_load``
       (a budget stop in mid-LOAD followed by a valid frame). A partition
       fault cannot be provoked in mid-LOAD because CHECK tests every
       address against the window first. With two buffers, ``test-buffers``
       scene ``stale_beats`` ends a frame in mid-LOAD with the next two
       frames queued.
   * - DR-5
     - Range bins with linked lists: 1,024 detections in one bin make every
       scan walk the bin, far past the frame-time target.
     - high
     - Sorted lists, rejection of out-of-order detections, and a fence table
       of every 32nd range, so a scan reads at most 32 entries beyond its
       candidates.
     - ``test-gatetrack`` fence and wall cases; ``test-e2e`` scenario
       ``dr5_order_and_wall``; ``make perf`` scene ``perf_clustered``.
   * - DR-6
     - A window whose lower edge is below zero maps to a wrong bin, and a
       detection inside the gate is never tested.
     - medium
     - Window starts come from the fence comparison; a negative lower edge
       starts at the first entry.
     - ``test-gatetrack`` negative lower edge; ``test-e2e`` scenario
       ``dr6_wide_window``.
   * - DR-7
     - After a repartition, a birth in a slot of another client keeps that
       client's age and miss counters.
     - medium
     - A birth writes every word of its record; an assertion checks that no
       record word is read before it is written since the birth.
     - ``test-e2e`` scenario ``dr7_repartition``; ``test-multi`` scene
       ``repartition``; assertion in the track manager.
   * - DR-8
     - A soft reset that clears the queues loses the completions of the frame
       in flight and the queued descriptors, and refusing R beats during the
       drain stalls the shared R channel.
     - medium
     - Aborted completions for the frame in flight and every queued
       descriptor; earlier completions kept; RREADY and BREADY stay high.
     - ``test-multi`` scenes ``dr8_soft_reset`` and ``resets``;
       ``test-buffers`` scenes ``soft_reset_next_load_alone`` and
       ``soft_reset_next_load_crowd`` (reset during the next frame's LOAD).
   * - DR-9
     - Wide windows make GATE steps of about 1,000 cycles, and the weight-4
       client falls 6 points below its share.
     - high
     - A GATE step stops at 32 candidates and continues from a cursor kept in
       the track scratch.
     - ``test-fairshare`` scene ``fair_wide``; ``test-multi`` scene
       ``iso_wide``.
   * - DR-10
     - Residuals carried over the 32-bit broadcast bus put GATE at about 160
       cycles against 100 planned.
     - medium
     - A three-word residual latch in each lane and a distance wire from each
       lane to the gate unit.
     - ``make steps`` and ``make test-perf``. With the range marks a GATE
       step of 32 candidates takes at most 87 cycles in the step logs of
       ``make test-perf``, windows that start just past a fence included
       (scenes ``fence_windows`` and ``fence_births``), against a budget of
       90.
   * - DR-11
     - The weight-4 client's frame boundary (drain, completion, fetch, check)
       and the loss of its deficit put it 6 to 7 points off its share.
     - medium
     - The next descriptor is fetched and checked during the current frame,
       the drain overlaps the next frame, and the deficit is kept while the
       client is backlogged.
     - ``test-fairshare`` scenes ``fair_normal`` and ``fair_wide``.
   * - DR-12
     - With 40-cycle function calls the serial Cholesky factor alone takes 142
       cycles, so PREDICT exceeds 240.
     - medium
     - Call latencies are part of the plan: RSQRT and RECIP at most 16 cycles,
       MODEL at most 48 and issued beside the covariance prediction.
     - ``test-meas`` reports the latencies; ``make steps`` reports PREDICT.
   * - R2-1
     - Tracks with nearly equal predictions rank the same detections in the
       same order. In groups of 8 tracks over 32 shared detections only one
       pair matches per round, and each loser rescans its window, so a legal
       frame takes about 251,000 cycles (558,000 with groups of 32).
     - high
     - Fixed. The rounds are replaced by deferred acceptance over sorted
       candidate lists of up to 32 pairs per track, built by one GATE pass,
       so a track scans its window once and every proposal moves one list
       pointer. The groups of 8 take 155,181 cycles and the groups of 32
       161,015 (``make test-perf``).
     - ``test-perf`` scenes ``contend_32x8`` and ``contend_8x32``.
   * - R2-2
     - With one detection buffer per client, a client with few tracks cannot
       load its next list until its BIRTH pass ends, so it idles for about
       3,000 cycles per frame and gets 35% of the engine at weight 4 of 8.
     - medium
     - Fixed. Each client has two detection buffers with their own fence
       tables, and the next frame's list loads into the buffer that the
       running frame does not use (DA-1, DA-4).
     - ``test-fairshare`` scenes ``fair_small_partition`` (an expected
       failure in the windows before the client's first completion only, see
       the known issues) and
       ``fair_small_partition_backlogged``.
   * - R2-3
     - Parameters copied at CHECK depend on how long other clients delay the
       descriptor read, so one software sequence can give different tracks.
     - high
     - The parameters are copied into the queue entry when the push is
       accepted and used until the frame ends.
     - ``test-host`` case ``params_copy``; ``test-multi`` scene
       ``param_copy``; ``test-review`` scene ``param_copy_late``.
   * - R2-4
     - Nothing said what happens to records past the output capacity; they
       could overwrite memory beyond the buffer inside the client's window.
     - medium
     - No record is written at or past the capacity; tracks and births go on,
       and the completion carries the full count and an overflow flag.
     - ``test-e2e`` scenario ``capacity_limits``; ``test-review`` scene
       ``capacity_review``.
   * - R2-5
     - Clearing the enable left the fate of queued descriptors open, and a
       commit could overtake them.
     - medium
     - Clearing the enable only refuses pushes; accepted descriptors run. A
       commit is refused while the client has a descriptor queued.
     - ``test-review`` scene ``disable_queued``; ``test-host`` case
       ``commit``.
   * - DA-1
     - Frame n (budget 200,000, capacity 512, R_MAX 150 m) ends its LOAD and
       frame n+1 (budget 20,000, capacity 64, R_MAX 250 m) is checked into the
       same context. Overwritten, frame n ends with a budget error and writes
       into the buffer of n+1. Kept, n+1 rejects its detections beyond 150 m.
       When the switch happens depends on AXI latency, so the output changes
       beside other clients.
     - high
     - Two frame contexts per client, the running one and the next one. FETCH,
       CHECK and LOAD of the next frame use only the next context, which is
       promoted at SETUP.
     - ``test-buffers`` pair ``da1_back_to_back``, alone and beside three
       flooders, against the model and bit-identical between the two runs.
       Consecutive frames differ in BUDGET, OUT_CAP, R_MIN, R_MAX and GAMMA,
       one frame with a budget below its track count follows a running frame,
       and three lists answer SLVERR on their last detection once the frame
       before them has completed, which the model does not see, so a list
       that was not read during that frame fails the comparison.
   * - DA-2
     - Holder entries carried a frame tag. Software may repeat tags and an
       internal count wraps, so frame n can leave detection 12 held by slot
       40 at d^2 0.5 and, in frame n+1, slot 41 passes only with detection 12
       at 2.0. The stale entry wins, slot 41 misses and detection 12 is also
       born.
     - high
     - No tag. A holder entry counts only while the detection's held bit is
       set, and the held bits of a client, kept in flops, are cleared in one
       cycle when its GATE pass starts.
     - ``test-assoc`` scene ``da2_held_then_contested``: detection 12 held
       by slot 40 in one frame, taken by slot 41 at a larger distance in the
       next and handed back in the third, each against the model.
   * - DA-3
     - The worst target frame was budgeted at 175,000 cycles. Every track
       can still hit after thousands of refused proposals, and hit tentative
       tracks deleted at age N free their slots for 512 births, which puts
       the frame near 196,000 cycles on the step budgets. GATE at 111 cycles
       or BIRTH at 61 alone passes 200,000.
     - high
     - The frame-time bound of the specification (Frame time) counts 8,192
       proposals in 129 ASSOC steps and 512 births, at the largest step of
       each kind in the step logs of ``make test-perf``. It comes to 174,283
       cycles with GATE at 91 cycles from one start to the next, ASSOC at 168
       a step of 64 proposals (2.53 a proposal) and BIRTH at 50 a birth, so
       every kind is within its budget. GATE reached its budget through the
       range marks, ASSOC through its start at the engine accept and BIRTH by
       starting beside the drain of the last record. Every track can hit
       after at most 7,696 proposals, and the largest such frame built holds
       6,912 (see the specification for why).
     - ``test-perf`` scenes ``ring_hits`` (every track hit after 6,912
       proposals, 153,140 cycles), ``ring_births`` (the same with 512
       births, 163,892 cycles), ``chain_hits`` and ``chain_births`` (6,016
       proposals, 162,136 cycles with 512 births), ``fence_windows`` and
       ``fence_births`` (every GATE step 32 candidates just past a fence,
       141,912 and 152,620 cycles), ``shared_window`` (7,696 proposals, 32 hits) and the
       contending, spread and clustered frames, each against 200,000 cycles.
       ``make steps`` and ``make test-perf`` check every step against its
       budget.
   * - DA-4
     - A weight-4 client with a 2-slot partition and 1,024 detections per
       frame needs about 1,480 engine cycles a frame but reads 2,048 beats
       between frames, so it can use about 25% of the engine against its 50%.
     - medium
     - The specification defines a backlogged client and states that a
       client bounded by its reads cannot reach its share. The second buffer
       keeps a client with 6 slots and 1,024 detections backlogged.
     - ``test-fairshare`` scenes ``fair_normal``, ``fair_wide``,
       ``fair_small_partition`` and ``fair_small_partition_backlogged``
       (weights 4:2:1:1, every 20,000-cycle window within five points). The
       windows of ``fair_small_partition`` start at the first push, so they
       include the first LOAD of the 6-slot client, which has no track to
       read it behind. The second scene starts the other clients once that
       client has completed two frames.
   * - DA-5
     - Frame n+1's list ends outside the window and its last burst is refused
       about 6,000 cycles into its LOAD. Alone, frame n has completed by then.
       Beside three busy clients it is still in UPDATE, fails and loses its
       tracks, so the output is not bit-identical.
     - high
     - The read-burst FIFO tags every read error and refusal of a LOAD with
       its frame. The error is kept in that frame's context and acted on only
       when that frame runs.
     - ``test-buffers`` pair ``da5_next_load_error``: SLVERR on the last and
       on the first detection and DECERR in mid-list of the next frame's
       list while the current frame runs its passes, alone and beside three
       flooders, against the model and bit-identical. The refused burst is
       covered by ``test-frame``, because CHECK tests the whole list against
       the window and the guard never refuses it at the top level.

Review of the step cost changes
-------------------------------

The range marks of GATE, the ASSOC step start at the engine accept and the
BIRTH start beside the finish drain were given with the requirements to one
reviewer who had no part in them. The review read the RTL and the documents
only. Nothing was built or simulated for it.

.. list-table::
   :header-rows: 1
   :widths: 8 32 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - SC-1
     - The mark RAM has ``Detections / 32`` rows, rounded down, but the
       specification allows any ``Detections`` from 256 to 1024. With 300,
       the store has 9 rows while detections 288 to 299 form a tenth block.
       Their marks go to row 9, which the behavioural array does not have
       (``a_addr_range`` fires and the write is lost). A window whose lower
       edge lies above detection 288 picks block 9 (``a_mark_block_in_range``
       fires), the marks read X and the first read address of the scan is
       X. Expected are the candidates of that window, as with 256 or 1024.
       With 1000 the same happens to block 31. In builds of 258 to 287 the
       8 rows are flops and the row index wraps, so block 8 overwrites the
       marks of block 0. Windows in block 0 then start one detection after
       the fence and read up to 30 detections below the edge, the cost that
       the marks were added to remove. ``a_unused_fences`` fails for the same
       builds, because fence ``Detections / 32`` is written.
     - medium
     - Fixed. The store sizes its fences and mark rows by
       ``(Detections + 31) / 32``.
     - ``make test-ends`` on a top-level build of 3 clients, 100 tracks and
       300 detections with assertions on: full lists, lists of 288, 289 and
       299, windows in block 0, across fences, ending at detection 287 and
       in the last partial block up to the last detection
       (``ends_odd_full``, ``ends_odd_windows``). ``make test-gatetrack``
       runs the store and gate unit tests at 256 detections and ``make
       test-gatetrack-sizes`` at 300 and 1000, each with a full list,
       windows in the last block, across
       its fence, on the last detection and above the list, and a birth of
       every unmatched detection.
   * - SC-2
     - The birth search of the matching unit (``ovf_gate_birth``) splits the
       held bits into ``Detections / 32`` groups, rounded down. With 300
       detections, stored detections 288 to 299 are never a birth candidate,
       so a detection there that no track takes starts no track. Expected is
       the lowest stored detection without a holder. It shows only when
       every lower stored detection is held, which the build of 3 clients
       and 100 tracks cannot reach (in ``ends_odd_births`` the rejected
       detections are not stored, so its 12 targets sit in store entries 0
       to 11).
       Found from a Verilator warning on that build (bits 299 to 288 unused).
     - medium
     - Fixed. The search pads the held bits to ``(Detections + 31) / 32``
       groups of 32.
     - ``tb_gate_birth`` in ``make test-unit``, built at 300 and 256
       detections, with a directed case of every detection below 299 held.
       It failed on the old search (2,175 errors) and passes on the fix.
       Builds at 280 and 1000 detections were added later and pass.
       ``make lint`` and ``make elab`` now also read the 3/100/300 build
       (``ovf_build_odd``).

The other cases worked through showed no fault. For the marks: a load
writing the other buffer while a scan reads marks, marks left from a longer
list, stored counts that are odd or not a multiple of 32, windows below the
first fence or past the last, NaN and infinite edges, equal ranges at the
edge, rescans and continuation steps, and the two cycles from the window row
to the registered marks against the scan start. For ASSOC: the accept of an
ASSOC step one and two cycles after the end of an ASSOC, a GATE or a PREDICT
step, the empty step, the resume state at the accept, a pass start or soft
reset in the accept cycle, and a list write of another client in flight at
the grant, which is held for at most 8 cycles and charged to no client. For
BIRTH: a BIRTH of the same or another client beside an UPDATE or BIRTH drain
(no shared slot, engine first on the port, 17 drain cycles against a step of
about 66 cycles), the record places, and a soft reset of the drained client.

Review of the range-Doppler engine plan
---------------------------------------

The plan of the range-Doppler engine was given with the requirements to one
reviewer who had no part in it, covering ordinary operation, limits, errors
and mode changes, and the budgets, by reading and arithmetic only. The
reviewer found that the stated frame fits its 1,150,000 cycles with about
100,000 to spare and that the tile reads keep up at a mean latency of 40.
The four faults below were fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 8 32 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RD-1
     - C = 16, A = 2, Doppler cube and power map written: a tile needs 0.75
       write beats a cycle. After a run of WREADY-low cycles the manager has
       issued the AW of the next Doppler-cube burst ahead of tile 0's last
       power-map burst. W must carry the Doppler-cube beats first, they wait
       for the FFT, the FFT waits for the row set, and the row set waits for
       the power-map beats queued behind them. Nothing ends it but a soft
       reset. A full record FIFO closes the same loop.
     - high
     - An AW is loaded only when all of its W beats are held in its
       stream's FIFO, and the W beats of a loaded AW never wait on the
       datapath. The bus budget counts the power map's 0.5/A beats a cycle.
     - Assertion ``a_aw_beats_held`` of ``ovf_rdp_axi_wr``. ``make
       test-rdp`` scene ``rd1`` (C = 16, A = 2, cube and map written, long
       WREADY-low runs) on all three builds. ``make test-rdp-axi`` with
       100 to 500 cycle WREADY-low runs and, on odd seeds, a memory that
       holds AWREADY until WVALID.
   * - RD-2
     - A column walk over a tile of 8 CUT rows puts out (r0..r7, d) before
       d+1, so with capacity 1 and detections at (3,9) and (4,2) it keeps
       (4,2), not the raster-order (3,9). It also holds 2W+8 ring rows until
       the tile's last column, so the next tile waits. At N = 256, C = 128,
       R = 256, A = 2 the Doppler pass alone takes about 131,000 of its
       164,000 cycles. The Doppler noise estimates, formed when a row enters
       the ring, have nowhere to live until the range test reaches the row.
     - high
     - The CFAR walks the map in raster order, runs the Doppler window on
       the CUT row as it walks it, keeps running column sums of both range
       windows, and frees one ring row per CUT row. Frames of one to three
       channels are bound by the CFAR, and the specification gives their
       time.
     - ``make test-rdp-cfar`` compares records in raster order with the
       model and measures cycles per cell. ``make test-rdp`` scene
       ``cfar_capacity`` (capacity 1 and 0). ``make test-rdp-perf``: the
       frame-time target with the CFAR on (``perf_main``, A = 16, and the
       A = 4 size ends) and the CFAR-bound frame at A = 1
       (``perf_cfar_bound``) against the specification's figure.
   * - RD-3
     - Td = 16, 32 training cells summing to 639, threshold factor 3.0: a
       shifted average gives 19 and a threshold of 57, float64 gives 19.97
       and 59.9, so a cell of 58 is a detection in hardware only, 3% from
       the threshold against the 0.1% allowance.
     - medium
     - Each test compares the whole training sum, ``x * n * 256 >= alpha *
       S``. Only the noise estimate written in the record is shifted.
     - ``make test-rdp-cfar``: every map is also decided by a float64 CFAR,
       and any difference away from 0.1% of a threshold fails. Low-level
       noise maps with every mode and training length are among the maps.
   * - RD-4
     - Ns = 1: every bin of a chirp's FFT holds the same value, so every cell
       of a power-map column is equal and the range test passes every row or
       none. At Ns = 2, N = 1,024 the main lobe spans about 512 bins and the
       training cells sit on the target. The scene target cannot be met
       there.
     - medium
     - The scene target holds for Ns at least N/2 and Nc at least C/2. The
       small ends are checked bit for bit against the model.
     - ``make test-rdp`` scenes ``targets_small`` and ``targets_large``
       (Ns at N/2 and N, Nc at C/2 and C, every target found within one
       bin, frames whose main lobe reaches the training cells checked bit
       for bit only) and ``rd4_ends`` (Ns = 1 and Nc = 1, records included,
       bit for bit), on all three builds.
