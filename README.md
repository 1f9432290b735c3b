# Overfall-EKF

Overfall-EKF is a radar tracker coprocessor. It runs an extended Kalman filter
bank over up to 512 tracks, shared by quota among up to four clients. Each
frame brings up to 1,024 range, azimuth and radial-velocity detections. The
block predicts every track, gates detections by Mahalanobis distance,
associates them one to one, updates the associated tracks with the Joseph
form, starts tentative tracks from the rest and manages them with M-of-N
rules. The arithmetic is eight binary32 FMA lanes under a microsequencer. The
block is written in SystemVerilog for one 80 MHz clock on IHP SG13G2.

```
           APB4 subordinate                                 AXI4 manager (64-bit)
                 |                                                    ^
   +-------------v-----------+   +------------------+   +-------------+-------------+
   | ovf_apb_regs            |-->| ovf_client_queue |-->| ovf_frame_ctl (per client)|
   | global page, pages per  |   | descriptors,     |<--| fetch, check, load,       |
   | client, PSLVERR         |<--| completions, irq |   | passes, completion        |
   +-----+-------------------+   +------------------+   +--+--------+-------+-------+
         |                                                  |        |       |
   +-----v----------+   +-----------------+   +-------------v--+  +--v-------v----+
   | ovf_part_guard |<->| ovf_axi_mgr     |<->| ovf_sched      |  | ovf_det_store |
   | partitions and |   | ovf_axi_rd/_wr  |   | deficit round  |  | two buffers   |
   | access checks  |   +--------^--------+   | robin          |  +-------+-------+
   +-----^----------+            |            +-------+--------+          |
         |              +--------+-------+            |                   |
         +--------------| ovf_track_mgr  |   +--------v----------+  +-----v------+
                        | track SRAM,    |<->| ovf_mx_engine     |<>| ovf_gate   |
                        | M-of-N, output |   | ovf_useq, ROM,    |  | windows,   |
                        | records        |   | 8 x ovf_lane/fma  |  | matching   |
                        +----------------+   +--------^----------+  +-----^------+
                                                      |                   |
                                               +------v-------------------+--+
                                               | ovf_meas: MODEL, RSQRT,     |
                                               | RECIP, SQRT, SINCOS,        |
                                               | residual pipeline           |
                                               +-----------------------------+
```

## Features

- Up to four clients, each with its own register page, descriptor and
  completion queues, interrupt, track partition and AXI window.
- Six-state constant-acceleration tracks in the sensor frame with ego-motion
  compensation, range, azimuth and radial-velocity measurements.
- Mahalanobis gating with coarse range windows over a sorted detection list,
  found through a fence every 32 detections and a range mark every 2,
  sorted candidate lists of up to 32 pairs per track, and one-to-one
  association by deferred acceptance, equal to the greedy matching in order of
  (distance, slot, detection).
- Two detection buffers per client, so that the next frame's list loads
  while the current frame runs.
- Joseph-form covariance update, M-of-N confirmation, deletion after misses,
  not-positive-definite and minimum-range handling.
- Deficit round-robin scheduling in engine cycles with per-frame budgets.
- Partition guard on every track memory access and every AXI burst.
- Parameters 1 to 4 clients, 64 to 512 tracks and 256 to 1,024 detections, set
  by one configuration struct.

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file; `ovf_pkg.sv` holds the configuration struct and the shared types |
| `rtl/ovf_full.f`, `ovf_min.f`, `ovf_mixed.f` | file lists of the shipped builds (4/512/1,024, 1/64/256 and 4/64/256) |
| `rtl/ucode/` | microcode source; `scripts/ucode_asm.py` generates `rtl/ovf_ucode_rom.sv` |
| `scripts/` | generators of the microcode ROM (`ucode_asm.py`) and of the measurement unit's table and micro-program packages (`meas_tables.py`, `meas_ucode.py`), each with a `--check` run in `make lint` |
| `dv/` | unit testbenches, top-level testbench, reference model, scenarios, mutant table |
| `doc/` | interface specification, unit notes, design review, known issues |
| `formal/` | SymbiYosys proofs of the partition guard, the scheduler bound, the client queues, the read steering and the association |
| `syn/` | OpenROAD flow configuration for IHP SG13G2, the constraints of the full build (`ovf.sdc`) and of single units (`unit.sdc`), the macro power grid and the report scripts |
| `sw/ovf_regs.h` | register map and memory formats for software |

## Build and test

The test command is `make -j$(nproc) lint elab test coverage formal mutants`,
which `.ci/run` calls after installing ccache and the Python packages. It
needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with abc and
Yices, eqy, the IHP SG13G2 SRAM models under `$PDK_ROOT`, Python 3 with NumPy
and the `softfloatpy` package.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, and the freshness checks of the three generated packages |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | unbounded proofs of the partition guard, the scheduler bound, the client queues' order and reservation, the read burst steering and the association's one-to-one invariant, with the proofs expected to fail listed in `formal/known_failures.txt` (none) |
| `make test` | unit testbenches, each from random initial state, and the top-level suites `test-host`, `test-e2e`, `test-multi`, `test-review`, `test-assoc`, `test-perf` (frame time and its step checks), `test-ends` (also on a 3/100/300 build), `test-buffers`, `test-fairshare` and `test-resets`, with the expected failures listed in `dv/tests/known_failures.txt` |
| `make coverage` | runs `make test`, then merges the line, branch and cover-point data of its runs and checks them against the test plan (`doc/test_plan.rst`) |
| `make mutants` | the 30 live one-line mutants of `dv/mutants/table.tsv`, each against its unit test, `MUTANT_JOBS` at a time |
| `make steps` | the largest engine step of each kind in four top-level scenes against the specification's step budgets (outside CI) |
| `make synth` | synthesis of the full-size build and timing before placement (outside CI) |
| `make synth-min` | the same for the smallest build (1 client, 64 tracks, 256 detections), whose netlist the gate-level checks read (outside CI) |
| `make gl` | Icarus on the `synth-min` netlist with the PDK's cell and SRAM models: reset from unknown flops, and the scene `gl_min_short` against the float64 model (outside CI) |
| `make pnr` | layout of single units at full size (`ovf_lane`, `ovf_part_guard`, `ovf_sched`, `ovf_track_mgr`, `ovf_gate_match`) from `syn/config.mk` and `syn/unit.sdc`, then `syn/pnr_report.py` over their reports (outside CI) |

## Release status

This is not yet release 1.0. Every feature is in the RTL and no data
corruption or hang is known, but `make pnr` has passed only on the scheduler
(see Layout below and the known issues).

## Results

Each figure names the make target that measured it. Targets are the
customer's figures or the specification's step budgets (section Frame time).
The simulation, coverage, formal and mutant figures come from one run of
`.ci/run` on a clean clone of commit 375c9bc, which took 40 minutes 55
seconds on an 8-core machine that was also running layout and synthesis
jobs. A second run on commit 6b4d862, after the mark table fix and the
document changes, passed in 23 minutes 45 seconds with the same figures. The frame-time scenes of `test-perf` run one client with an AXI latency
drawn from 20 to 60 cycles for each burst and a 20% chance in every cycle
that a ready or a response valid is withheld.

| measure | result | target | make target |
|---|---|---|---|
| FMA against softfloat `f32_mulAdd`, result and flags | 307,596 vectors, 0 mismatches | bit exact | `test-fma` |
| square root, reciprocal, reciprocal square root, atan2, sine, cosine | worst 0.51 ulp | 1 or 2 ulp | `test-meas` |
| measurement call latency, MODEL / RSQRT / RECIP / SINCOS | 43 / 13 / 13 / 23 cycles | 48 / 16 / 16 / 40 | `test-meas` |
| end-to-end scenarios against the float64 model | 19 scenarios, worst position error 0.022 mm | 1 cm | `test-e2e` |
| parameter ends (1/64/256 and 4/64/256 builds) | 6 scenarios, worst position error 0.022 mm | 1 cm | `test-ends` |
| frame of 256 tracks and 1,024 detections, spread / clustered ranges | 132,551 / 137,960 cycles | 200,000 | `test-perf` |
| the same, 32 groups of 8 / 8 groups of 32 contending tracks | 141,521 / 147,974 cycles | 200,000 | `test-perf` |
| the same, all tracks in one window of 32 detections (7,696 proposals) | 121,334 cycles | 200,000 | `test-perf` |
| the same, every track hitting after a chain of 6,016 proposals, without and with 512 births | 151,395 / 162,136 cycles | 200,000 | `test-perf` |
| the same, every GATE window starting just past a fence, without and with 512 births | 141,912 / 152,620 cycles | 200,000 | `test-perf` |
| the same, every track hitting after 6,912 proposals, without and with 512 births | 153,140 / 163,892 cycles | 200,000 | `test-perf` |
| frame-time bound of the specification from the largest steps of these scenes | 174,154 cycles | 200,000 | `test-perf` |
| isolation beside three flooding and faulting clients | bit-identical, latency at most 0.95 of the limit | 4 x alone + 2,000 | `test-multi`, `test-buffers`, `test-assoc` |
| fair share at 4:2:1:1 over every 20,000-cycle window, normal and wide windows | worst -2.99 and +2.50 points | 5 points | `test-fairshare` |
| fair share, weight-4 client with 6 slots and 1,024 detections | -5.96 points in its first window (known issue), -2.35 once backlogged | 5 points | `test-fairshare` |
| completion latency against the specification's bound | worst 0.432 of the bound | 1.0 | `test-bound` |
| largest SETUP / PREDICT step | 57 / 223 cycles | 150 / 240 | `test-perf` |
| largest GATE step, 32 candidates / fewer | 87 / 76 cycles | 90 | `test-perf` |
| ASSOC per proposal, step start and end included, worst 64-proposal step / all steps | 2.52 / 2.04 cycles | 3 | `test-perf` |
| largest UPDATE step, hit / miss | 163 / 6 cycles | 240 / 40 | `test-perf` |
| BIRTH step / from one birth's start to the next | 46 / 50 cycles | 50 | `test-perf` |
| RTL line and branch coverage | 98.3% and 96.9% | 90% | `coverage` |
| cover points of the test plan | 133 points, 5 PART_FAULT bins excluded with their reason | all | `coverage` |
| mutants, 30 live rows | 29 killed, m05 proved equivalent by eqy | no survivor | `mutants` |
| partition guard | k-induction passes (unbounded) | | `prove-guard` |
| scheduler bound, a ready client waits at most Clients-1 turns | abc pdr passes (unbounded), 3 clients | | `prove-sched` |
| client queues, push order, one completion each, reservation | abc pdr passes (unbounded), depths 2 and 3 | | `prove-queue` |
| read burst steering, beats of ended frames dropped | abc pdr passes (unbounded) | | `prove-rd` |
| association one-to-one, 2 clients of 2 slots, 4 detections | k-induction passes (unbounded) | | `prove-assoc` |

`make steps`, run after `.ci/run` on the same clone, meets every step budget
in its four scenes: SETUP 57, PREDICT 223, GATE 84 with 32 candidates and 60
with fewer, ASSOC 2.67 cycles a proposal over all steps, UPDATE 163 with a hit
and 6 without, BIRTH 46 a step and 50 from one birth's start to the next.

`make synth` of the full-size build, at commit 375c9bc (the RTL of this
release but for the rounding of the mark table's depth, which is the same
for every shipped build), maps to 611,704 cells and 102 SRAM macros (20 of
1P 1024x64, 14 of 1P 2048x64, 64 of 1P 64x64 for the range marks, 4 of 2P
256x32) in 26.4 mm². The worst setup slack before placement at the slow
corner is +0.170 ns with no failing endpoint.

| unit | cells |
|---|---|
| matrix engine | 194,192 |
| frame control | 149,110 |
| gating and association | 101,518 |
| measurement unit | 68,393 |
| host interface | 37,615 |
| track manager | 29,406 |
| partition guard | 10,355 |
| scheduler | 6,091 |
| memories and common | 15,024 |

### Layout

`make pnr` passes on `ovf_sched` only. Its layout finished with every net
routed, no router DRC violation and positive setup and hold slack at the
slow and fast corners (`syn/pnr_report.py` on the run of `pnr-sched`, made
before the macro power grid joined `syn/config.mk`). The other units did not
finish. The units ran from the RTL at commit 769e22c, of which `ovf_lane`,
`ovf_part_guard` and `ovf_sched` are unchanged in this release, while
`ovf_track_mgr` and `ovf_gate_match` changed after it. The table gives the
stage each run reached and its corner timing (`syn/pnr_sta.tcl`), with worst
slack and total negative slack in ns, from the routed database for
`ovf_sched` and with parasitics estimated from placement for the others. The
whole design is only synthesized and timed before placement (`make synth`).

| unit | stage reached | cells | util | slow setup | slow hold | fast setup | fast hold |
|---|---|---|---|---|---|---|---|
| `ovf_sched` | finished: every net routed, 0 DRC | 6,719 | 45.7% | +0.122 / 0 | +0.667 / 0 | +1.386 / 0 | +0.145 / 0 |
| `ovf_part_guard` | detailed route, stopped unfinished | 14,146 | 53.9% | -1.755 / -3.59 | +0.799 / 0 | +0.563 / 0 | +0.195 / 0 |
| `ovf_lane` | detailed route, stopped unfinished (second run) | 23,929 | 47.9% | -0.640 / -13.72 | +0.787 / 0 | +0.983 / 0 | +0.198 / 0 |
| `ovf_track_mgr` | global route failed on congestion | 50,041 | 58.3% | -2.778 / -782.0 | -0.628 / -13.72 | +0.559 / 0 | -0.993 / -33.23 |
| `ovf_gate_match` | clock tree, stopped before global route | 72,300 | 62.2% | -5.449 / -131.7 | -0.951 / -3.70 | -0.944 / -11.47 | -0.843 / -5.80 |

The known issues list the failing paths and what each unit needs next.

### Gate level

`make synth-min` maps the smallest build, from the RTL at commit 8de415d
(with the retimes of the lane, partition guard, matching unit and track
manager), to 414,511 cells and 10 SRAM macros with a worst setup slack before
placement of +1.797 ns. The synthesis took 38 minutes on 2 cores. On that
netlist `make gl` passed both checks in 7 minutes 45 seconds. All 9 control
outputs of the top (PREADY, PSLVERR, the AXI valids and readies, WLAST and
the interrupt) were known in each of the 201 cycles after a reset from
unknown flops, 5 of them having been unknown before it. The scene
`gl_min_short` (three births, then a frame with three hits and a birth) ran
1,867 cycles, matched the float64 model, and its log was identical to the
log of the RTL in the same harness (`make gl-rtl`, Verilator). The harness
is a small Icarus top that reads the top-level command files, because Icarus
cannot parse the package's named assignment patterns. It uses the APB
requester and the random draws of the AXI memory of the top-level testbench.

## Known issues

See `doc/known_issues.rst`.
