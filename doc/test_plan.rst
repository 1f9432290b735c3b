Test plan
=========

Every feature of the interface specification is checked by a self-checking
test. Expected values come from the float64 reference model, from softfloat
or from a word model of the testbench, never from the design. Where a test
cannot show by its result alone that a case really happened inside the
block, a cover point of the top-level testbench records it.

Random initial state
--------------------

Every simulator of ``make test`` is built with ``--x-initial unique`` and
``--x-assign unique``, and every run passes ``+verilator+rand+reset+2`` and
the fixed seed that the make fragment of its suite names. Verilator writes
the simulator as ``<name>.bin``, and ``<name>`` is a short script that adds
these arguments, so that the runs started by make and by the scenario
runners are treated alike. A test that passes only from zero initial state
is a failure.

Coverage
--------

The same simulators count line, branch and user coverage, and every run
writes its own data file beside its simulator. ``make coverage`` runs
``make test`` and then merges and reports the data of those runs, so no test
is simulated twice. When both are goals of one make call, the suites run
once. The report fails when:

* fewer than 90% of the RTL's lines or branches are hit;
* a cover point of the tables below is not hit;
* an entry of ``dv/coverage/exclusions.txt`` matches nothing;
* a source file differs from the one a simulator was built from, a
  simulator wrote no data, or a core module has no data.

Every exclusion and its reason is in ``dv/coverage/exclusions.txt``. The
cover points are in ``dv/tb/ovf_tb_cover.sv``, which the top-level testbench
instantiates. They watch the block's ports and a few signals of the frame
control and the engine. A covergroup bin is named in the tables as
``group.cross`` or ``group.coverpoint``, and a ``cover property`` by its
label.

Last run
--------

``.ci/run`` was run on a clean clone on an 8-core machine. Every suite of
``make test`` passed from random initial state, with the one listed failure
``fair_small_partition``, and the whole run of lint, elaboration, tests,
coverage, proofs and mutants took 19 minutes 48 seconds. The coverage report
took 4 seconds.

========================== ============ =======
Measure                    Result       Target
========================== ============ =======
RTL lines                  98.3%        90%
RTL branches               96.8%        90%
cover points hit           128 of 133   all
========================== ============ =======

The five cover points not hit are the PART_FAULT bins, which are excluded
(see below).

Two earlier faults of the cover points were fixed before this run. The
azimuth points read binary32 words through ``$bitstoshortreal``, which
Verilator takes as a binary64 pattern, so the step was always near zero, and
in the ``azimuth_wrap`` scene each track's prediction crossed pi in the same
frame as its detections, so no residual was wrapped. A third target now
stands on the negative x axis. The descriptor read error was counted only
when the error came on the first beat, although the scenes place it on the
second.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests
     - Cover points
   * - Register map, reset values, decode and PSLVERR cases, privilege
     - ``test-host`` ``reset_values``, ``decode``, ``privilege``,
       ``params``; ``tb_apb_regs``
     -
   * - Descriptor push with its parameter copy, refused pushes
     - ``test-host`` ``push_refuse``, ``params_copy``; ``test-multi``
       ``queue_limits``, ``param_copy``; ``test-review`` ``param_copy_late``,
       ``disable_queued``; ``tb_client_queue``
     - ``refuse_cg.cp_cause`` (disabled, soft reset, queue full,
       reservation)
   * - Descriptor queue and completion queue full
     - ``test-host`` ``push_refuse``; ``test-multi`` ``queue_limits``
     - ``c_desc_queue_full``, ``c_compl_queue_full``
   * - Completion entries, IRQ_STATUS, IRQ_ENABLE and ``irq_o``
     - ``test-host`` ``irq_flow``; every top-level scenario
     -
   * - Commit of a staged partition and its refusals
     - ``test-host`` ``commit``; ``test-multi`` ``repartition``
     -
   * - Frame processing against the model, all phases
     - ``test-e2e`` (17 scenarios); ``test-ends``
     -
   * - Detection validation and list order
     - ``test-e2e`` ``dr5_order_and_wall``, ``clutter``; ``tb_det_store``
       (256, 300 and 1,000 detections)
     - ``error_cg.client_error`` rejected
   * - Filter arithmetic, FMA lanes and microcode
     - ``test-fma`` (softfloat, bit exact); ``test-engine``; ``test-e2e``
     -
   * - Range, azimuth, radial velocity and Jacobian within their ulp bounds
     - ``test-meas``
     -
   * - Gating and greedy one-to-one association
     - ``test-e2e`` ``dr1_greedy``, ``dr6_wide_window``, ``clutter``;
       ``test-review`` ``contend_32x8``; ``tb_gate`` (256, 300 and 1,000
       detections)
     - association cover points, see below
   * - M-of-N confirmation, deletion, births, no free slot, OUT_CAP overflow
     - ``test-e2e`` ``m_of_n``, ``capacity_limits``; ``test-review``
       ``capacity_review``; ``tb_track``; ``test-unit`` ``tb_gate_birth``
       (birth search at 256, 280, 300 and 1,000 detections)
     -
   * - Deficit round robin, preemption at step boundaries, fair share
     - ``test-frame`` ``tb_sched``; ``test-multi`` ``iso_equal``,
       ``iso_wide``; ``test-fairshare``
     - ``preempt_cg.cp_kind`` (every step kind)
   * - AXI manager: bursts of at most 16 beats, split at 4 KB, outstanding
       limits, R steering. List bursts of the frame control end at the 4 KB
       page, so the split is used by the unit test only
     - ``test-unit`` ``tb_axi_mgr``; ``test-ends`` ``ends_min_far``,
       ``ends_mixed_far``; ``test-resets`` ``late_budget_list_48``
     - ``c_read_short_at_page_end`` (``c_read_split_at_4kb`` excluded)
   * - Isolation: bit-identical output and latency beside three flooding
       and faulting clients
     - ``test-multi`` ``iso_equal``, ``iso_wide``
     -
   * - Four clients matching full candidate lists at once, one of them
       soft-reset while the others run ASSOC steps: every client
       bit-identical to its run alone (charge included), the model, the
       completion bound
     - ``test-assoc`` ``assoc_four``
     -
   * - Completion bound
     - ``test-bound`` on the logs of ``test-multi``; ``formal``
       (scheduler, bounded)
     -
   * - Parameter ends: clients 1 and 4, tracks 64 and 512, detections 256
       and 1,024
     - ``test-host`` ``sizes_min``; ``test-ends`` on the 1/64/256 and
       4/64/256 builds; the default 4/512/1,024 build
     - ``ends_cg`` (both ends of each parameter)
   * - Counts inside the ranges: 3 clients, 100 tracks, and 300 detections
       with a last partial block of 12, full lists, DET_COUNT of 301
     - ``test-ends`` ``ends_odd_full``, ``ends_odd_windows``,
       ``ends_odd_births`` on the 3/100/300 build
     -

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Invariant
     - Tests
     - Cover points
   * - Covariance stays symmetric and positive definite
     - the record checker of ``test-e2e``, ``test-ends`` and ``test-multi``
       on every output record
     - ``c_predict_npd``
   * - No write lands outside the owning partition
     - ``tb_part_guard``; ``formal`` (partition guard, and the track
       manager's check at two clients of eight slots, both unbounded); the
       AXI window check of the top-level testbench on every burst
     -
   * - Association is one-to-one
     - record checker against the model in ``test-e2e``; ``tb_gate`` with
       the one-to-one checker bound in; ``formal`` (matching unit at two
       and at four clients of two slots each and four detections, unbounded
       by k-induction)
     - association cover points
   * - Every accepted job completes or reports an error within the bound
     - ``test-bound``; ``formal`` (scheduler, bounded)
     -

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Corner case
     - Tests
     - Cover points
   * - Azimuth residual across plus or minus pi
     - ``test-e2e`` ``azimuth_wrap``; ``test-meas``
     - ``c_azimuth_across_plus_pi``, ``c_azimuth_across_minus_pi``
       (the residual before it is wrapped)
   * - A target at minimum range
     - ``test-e2e`` ``minimum_range``
     - ``c_predict_below_rmin``, ``error_cg.client_error`` below_rmin
   * - Two tracks equidistant from one detection
     - ``test-e2e`` ``equidistant_tracks``
     - tie cover point, see below
   * - Repartition of one client while others run
     - ``test-multi`` ``repartition``; ``test-e2e`` ``dr7_repartition``
     - ``c_repartition_while_others_run``
   * - Innovation covariance not positive definite
     - ``test-e2e`` ``npd_zero_covariance``, ``dr3_flagged_track``
     - ``c_predict_npd``, ``error_cg.client_error`` npd

Errors
------

Each row of the error table of the specification is covered for every
client by ``error_cg.client_error``, which is sampled on every completion.
``test-resets`` ``client_errors`` gives every client each error in turn
while the other clients run, with a checked frame after each. A descriptor
error is counted as an address error when its TAG is 0 and no beat of a
descriptor read of the client answered an error, as a read error when a
beat did, and as a field error when its TAG is not 0. SLVERR and DECERR are
covered for each transfer kind by ``bus_error_cg.transfer_resp``.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Error
     - Tests
     - Cover points
   * - Descriptor address misaligned or outside the window
     - ``test-host`` ``desc_errors``; ``test-multi`` (flooders)
     - desc_address
   * - Descriptor read answers SLVERR or DECERR
     - ``test-host`` ``desc_errors``; ``test-e2e`` ``errors_and_recovery``;
       ``test-multi`` (flooders)
     - desc_read; ``bus_error_cg`` descriptor
   * - Descriptor field error in CHECK
     - ``test-host`` ``desc_errors``; ``test-e2e`` ``errors_and_recovery``
     - desc_field
   * - Parameter copy error
     - ``test-host`` ``params_copy``; ``test-multi`` (flooders)
     - param
   * - Detection read answers SLVERR or DECERR
     - ``test-multi`` (flooders); ``test-e2e`` ``errors_and_recovery``
     - det_read; ``bus_error_cg`` detections
   * - Rejected detection
     - ``test-e2e`` ``dr5_order_and_wall``, ``clutter``
     - rejected
   * - Not positive definite, below minimum range
     - ``test-e2e`` ``npd_zero_covariance``, ``minimum_range``
     - npd, below_rmin
   * - Output write answers an error
     - ``test-e2e`` ``errors_and_recovery``; ``test-multi`` (flooders)
     - out_write; ``bus_error_cg`` output_write
   * - Charge passes BUDGET
     - ``test-multi`` ``dr4_budget_load``; ``test-e2e``
       ``errors_and_recovery``
     - budget
   * - Access refused by the partition guard
     - ``tb_part_guard``; ``formal``
     - part_fault (excluded, see below)
   * - Soft reset
     - ``test-multi`` ``dr8_soft_reset``, ``resets``; ``test-host`` ``reset``
     - aborted

Resets
------

``reset_cg.kind_phase`` records the phase of every client when a soft reset
starts and when ``rst_ni`` falls. The phases are idle, FETCH, CHECK (a
fetched descriptor that has not started its steps), SETUP, PREDICT,
ASSOCIATE (GATE and the association step), UPDATE, BIRTH and DRAIN. A step
phase lasts from the start of the first step of its kind to the start of the
next kind, so LOAD, which runs beside PREDICT, counts as PREDICT.

The phases of a short frame last from a few cycles (CHECK) to a few hundred,
so the sweeps of ``test-resets`` place each reset at a list of delays after
the last push, some of them under AXI latencies of 120 to 160 cycles to
stretch FETCH and DRAIN. Every reset is followed by frames that are checked
against the model, and ``rst_ni`` by the ID read in the first cycle after
it rises.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Reset
     - Tests
     - Cover points
   * - ``rst_ni`` in mid-traffic, no AXI VALID while low, an APB access in
       the first cycle after it rises
     - ``test-host`` ``reset``; ``test-multi`` ``resets``;
       ``test-resets`` ``reset_hard_sweep``
     - ``reset_cg.kind_phase`` hard_reset
   * - Soft reset of one client in every phase, other clients undisturbed,
       a push retried every 16 cycles until the reset ends
     - ``test-multi`` ``dr8_soft_reset``, ``resets``, ``iso_equal``,
       ``iso_wide``; ``test-resets`` ``reset_soft_sweep``
     - ``reset_cg.kind_phase`` soft_reset
   * - Soft reset of an idle client, repeated CTRL[1] write
     - ``test-host`` ``reset``, ``push_refuse``; ``test-resets``
       ``reset_soft_sweep``
     - ``reset_cg.kind_phase`` soft_reset x idle
   * - Soft reset or partition fault while the frame's next step waits for
       its turn, with records queued: the frame ends at once, its queued
       records are dropped and no later step runs, unless the step is
       granted in the first cycle of the end
     - ``test-frame`` ``tb_frame``; ``tb_sched`` (a withdrawn step, also
       while offered to a held engine)
     -
   * - Soft reset of a client whose BIRTH pass waits for its turn behind
       a client of weight 15, with four record bursts outstanding and more
       records held: no burst of the frame starts more than 4 cycles after
       CTRL[1], the records not begun keep their canaries, ENGINE_CYCLES
       does not rise after CTRL[1], and the ABORTED completion is charged
       exactly what ENGINE_CYCLES counted up to it. The write responses
       return 400, 700 or 1,000 cycles after CTRL[1], while the other
       client's turn runs
     - ``test-resets`` ``late_reset_turn_400``, ``late_reset_turn_700``,
       ``late_reset_turn_1000`` on the default build, and the same with
       ``_mixed`` on the 4/64/256 build
     -

Association cover points
------------------------

The association works by deferred acceptance over per-track candidate
lists, with a limit of 64 proposals per ASSOC step. Its cover points watch
the matching unit (``u_gate.u_match``). The scenes of ``test-assoc`` hit
each of them:

* ``c_assoc_proposal_limit``, an ASSOC step that ends after 64 proposals;
* ``c_assoc_truncated_list``, a list word whose last entry is marked
  truncated;
* ``c_assoc_rescan``, an ASSOC step that ends with a rescan of a track whose
  truncated list ran out;
* ``c_tie_two_detections``, two entries of one track's list at equal d^2,
  ordered by list index;
* ``c_tie_two_tracks``, a proposal that meets the holder of its detection
  at equal d^2, decided by slot.

The scenes ``assoc_rescan_ladder``, ``assoc_rescan_ties`` and
``assoc_rescan_two_clients`` run tracks that need one or two rescans, list
ends that fall between detections of equal d^2, and rescans of two clients
whose steps interleave. Their step logs must show exactly the rescans that
the specification gives.

Excluded cover points
---------------------

PART_FAULT is excluded from ``error_cg`` because the frame control checks
every slot and address before it issues an access, so the partition guard
refuses nothing that a top-level test can send. The guard itself is covered
by ``tb_part_guard`` and by its formal proof, and the track check of the
track manager by its own proof (``prove-track``).
