# Overfall-EKF

Overfall-EKF is a radar tracker coprocessor. It runs an extended Kalman filter
bank over up to 512 tracks, shared by quota among up to four clients. Each
frame brings up to 1,024 range, azimuth and radial-velocity detections. The
block predicts every track, gates detections by Mahalanobis distance,
associates them one to one, updates the associated tracks with the Joseph
form, starts tentative tracks from the rest and manages them with M-of-N
rules. The arithmetic is eight binary32 FMA lanes under a microsequencer. The
block is written in SystemVerilog for one 80 MHz clock on IHP SG13G2.

The repository also holds the first companion block of the same radar SoC,
the range-Doppler engine, which is usable alone (see Range-Doppler engine
below). The two blocks share only the bus types, the RAM wrappers, the FIFO
and the arbiters, listed in `rtl/ovf_common.f`.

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
| `rtl/` | RTL, one module per file; `ovf_pkg.sv` holds the tracker's configuration struct and shared types, `ovf_bus_pkg.sv` the bus types of both blocks |
| `rtl/ovf_common.f` | file list of the RTL that both blocks use |
| `rtl/rdp/` | the range-Doppler engine: RTL, file lists `ovf_rdp.f`, `ovf_rdp_small.f`, `ovf_rdp_large.f`, build wrappers, generated twiddle package |
| `rtl/ovf_full.f`, `ovf_min.f`, `ovf_mixed.f` | file lists of the shipped builds (4/512/1,024, 1/64/256 and 4/64/256) |
| `rtl/ovf_odd.f` | file list of a build that is only checked, not shipped (3/100/300), for counts that are not powers of two |
| `rtl/ucode/` | microcode source; `scripts/ucode_asm.py` generates `rtl/ovf_ucode_rom.sv` |
| `scripts/` | generators of the microcode ROM (`ucode_asm.py`), of the measurement unit's table and micro-program packages (`meas_tables.py`, `meas_ucode.py`) and of the range-Doppler twiddle table (`rdp_twiddle.py`), each with a `--check` run in `make lint` |
| `dv/` | unit testbenches, top-level testbench, reference model, scenarios, mutant table; `dv/rdp/` holds those of the range-Doppler engine |
| `doc/` | interface specification, unit notes, design review, known issues; `rdp_interface.rst` and `rdp_design.rst` for the range-Doppler engine |
| `formal/` | SymbiYosys proofs of the partition guard, the track manager's partition check, the scheduler bound, the client queues, the read steering and the association |
| `syn/` | OpenROAD flow configuration for IHP SG13G2, the constraints of the full build (`ovf.sdc`) and of single units (`unit.sdc`), the macro power grid and the report scripts |
| `sw/ovf_regs.h`, `sw/ovf_rdp_regs.h` | register maps and memory formats for software |

## Build and test

The test command is `make -j$(nproc) lint elab test coverage formal mutants`,
which `.ci/run` calls after installing ccache and the Python packages. It
needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with abc and
Yices, eqy, the IHP SG13G2 SRAM models under `$PDK_ROOT`, Python 3 with NumPy
and the `softfloatpy` package.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build and on the 3/100/300 check build, and the freshness checks of the three generated packages, then `lint-rdp` |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net, then `elab-rdp` |
| `make formal` | unbounded proofs of the partition guard, the track manager's partition check and port waits, the scheduler bound, the client queues' order and reservation, the read burst steering and the association's one-to-one invariant (at two and at four clients), with the proofs expected to fail listed in `formal/known_failures.txt` (none) |
| `make test` | unit testbenches, each from random initial state, and the top-level suites `test-host`, `test-e2e`, `test-multi`, `test-review`, `test-assoc`, `test-perf` (frame time and its step checks), `test-ends` (also on a 3/100/300 build), `test-buffers`, `test-fairshare` and `test-resets` (also the scenes that hold read data or write responses while a frame ends by BUDGET or soft reset, on the default and the 1/64/256 builds, and a soft reset of a client that waits for its turn behind another, on the default and the 4/64/256 builds), with the expected failures listed in `dv/tests/known_failures.txt`, and the range-Doppler tests below |
| `make coverage` | runs `make test`, then merges the line, branch and cover-point data of its runs and checks them against the test plan (`doc/test_plan.rst`) |
| `make mutants` | the 30 live one-line mutants of `dv/mutants/table.tsv`, each against its unit test, `MUTANT_JOBS` at a time, and `mutants-rdp` |
| `make steps` | the largest engine step of each kind in four top-level scenes against the specification's step budgets (outside CI) |
| `make synth` | synthesis of the full-size build and timing before placement, failing on negative setup slack or a failing endpoint (outside CI) |
| `make synth-min` | the same for the smallest build (1 client, 64 tracks, 256 detections), whose netlist the gate-level checks read (outside CI) |
| `make gl` | Icarus on the `synth-min` netlist with the PDK's cell and SRAM models: reset from unknown flops, and the scene `gl_min_short` against the float64 model (outside CI) |
| `make pnr` | layout of single units at full size (`ovf_lane`, `ovf_part_guard`, `ovf_sched`, `ovf_track_mgr`, `ovf_gate_match`, `ovf_apb_regs`, `ovf_client_queue`, `ovf_axi_mgr`, `ovf_frame_ctl`, `ovf_det_store`) and of the matrix engine with its lanes as hard blocks, from `syn/config.mk` and `syn/unit.sdc`, then `syn/pnr_report.py` over their reports (outside CI). The measurement unit, the gate unit apart from its matching unit and the top level's own logic are not among them (see the known issues) |

## Release status

Release 1.0 of the tracker waits on layout and on the gate-level checks.
Every feature is in the RTL, every top-level suite passes with the one
expected failure listed in the known issues, and no data corruption or hang
is known, but `make pnr` closes on `ovf_sched` and `ovf_client_queue` only, several units are not
laid out at all, and `make gl` was not rerun on a netlist of this release
(see Layout and Gate level below). The range-Doppler engine is feature
complete and tested at its top level, with its coverage, layout and
gate-level checks still to come (see its own section).

## Results

Each figure names the make target that measured it. Targets are the
customer's figures or the specification's step budgets (section Frame time).
The simulation, coverage, formal and mutant figures come from one run of
`.ci/run` on a clean clone of commit c618508, on an 8-core machine that also
ran synthesis and layouts, so its time is not given. A later run on commit
f0a113f, whose RTL is the same and whose cover points changed, passed every
check as well in 28 minutes, with one layout running beside it. The cover
point figures are those of that run. The frame-time bound and the ASSOC
rates of `test-perf` come from a run on commit 6572e38. The frame-time scenes of `test-perf` run one client with an AXI latency
drawn from 20 to 60 cycles for each burst and a 20% chance in every cycle
that a ready or a response valid is withheld.

| measure | result | target | make target |
|---|---|---|---|
| FMA against softfloat `f32_mulAdd`, result and flags | 307,596 vectors, 0 mismatches | bit exact | `test-fma` |
| square root, reciprocal, reciprocal square root, atan2, sine, cosine | worst 0.51 ulp | 1 or 2 ulp | `test-meas` |
| measurement call latency, MODEL / RSQRT / RECIP / SINCOS | 43 / 13 / 13 / 23 cycles | 48 / 16 / 16 / 40 | `test-meas` |
| end-to-end scenarios against the float64 model | 19 scenarios, worst position error 0.022 mm | 1 cm | `test-e2e` |
| parameter ends (1/64/256, 4/64/256 and 3/100/300 builds) | 9 scenarios, worst position error 0.022 mm | 1 cm | `test-ends` |
| frame of 256 tracks and 1,024 detections, spread / clustered ranges | 132,579 / 137,960 cycles | 200,000 | `test-perf` |
| the same, 32 groups of 8 / 8 groups of 32 contending tracks | 141,521 / 147,932 cycles | 200,000 | `test-perf` |
| the same, all tracks in one window of 32 detections (7,696 proposals) | 121,292 cycles | 200,000 | `test-perf` |
| the same, every track hitting after a chain of 6,016 proposals, without and with 512 births | 151,395 / 162,136 cycles | 200,000 | `test-perf` |
| the same, every GATE window starting just past a fence, without and with 512 births | 141,900 / 152,618 cycles | 200,000 | `test-perf` |
| the same, every track hitting after 6,912 proposals, without and with 512 births | 153,140 / 163,879 cycles | 200,000 | `test-perf` |
| frame-time bound of the specification from the largest steps of these scenes | 174,049 cycles | 200,000 | `test-perf` |
| isolation beside three flooding and faulting clients | bit-identical, latency at most 0.94 of the limit | 4 x alone + 2,000 with equal weights | `test-multi`, `test-buffers`, `test-assoc` |
| fair share at 4:2:1:1 over every 20,000-cycle window, normal and wide windows | worst -2.86 and +2.50 points | 5 points | `test-fairshare` |
| fair share, weight-4 client with 6 slots and 1,024 detections | -5.96 and -5.92 points in the windows that start before its first completion in the scene `fair_small_partition`, within 2.37 after it, and -2.32 once backlogged. Those windows hold the client's unhidden first LOAD, so their figure depends on what the other clients run. Runs beside three clients with 40-track frames and 20 further detections, outside any make target, gave -5.58 to -8.00 points in the first window and at most 2.6 points in every later window (known issue) | 5 points | `test-fairshare` for -5.96, -5.92, 2.37 and -2.32 |
| completion latency against the specification's bound | worst 0.432 of the bound | 1.0 | `test-bound` |
| largest SETUP / PREDICT step | 57 / 223 cycles | 150 / 240 | `test-perf` |
| largest GATE step, 32 candidates / fewer | 87 / 76 cycles | 90 | `test-perf` |
| ASSOC per proposal, step start and end included, worst 64-proposal step / all steps | 2.53 / 2.06 cycles | 3 | `test-perf` |
| largest UPDATE step, hit / miss | 163 / 6 cycles | 240 / 40 | `test-perf` |
| BIRTH step / from one birth's start to the next | 46 / 50 cycles | 50 | `test-perf` |
| RTL line and branch coverage | 98.3% and 97.0% | 90% | `coverage` |
| cover points of the test plan | 134 points, 5 PART_FAULT bins and the AXI manager's 4 KB split excluded with their reasons | all | `coverage` |
| mutants, 30 live rows | 29 killed, m05 proved equivalent by eqy | no survivor | `mutants` |
| partition guard | k-induction passes (unbounded) | | `prove-guard` |
| track manager, every track memory access inside its client's partition, one fault per refused request, port waits, 2 clients of 8 slots | abc pdr passes (unbounded) | | `prove-track` |
| scheduler bound, a ready client waits at most Clients-1 turns | abc pdr passes (unbounded), 3 clients | | `prove-sched` |
| client queues, push order, one completion each, reservation | abc pdr passes (unbounded), depths 2 and 3 | | `prove-queue` |
| read burst steering, beats of ended frames dropped | abc pdr passes (unbounded) | | `prove-rd` |
| association one-to-one, 2 clients of 2 slots, 4 detections | k-induction passes (unbounded) | | `prove-assoc` |
| the same, 4 clients of 2 slots | k-induction passes (unbounded) | | `prove-assoc4` |

`make steps`, run on commit 6572e38, meets every step budget in its four
scenes: SETUP 57, PREDICT 223, GATE 84 with 32 candidates and 60 with fewer,
ASSOC 2.82 cycles a proposal over all steps, UPDATE 163 with a hit and 6
without, BIRTH 46 a step and 50 from one birth's start to the next.

`make synth` of the full-size build, from the RTL at commit 1f6b701, maps
to 632,537 cells and 70 SRAM macros (20 of 1P 1024x64, 14 of 1P 2048x64, 32
of 1P 64x64 for the range marks, 4 of 2P 256x32) in 24.9 mm². The worst
setup slack before placement at the slow corner is +1.289 ns, on the APB read
data path from port to port, with no failing endpoint and a TNS of 0. The
paths from `rst_ni` to PREADY, RREADY and BREADY are timed, at +3.849 ns,
and only those to the flops' reset pins are left out. The later change that clears a client
in the cycle of its step boundary on a soft reset (three terms of
`ovf_frame_end`) was not synthesized at full size, and `make gl` was not
rerun on any netlist of this release (see Gate level).

| unit | cells |
|---|---|
| matrix engine | 193,038 |
| frame control | 144,444 |
| gating and association | 114,603 |
| measurement unit | 68,812 |
| host interface | 38,443 |
| track manager | 29,311 |
| partition guard | 10,892 |
| scheduler | 6,276 |
| memories and common | 26,718 |

### Layout

`make pnr` passes on `ovf_sched` and `ovf_client_queue` only: every net
routed, no router DRC violation and positive setup and hold slack at the
slow and fast corners (`syn/pnr_report.py` on the runs of `pnr-sched` and
`pnr-client_queue`). The requirement that the
tracker be laid out whole or unit by unit is a listed miss. Of its units,
`make pnr` now holds ten and the matrix engine, and the measurement unit,
the gate unit apart from its matching unit and the top level's own logic
are in none. `ovf_frame_ctl` has not been run, and the
matching unit and the track manager were last laid out before the changes
of their RTL that the known issues name. The same holds for the register
pages (`ovf_apb_regs`), which now decode each APB request in its setup
phase.

In this release the host units and the detection store were laid out for
the first time, and the lane and the partition guard a sixth time, all from
the RTL of commit d03352b, on a machine shared with synthesis and the test
suites. The lane, guard and host units of that commit differ from this
release in comments and assertions only. The detection store has since
registered its run buffer's count and fences, which failed setup in its
run (see the known issues). The client queue finished, and
every other run was stopped when this release was cut. The table gives the stage each
unit reached in its best run and its corner timing, worst slack and total
negative slack in ns, from the routed database for `ovf_sched` and with
parasitics estimated from global route or placement for the others
(`syn/pnr_sta.tcl`, and the same commands on the last finished stage).

| unit | stage reached | cells | slow setup | slow hold | fast setup | fast hold |
|---|---|---|---|---|---|---|
| `ovf_sched` | finished: 6,900 nets routed, 0 DRC, 45.5% utilization | 6,713 | +0.101 / 0 | +0.662 / 0 | +1.378 / 0 | +0.143 / 0 |
| `ovf_lane` | global route, stopped in detailed route (2,999 hold buffers) | 24,226 | +0.502 / 0 | +0.711 / 0 | +4.498 / 0 | +0.200 / 0 |
| `ovf_part_guard` | global route, stopped in detailed route (1,975 hold buffers, 0.2 ns margin) | 14,039 | +0.271 / 0 | +0.687 / 0 | +1.510 / 0 | +0.199 / 0 |
| `ovf_client_queue` | finished: 14,722 nets routed, 0 DRC, 62.2% utilization (4,601 hold buffers) | 14,272 | +0.286 / 0 | +0.796 / 0 | +1.443 / 0 | +0.182 / 0 |
| `ovf_axi_mgr` | global route, stopped in detailed route (1,535 hold buffers) | 9,348 | -1.453 / -156.3 | +0.709 / 0 | +0.715 / 0 | +0.197 / 0 |
| `ovf_apb_regs` | global route, stopped at the start of detailed route (2,946 hold buffers) | 16,852 | -2.206 / -67.7 | +0.741 / 0 | +0.328 / 0 | +0.198 / 0 |
| `ovf_det_store` | clock tree (3,516 hold buffers), stopped in global route | | | | | |
| `ovf_gate_match` | clock tree, hold repair incomplete, stopped in global route | 82,753 | -1.015 / -18.4 | -0.959 / -20.8 | +3.952 / 0 | -0.783 / -91.6 |
| `ovf_track_mgr` | clock tree, hold repair incomplete, global route congested | | -1.626 / -256.4 | -0.539 / -0.539 | +0.314 / 0 | -0.265 / -0.265 |

The cell counts of the unfinished units are instances, tap and tie cells
included. The lane and guard rows are their fifth runs, whose slacks after
global route were the better ones.

#### Matrix engine

`pnr-mx_engine` lays out the matrix engine with its eight lanes as hard
blocks. It runs after `pnr-lane`, whose work folder then gets the lane's
abstract from the flow's `generate_abstract`: a LEF and timing models at
the slow and fast corners. The engine's synthesis, floorplan and timing
read them from there.

The eight lanes are one block, the layout of the lane unit. The engine
builds lane l with Index l and Regs 42, 42, 42, 42, 42, 42, 18 and 44, and
the lane unit is built at Index 7 with the default of 48 registers. The
port list depends on neither parameter, so every lane fits the one
abstract. We use this block because it bounds every lane:

- Its register file is the largest, with the same six address bits as
  every lane, so its area and its register read paths are at least those
  of each lane.
- Index 7 keeps the adders that lanes 1 to 7 put on the read and
  destination addresses under relative addressing. At Index 0 synthesis
  removes them, and `rel_i` then has no timing arc at all. Lane 0 of the
  engine has no adder, so the block is pessimistic for it.

The engine layout is therefore a check of floorplan, power and timing, not
a layout of the engine's function: lanes 0 to 6 differ from the block in
their index and register count, so their GDS is not the block's. A layout
for tape-out needs one block for each distinct lane.

The lane's RTL is left out of the engine's file list. With it, slang keeps
the eight instances as `ovf_lane` with their parameters, and Yosys refuses
them against the model's cell, which has none. Without it, slang takes
`ovf_lane` from the model and drops the overrides
(`-Wno-undefined-param-override`). `make lint` still checks the overrides
against the RTL.

The timing models come from OpenSTA's `write_timing_model`, which sets the
unit's port delays and output loads aside. They hold the lane's own delays
from each input to its flops and from `clk_i` to each output, with the
input capacitance of the lane's nets. From the finished layout they include
the lane's clock tree and routed parasitics.

The engine is 4,370 by 2,395 um (`syn/mx_engine_macros.tcl`). Two rows of
four lanes stand at the top and bottom of the core, the upper row mirrored,
so that every lane's pins, all on its top edge, face a band of about 380
um for the sequencer, the microcode ROM and the bus and write-back logic.
The engine's 4,555 pins are on the left and right edges, beside side bands
of 200 um. The lane's power grid stops at TopMetal1, whose stripes are the
block's power pins, and the engine's TopMetal2 stripes cross the lanes and
connect to them (`syn/block_pdn.tcl`, `syn/mx_engine_pdn.tcl`).

The engine was run once to detailed placement, from an abstract of a lane
taken after placement (`ABSTRACT_SOURCE=3_place`, ideal clock). It maps to
37,879 cells beside the 8 lanes. The power grid check finds VDD and VSS
connected. Before placement the worst setup slack at the slow corner is
-1.542 ns (total -6.461, 13 failing endpoints), on paths from `gate_done_i`
through the sequencer to `fin_valid_o`, `batch_ack_o`, `step_done_o` and
the lanes' `issue_i`. After placement it is -3.885 ns on the same paths,
with every path from a flop or a lane at +0.140 ns or better, the bus from
one lane to another at +0.146 ns. The engine now registers `gate_done_i` and
`gate_rsp_i` before any use, so those paths end at its flops, and it has not
been laid out again. The final engine layout, from the finished lane, has
not been run.

### Gate level

`make synth-min` and `make gl` were not run on the RTL of this release,
whose frame control, track manager and range-Doppler butterfly changed. The
figures below are those of the earlier RTL of commit e2fc96c. `make
synth-min` mapped the smallest build, from that RTL, to 416,607 cells and 10 SRAM macros with a worst setup
slack before placement of +1.797 ns. On that netlist `make gl` passed both
checks. All 9 control outputs of the top (PREADY, PSLVERR, the AXI valids
and readies, WLAST and the interrupt) were known in each of the 201 cycles
after a reset from unknown flops, 5 of them having been unknown before it.
The scene `gl_min_short` (three births, then a frame with three hits and a
birth) ran 1,867 cycles and matched the float64 model. On the netlist of
the earlier commit 8de415d its log was also compared with the log of the RTL
in the same harness (`make gl-rtl`, Verilator) and was identical; that
comparison was not repeated on this netlist. The harness
is a small Icarus top that reads the top-level command files, because Icarus
cannot parse the package's named assignment patterns. It uses the APB
requester and the random draws of the AXI memory of the top-level testbench.

## Range-Doppler engine

The range-Doppler engine is the first companion block of the same radar SoC
and is usable alone. Software places a frame of ADC samples and a frame
descriptor in memory and pushes the descriptor's address. The engine runs a
range pass (window and FFT over every chirp of every channel), a Doppler pass
(window and FFT over the chirps of every range bin, read through a corner
turn of 8-bin tiles), sums the power of the Doppler bins over the channels
into a range-Doppler map, runs a two-axis CFAR detector over the map and
writes the range cube, the Doppler cube, the power map and a detection list.
A completion with saturation counts, the detection count and the frame's
cycles is posted with an interrupt. It shares only the bus types, the RAM
wrappers, the FIFO and the arbiters with the tracker (`rtl/ovf_common.f`).
Its interface is specified in `doc/rdp_interface.rst` and its design in
`doc/rdp_design.rst`.

```
          APB4                                             irq_o
            |                                                ^
   +--------v-------------------------------------------------+-----+
   | ovf_rdp_regs: registers, window, coefficient port, interrupt   |
   +--------+-------------------^---------------------------+-------+
            | push              | completions               | window, soft reset
   +--------v-------------------+---+                       |
   | ovf_rdp_queue: descriptors,    |                       |
   | completions, reservation       |                       |
   +--------+-------------------^---+                       |
            |                   | post                      |
   +--------v-------------------+---------------------------v-------+
   | ovf_rdp_seq: fetch, check, loop nests of both passes, drains,  |
   | errors, soft reset, counters                                   |
   +--------+-------------------------------------------------------+
            | read and write segments
   +--------v-------------------------------------------------------+
   | ovf_rdp_axi: bursts, window check, read buffer, three write    |<==> AXI4
   | streams that issue an AW only with all its beats held          |     64-bit
   +--------+------------------^-------------^-------------^--------+
            | read beats       | cubes       | power map   | records
   +--------v-----+  +--------+-----+  +-----+---------+  +-+--------------+
   | ovf_rdp_tile |->| ovf_rdp_     |->| ovf_rdp_integ |->| ovf_rdp_cfar,  |
   | corner turn  |  | window, fft  |  | power, rows   |  | ovf_rdp_records|
   +--------------+  +--------------+  +---------------+  +----------------+
```

### Features

- Range FFT of 16 to 1,024 points and Doppler FFT of 16 to 256 points,
  radix-2^2 single-path delay feedback with runtime size, a scale mask for
  every radix-2 step, rounding and saturation fixed by the specification and
  counted, one sample a cycle with no gap between vectors.
- Windows from two coefficient tables loaded through the register page, zero
  padding of samples past Ns and chirps past Nc, R range bins kept.
- Range pass alone, Doppler pass alone on a range cube in memory, or both.
- Power integration over 1 to 256 channels with saturation.
- CFAR on the map in raster order: Doppler test (circular) and range test
  (one-sided at the edges), each cell average, greatest-of or smallest-of
  with guard 0 to 4 and training of 1 to 16 or 1 to 8 cells, decided on the
  whole training sum; peak test; reported range limits; records with both
  noise estimates, written up to a capacity with the full count and an
  overflow flag.
- Descriptor checks in a fixed order, every buffer checked against an AXI
  window before any transfer and every burst checked again, bus errors and
  soft reset with the frames behind them completed and the next frame clean.
- Builds 512/256 (default, `rtl/rdp/ovf_rdp.f`), 256/64 and 1,024/256
  (`ovf_rdp_small.f`, `ovf_rdp_large.f`), set by one configuration struct.

### Build and test

The range-Doppler engine runs under the same test command as the tracker.

| target | what it does |
|---|---|
| `make lint-rdp` | Verilator `-Wall` and slang on the three builds, and the freshness check of the twiddle package (part of `make lint`) |
| `make elab-rdp` | Yosys reads each build and fails on a latch, a combinational loop, an undriven or a multiply driven net (part of `make elab`) |
| `make test-rdp-fft` | FFT unit testbench at the largest sizes 256, 512 and 1,024: every size, random and tone inputs, scale masks at both ends and random, saturation, stalls on both sides, drain and clear, bit for bit against the model and against float64 (part of `make test`) |
| `make test-rdp-cfar` | CFAR unit testbench at the three builds: every mode, window ends, edges, peak test, limits, low-level noise maps, records bit for bit against the model and decisions against a float64 CFAR (part of `make test`) |
| `make test-rdp-axi` | AXI manager unit testbench: segments, 4 KB cuts, read and write rates, long WREADY-low runs, a memory that holds AWREADY until WVALID, errors and stops (part of `make test`) |
| `make test-rdp` | 27 top-level scenes on each of the three builds against the model, every output buffer and completion compared bit for bit, with AXI latency drawn from 20 to 60 cycles a burst and a 20% chance that a ready or valid is withheld, and a bus monitor (part of `make test`) |
| `make test-rdp-perf` | the frame-time figures (part of `make test`) |
| `make test-rdp-bound` | every completion of a mixed set of good, malformed, failing and aborted frames against the specification's completion bound (part of `make test`) |
| `make test-rdp-netlist` | the FFT butterfly and the twiddle multiplier synthesized by Yosys through `read_slang`, the front end of `make synth-rdp`, and simulated against their RTL on edge and random vectors (part of `make test`) |
| `make formal-rdp` | unbounded proofs of the AXI manager (bursts inside the window, at most 16 beats and within 4 KB, an AW only with all its W beats held, W order and WLAST, WSTRB zero only after an error or stop, outstanding counts, read buffer room reserved before each AR) and of the descriptor and completion queues (order, one completion a frame, reservation) (part of `make formal`) |
| `make mutants-rdp` | the 30 rows of `dv/rdp/mutants/table.tsv`, each against its unit test or the default build's scenes (`test-rdp-mutant`) (part of `make mutants`) |
| `make synth-rdp` | synthesis of the default build and timing before placement, failing like `make synth` (outside CI) |

### Results

Each figure names the make target that measured it. The simulation,
proof and mutant figures come from one run of `.ci/run` on a clean clone of
commit 784f3bc, on a machine that also ran other builds, so its times are
not given. The scenes run with an AXI latency drawn from 20 to 60 cycles for
each burst and a 20% chance in every cycle that a ready or valid is
withheld.

| measure | result | target | make target |
|---|---|---|---|
| FFT against the model, largest sizes 256, 512 and 1,024 | every size, bit exact, saturation counts equal | bit exact | `test-rdp-fft` |
| FFT against float64 with every step scaled | worst 0.811 LSB rms and 3.118 LSB peak | 1.5 / 6 LSB | `test-rdp-fft` |
| CFAR against the model and a float64 CFAR, three builds | 148 maps a build, records bit exact, no difference away from 0.1% of a threshold | bit exact | `test-rdp-cfar` |
| CFAR rate on maps of 4,096 cells or more | 1.065 to 1.388 cycles a cell | 2 | `test-rdp-cfar` |
| top-level scenes against the model | 27 scenes on each of the three builds, every buffer and completion bit exact, no listed failure | bit exact | `test-rdp` |
| frame of N = 256, C = 128, A = 16, R = 256, both passes, CFAR, cube and map | 1,058,598 cycles (0.921 of the target) | 1,150,000 | `test-rdp-perf` |
| frames of four channels at the size ends, three builds | at most 0.932 of 1.1 cycles a sample plus 20,000 | 1.0 | `test-rdp-perf` |
| CFAR-bound frame at A = 1 (N = 512, C = 256, R = 512) | 0.528 of the specification's figure (301,000 cycles) | 1.0 | `test-rdp-perf` |
| completion against the specification's bound | worst 0.397 of the bound | 1.0 | `test-rdp-bound` |
| AXI manager alone, 20% backpressure | reads 0.79 and writes 0.80 beats a cycle, no AW ahead of its beats | | `test-rdp-axi` |
| proofs of the AXI manager and the queues | all pass, unbounded, the read side at 64 beats and 8 bursts | | `formal-rdp` |
| mutants, 30 rows | 28 killed, r04 and r16 proved equivalent by eqy | no survivor | `mutants-rdp` |

`make synth-rdp` of the default build (commit 1f6b701) maps to 234,442 cells
beside 45 SRAM macros in 8.94 mm², against a plan of under 100,000 cells
(a listed miss). The worst setup slack before placement at the slow corner is
+1.803 ns, on the APB read path from port to port, with no failing endpoint
and a TNS of 0. The paths from `rst_ni` to PREADY, RREADY and BREADY are
timed there too.

| unit | cells |
|---|---|
| window and FFT | 76,186 |
| CFAR and detection list | 72,575 |
| sequencer | 32,686 |
| AXI manager | 30,482 |
| integrator | 7,906 |
| host interface | 3,984 |
| corner turn | 1,367 |
| memories and common | 9,256 |

## Known issues

See `doc/known_issues.rst`.
