Matrix engine
=============

The engine runs one step at a time on eight binary32 FMA lanes under a
microsequencer. Lanes 0 to 5 hold one row of a 6x6 matrix each, lane 6 holds
the state vector as a row and lane 7 does scalar work. A step starts with the
cycle after its acceptance (``step_start_o``) and ends with ``step_done_o``.
Its cycle count is the number of cycles after the start cycle up to and
including the cycle of ``step_done_o``, and at least one. It depends only on the step's own data and on the latencies of the
units it calls, and it grows by one cycle for every cycle the track port is
not ready.

Lanes
-----

Each lane has an FMA with a latency of four cycles, a register file, an
operand register stage and two sets of three-word residual latches. The
register files hold 42 words in lanes 0 to 5, 18 in lane 6 and 44 in lane 7,
which is what the microcode uses, and the assembler refuses a register above
a lane's count. Each file has two read ports for the FMA and one read port for
the broadcast bus.

A residual written to lane 0, or to all lanes, starts a batch in the other
latch set, and the residuals of the other lanes go to the set last started.
Batch k of a step therefore fills set k mod 2. The acknowledge of a batch
copies its set into a working copy that the FMA operations read, and the
instruction that gives the acknowledge reads the set directly. The gate unit
may fill the next batch into the other set before the acknowledge, and may
refill a set from the cycle of its batch's acknowledge on.
A result is written five cycles after its instruction issues, and an
instruction that issues in the write cycle receives it through the bypass.
An instruction may add the lane index to its first read address and to its
write address, so one instruction can place a band of a matrix at a
different column in every row. A move can also name a second lane that
writes the same value to another register, which loads both halves of a
symmetric matrix with one broadcast per term.

The broadcast bus carries one word a cycle from one of these sources:

======== ====================================================================
Source   Words
======== ====================================================================
lane     any register of any lane
const    the client's constant store (32 words, written by SETUP)
ctx      frame context: dt, cos, sin, tx, ty, ex, ey, q, gamma, the three
         measurement variances, the three initial variances, r_min, and the
         step flags (bit 0 not positive definite, bit 1 below r_min)
meas     the ten result words of the last measurement call
birth    range, azimuth and radial velocity of the birth detection
imm      a table of up to 16 constants built by the assembler
buf      a word of one of the four row buffers
======== ====================================================================

Track rows are read into four row buffers of 128 bits, and rows are written
from them. A read fills its buffer two cycles after the port accepts it.
Words are placed into a buffer from the bus one at a time, or as four
consecutive measurement results at once.

Constant store
--------------

SETUP fills these words for its client. Later steps of the client read them.

======= ===================================================================
Words   Contents
======= ===================================================================
0-11    terms of A = R(psi) (x) F(dt) at 3 (2a + b) + d, where a and b are
        the rotation row and column and d is the F diagonal (1, dt,
        dt^2/2)
12-17   Q11, Q12, Q13, Q22, Q23, Q33 of one axis
18-19   dt, dt^2/2
20-23   tx, ty, ex, ey
24      sqrt(gamma)
======= ===================================================================

Microsequencer
--------------

The ROM holds one 107-bit micro-instruction per address. It is assembled by
``scripts/ucode_asm.py`` from ``rtl/ucode/ovf_ucode.asm``, and
``scripts/ucode_asm.py --check`` fails when the committed ROM is stale. Each
instruction can issue one FMA operation on any set of lanes, drive the bus,
capture the bus into a measurement operand, the constant store or a row
buffer, issue one track access or one measurement call, acknowledge a
residual batch, start the finish phase and change the flow of control. The
control operations are jump, branch on a missing match, wait for a residual
batch (or branch when the gate unit is done instead), wait for a batch and
branch when it is the last one, wait for the gate unit, wait for the
measurement unit, end, and end once the gate unit is done. A call may capture
its operand in its own cycle only from the birth detection, which keeps the
lane read paths out of the request.

The sequencer stalls an instruction while a lane reads a register that the
same lane will still write, while a row buffer it uses has a read in flight,
while it needs a measurement result that has not returned, and while it reads
the birth detection before the gate unit is done. The end of a step waits for
the FMA pipeline, the measurement call, the row buffers and the finish phase
to drain, so no register write of a step lands in the next one. In
simulation every lane keeps a written bit per register, cleared at the start
of each step, and an assertion checks that every register read in a step was
written earlier in that step.

Ports
-----

The ports follow the unit contract. These points are specific to the engine:

* ``fin_valid_o`` rises when the finish instruction issues and stays high,
  with ``fin_req_o`` unchanged, up to and including the cycle of
  ``fin_done_i``. It is low in the cycle after. The engine takes ``deleted``
  from ``fin_rsp_i``.
* ``birth_det_i`` must be valid in the cycle of ``gate_done_i`` and stay
  valid to the end of the BIRTH step.
* ``trk_req_o`` always names the step's own client and slot. A read sets
  ``word_mask`` to all ones. Row 0 is never written.
* ``batch_ack_o`` is given by the instruction that waits for the batch, in
  the first cycle ``batch_valid_i`` is seen, and never without
  ``batch_valid_i``. GATE uses ``batch_last_i`` to leave its loop. The
  acknowledge is combinational from the issue decision, so the gate unit
  takes it into registers only. It starts the next batch in a freed latch set
  from the cycle after the acknowledge, and no path runs from the engine
  through the gate unit back into the engine.
* Every batch writes lane 0 first. No residual of batch k+2 of a step may
  arrive before batch k is acknowledged, which an assertion checks.
* ``dist_valid_o`` pulses exactly once per acknowledged GATE batch, in batch
  order, five cycles after the last distance instruction of the batch issues,
  with ``dist_o`` valid in every lane. Lanes outside ``batch_mask_i`` carry no
  meaning. Up to three acknowledged batches wait for their distances, and the
  engine relies on the gate unit not to offer a fourth. The gate unit counts
  these apart from a batch whose distances have arrived and whose passes it
  still inserts, so the next batch does not wait for that insertion.
* A GATE step without candidates receives no batch, only ``gate_done_i``.
  UPDATE with a match receives one residual for every lane, one batch with
  every lane and the last flag, and then ``gate_done_i``.
* PREDICT reports ``npd`` when any of its three RSQRT calls raised the flag,
  and ``below_rmin`` when MODEL raised it.
* The engine registers ``gate_done_i`` and ``gate_rsp_i`` and acts only on
  the registered copy, so no output and no lane issue depends on them in
  the same cycle. A step that waits for the gate unit passes its wait or
  ends one cycle after ``gate_done_i`` at the earliest. The response of the
  ``gate_done_i`` cycle is kept to the end of the step, for ``more``,
  ``rescan``, ``slot`` and ``proposals`` of the step response and for the
  detection and distance of an UPDATE's finish request.

Step programs
-------------

PREDICT reads rows 1 to 7 and writes rows 1 to 12 and 14 (rows 12 and 14
with the mask 0111, so the scan cursor is left alone). The MODEL call is
issued as soon as the translated position exists, early in ``A (P A^T)``. Once it returns, ``S00`` is formed
first, so the first RSQRT call goes out 21 cycles later, and the rest of
``S``, the factor and the record rows fill the waits of the three RSQRT calls.

GATE leaves its first two cycles free of track reads, so the gate unit's
two rows go out ahead of the engine's. It then reads rows 11 and 14 into
row buffers and broadcasts the inverse pivots and the inverse factor terms
from there. A batch then needs ten FMA operations in four dependent levels.
The program keeps two batches in flight in two register sets and issues one
batch every ten cycles without a stall: the first three operations of a
batch, the third level of the batch before, the rest of the first two
levels, and the last level of the batch before. The acknowledge rides on the
first operation. From the acknowledge of the
last batch to its distances takes 23 cycles.

UPDATE with a usable match reads rows 1 to 11, solves for the gain with the
stored factor, applies the Joseph form and writes rows 1 to 7. The gain is a
chain of ten dependent operations per row, so the residual, the state and
``C = P' - K (H P')`` for the gain columns already known are issued in its
gaps, and each row of ``C H^T`` starts as soon as its first column of ``C`` is
final. A refill read and a row write share an instruction with a move or a
capture. Every operation keeps its operands and its order of accumulation, so
the results are bit-identical to a plain sequence. UPDATE without one only
runs the finish phase.

BIRTH writes rows 1 to 7 of the new slot. Its SINCOS call takes the azimuth
of the birth detection in the cycle after ``gate_done_i``, and the constant
rows are written while the call runs. The gate unit reads the detection in
the cycle in which the engine accepts the step, one cycle ahead of the step
start, so the call goes out in the fourth cycle of the step.

ASSOC only runs the end instruction, and the gate unit does the work. Its
matching unit starts in the cycle in which the engine accepts the step and
reads the first list word there, so the first decision falls in the fourth
cycle of the step. The unit reports done in the cycle after its last
decision, and the step ends in the next cycle, on the registered done. A
step therefore takes five cycles more than the span from its first to its
last decision. Decisions follow each other every two cycles while the next
offer is at hand and up to every four cycles when its list word has to be
read first. A step that finds no proposer ends in its third cycle.

Because the matching reads the list store from the accept on, the scheduler
holds an ASSOC step back while the gate unit still writes the list of the
last GATE step, as it does for every step while the finish phase drains.
The wait lies between two steps and is charged to no client, so the cycles
of an ASSOC step do not depend on the step before it.

Row 14 holds the off-diagonal terms of the inverse factor ``M = L^-1``, which
only GATE reads:

====== ==================================
Word   Contents
====== ==================================
56     ``M21 = -L21 / (L11 L22)``
57     ``M31 = (L21 L32 / L22 - L31) / (L11 L33)``
58     ``M32 = -L32 / (L22 L33)``
59     not written
====== ==================================

Finish phase and output records
-------------------------------

The finish instruction hands the step's client and slot to the finish phase
of the track manager (``ovf_track_finish``). It uses the track port in the
cycles that the engine and the gate unit leave free, and runs these
sequences:

========== ==============================================================
Step       Finish sequence
========== ==============================================================
BIRTH      write row 0 (ID, status, detection), clear rows 8 to 15, copy
           rows 0 to 7
UPDATE     read row 0, apply M-of-N and the deletion rules, write words 1
           to 3 of row 0, copy rows 0 to 7
========== ==============================================================

A BIRTH is done in the cycle after its request is taken. An UPDATE is done
once row 0 is back, because the engine takes the deleted flag. A deleted
track writes nothing more and has no record. Everything after the done drains
behind the step.

The copy fills one of four record places per client in the output buffer
(``ovf_track_out``), which writes each record as one burst of 16 beats to
``OUT + 128 n``. A record takes its number when it begins, so the records of
a client keep the order of their finishes. A finish holds a place from its
request until its record begins, and frame control offers an UPDATE or a
BIRTH only while a place is free.

While the finish drains, an access of the engine or the gate unit to the rows
that it still writes or copies is held. The scheduler starts the next step
only after the drain, except for a BIRTH, which starts beside it. A BIRTH writes a slot that
was free, so it never meets the drained rows, and it asks for its own finish
at its end, long after the drain has had the 17 port cycles it needs. A step
therefore never waits for the track port or for an earlier finish, and its
cycle count does not depend on scheduling. Two assertions in ``ovf_top``
check this.

Results
-------

``make -f dv/engine/engine.mk test-engine`` compares SETUP, PREDICT, GATE,
UPDATE and BIRTH with a NumPy float64 model (relative error within 2e-5 of
the term's scale, 742 checks). It runs six times: with the measurement calls
at the latency limits of the specification (MODEL 48, RSQRT and SQRT 16,
SINCOS 40 cycles), at the latencies of the measurement unit (43, 13, 15, 23),
with a gate model that refills its latches without the residual latency,
with a gate model that fills the second latch set ahead of the acknowledge,
once at full pace and once with random pauses of up to two cycles between
residuals and no residual latency, and with the track port not ready in 30%
of the cycles.

The testbench models the other units as follows. The finish phase answers 22
cycles after a birth request and 18 after an update request, which is the
track manager's sequence with a free port. The gate unit model needs 8 cycles
from the step start to its first residual request. After each acknowledge it
requests one residual a cycle, the residuals arrive 6 cycles later, and the
batch is offered once all of them sit in the latches and fewer than two
acknowledged batches wait for distances. It reports done 3 cycles after the
last distance. The gate model that fills ahead requests the residuals of a
batch right after those of the batch before, those of batch k+2 only from the
acknowledge of batch k on, and lets three acknowledged batches wait.

Measured step lengths in cycles (largest of the steps of each kind):

============== ====== ===== ===== ====== ======
Step           Limits Unit  Fast  Ahead  Budget
============== ====== ===== ===== ====== ======
SETUP          57     57    57    57     150
PREDICT        231    223   231   231    240
GATE, 0 cand   14     14    6     14
GATE, 21 cand  83     83    63    71
GATE, 32 cand  99     99    79    81     90
ASSOC          4      4     4     4
UPDATE, hit    177    177   177   177    240
UPDATE, miss   20     20    20    20     40
BIRTH          85     68    85    85     50
============== ====== ===== ===== ====== ======

GATE and BIRTH do not meet their budgets.

* GATE with 32 candidates is set by the gate unit's pace. It offers a batch
  16 cycles after the previous acknowledge and its first one 24 cycles after
  the step start, and the last batch needs 23 cycles to its distances. With a
  gate that fills ahead the step takes 81 cycles.
* BIRTH waits for the detection (3 cycles), SINCOS (40 at the limit), three
  dependent FMA levels and two row writes (17 cycles), and the finish phase
  (22 cycles). The finish phase alone leaves 28 cycles for the rest, which is
  less than the SINCOS latency.

GATE in the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the top-level testbench the gate unit asks for its predicted-measurement
row in the step start cycle and for its window row in the next, both ahead
of the engine's reads, and starts the scan once both are back. A step of 32
candidates that all pass is then set by its distances. The fourth batch is
acknowledged about 29 cycles after the first, its distances arrive 23 cycles
later, and its eight passes enter the candidate list one a cycle.

The scan finds its first detection in two levels. Every 32nd stored range is
kept in a fence table in flops, and every second range of each block of 32
(the last of each pair) is kept as a range mark, one row of 16 marks per
block. As the window row arrives, its lower edge is compared with all
fences, and the marks of the block that opens at the last fence below the
edge are read. The read data is registered, and in the
scan's first cycle the marks are compared with the edge. The first read goes
to the first pair whose mark is not below the edge, so at most one detection
below the window is read. Marks at or past the stored count are ignored,
because the rows are not cleared between lists.

The store passes the fences and the stored count of the run buffer to the
gate unit from registers, one cycle behind the buffer selection and the
buffer's contents. A frame reads them from its GATE pass on, well after its
promotion and its load, so the delay costs no step time. The top level
checks this with ``a_list_copy_current``.

The two buffers of a client keep their marks in one RAM, with the buffer as
the top row bit. In the full build that is 64 rows of 512 bits, or 8 macros
of 64x64 for each client. The mark read of GATE always takes the port in its
cycle, and a mark write of the loading list waits in a register for the next
cycle without a read. The marks and the cycle of their read are the same as
with a RAM per buffer, so scan starts, step times and association results do
not change. A load counts as done only once its last mark is written. Mark
reads come once per GATE step and mark writes at most one in 4 cycles, so
the register never holds two writes (``a_held_mark_written``). A build of
256 detections, whose 8 rows of a buffer stay in flops, keeps a RAM per
buffer behind the same register.

The largest GATE steps of 32 candidates measured with ``+STEPLOG`` are:

=================================== ======
Scene                               Cycles
=================================== ======
``make steps`` scenes               84
``fence_at``, 32 of 36 pass         88
``fence_skip``, 32 of 36 pass       88
=================================== ======

In ``fence_at`` every window starts at the detection after a fence. In
``fence_skip`` the 32 detections from the fence on lie below the window. A
window whose first detection is the second of a pair costs one cycle more.
