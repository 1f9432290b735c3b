Matrix engine
=============

The engine runs one step at a time on eight binary32 FMA lanes under a
microsequencer. Lanes 0 to 5 hold one row of a 6x6 matrix each, lane 6 holds
the state vector as a row and lane 7 does scalar work. A step starts with the
cycle after its acceptance (``step_start_o``) and ends with ``step_done_o``.
Its cycle count runs from the first to the last of these cycles, both
included. It depends only on the step's own data and on the latencies of the
units it calls, and it grows by one cycle for every cycle the track port is
not ready.

Lanes
-----

Each lane has an FMA with a latency of four cycles, a register file of 48
words, an operand register stage and a three-word residual latch. The latch is
copied into a second register when the batch is acknowledged, and FMA
operations read the copy, so the gate unit can refill the latch at once. The register
file has two read ports for the FMA and one read port for the broadcast bus.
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
* ``trk_req_o`` always names the step's own client and slot. A read sets
  ``word_mask`` to all ones. Row 0 is never written.
* ``batch_ack_o`` is given by the instruction that waits for the batch, in
  the first cycle ``batch_valid_i`` is seen, and never without
  ``batch_valid_i``. GATE uses ``batch_last_i`` to leave its loop.
* ``dist_valid_o`` pulses exactly once per acknowledged GATE batch, in batch
  order, five cycles after the last distance instruction of the batch issues,
  with ``dist_o`` valid in every lane. Lanes outside ``batch_mask_i`` carry no
  meaning. Up to two acknowledged batches wait for their distances, and the
  engine relies on the gate unit not to offer a third.
* A GATE step without candidates receives no batch, only ``gate_done_i``.
  UPDATE with a match receives one residual for every lane, one batch with
  every lane and the last flag, and then ``gate_done_i``.
* PREDICT reports ``npd`` when any of its three RSQRT calls raised the flag,
  and ``below_rmin`` when MODEL raised it.

Step programs
-------------

PREDICT reads rows 1 to 7 and writes rows 1 to 12 and 14 (rows 12 and 14
with the mask 0111, so the scan cursor is left alone). The MODEL call is
issued in the middle of ``A (P A^T)``. Once it returns, ``S00`` is formed
first, so the first RSQRT call goes out 21 cycles later, and the rest of
``S``, the factor and the record rows fill the waits of the three RSQRT calls.

GATE reads rows 11 and 14 into row buffers and broadcasts the inverse pivots
and the inverse factor terms from there. A batch then needs nine FMA
operations in four dependent levels. The program keeps two batches in flight
in two register sets, so the second half of one batch issues beside the first
half of the next. UPDATE with a usable match reads rows 1 to 11, solves for
the gain with the stored factor, applies the Joseph form and writes rows 1 to
7. UPDATE without one only runs the finish phase. BIRTH writes rows 1 to 7 of
the new slot.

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

Results
-------

``make -f dv/engine/engine.mk test-engine`` compares SETUP, PREDICT, GATE,
UPDATE and BIRTH with a NumPy float64 model (relative error within 2e-5 of
the term's scale, 742 checks). It runs four times: with the measurement calls
at the latency limits of the specification (MODEL 48, RSQRT and SQRT 16,
SINCOS 40 cycles), at the latencies of the measurement unit (43, 13, 15, 23),
with a gate model that refills its latches without the residual latency, and
with the track port not ready in 30% of the cycles.

The testbench models the other units as follows. The finish phase answers 22
cycles after a birth request and 18 after an update request, which is the
track manager's sequence with a free port. The gate unit model needs 8 cycles
from the step start to its first residual request. After each acknowledge it
requests one residual a cycle, the residuals arrive 6 cycles later, and the
batch is offered once all of them sit in the latches and fewer than two
acknowledged batches wait for distances. It reports done 3 cycles after the
last distance.

Measured step lengths in cycles (largest of the steps of each kind):

============== ====== ===== ===== ======
Step           Limits Unit  Fast  Budget
============== ====== ===== ===== ======
SETUP          57     57    57    150
PREDICT        236    228   236   240
GATE, 0 cand   14     14    6
GATE, 21 cand  86     86    67
GATE, 32 cand  104    104   85    90
ASSOC          4      4     4     10
UPDATE, hit    227    227   227   240
UPDATE, miss   20     20    20    40
BIRTH          86     69    86    50
============== ====== ===== ===== ======

GATE and BIRTH do not meet their budgets.

* GATE with 32 candidates is set by the gate unit's pace. It offers a batch
  16 cycles after the previous acknowledge and its first one 24 cycles after
  the step start, and the last batch needs 22 cycles to its distances. With a
  gate that refills its latches at once the step takes 85 cycles.
* BIRTH waits for the detection (4 cycles), SINCOS (40 at the limit), three
  dependent FMA levels and two row writes (17 cycles), and the finish phase
  (22 cycles). The finish phase alone leaves 28 cycles for the rest, which is
  less than the SINCOS latency.
