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
words, an operand register stage and a three-word residual latch. The register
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
batch (or branch when the gate unit is done instead), wait for the gate unit,
wait for the measurement unit and end.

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

* ``fin_valid_o`` is a one-cycle pulse with ``fin_req_o``. The engine then
  waits for ``fin_done_i`` and takes ``deleted`` from ``fin_rsp_i``.
* ``trk_req_o`` always names the step's own client and slot. A read sets
  ``word_mask`` to all ones. Row 0 is never written.
* ``dist_valid_o`` pulses once per batch, five cycles after the last
  distance instruction issues, with ``dist_o`` valid in every lane. Lanes
  outside ``batch_mask_i`` carry no meaning.
* ``batch_ack_o`` is given once the last latch word of the batch has been
  read. The latches may be written again from the next cycle on.
* PREDICT reports ``npd`` when any of its three RSQRT calls raised the flag,
  and ``below_rmin`` when MODEL raised it.

Step programs
-------------

PREDICT reads rows 1 to 7 and writes rows 1 to 12 (row 12 with the mask
0111, so the scan cursor is left alone). The MODEL call is issued in the
middle of ``A (P A^T)``, and the record rows are written while the three
RSQRT calls of the Cholesky factor run. GATE reads the factor terms into row
buffers and broadcasts them from there, so a batch needs only its two
latch copies and nine FMA operations. UPDATE with a usable match reads
rows 1 to 11, solves for the gain with the stored factor, applies the Joseph
form and writes rows 1 to 7. UPDATE without one only runs the finish phase.
BIRTH writes rows 1 to 7 of the new slot.

Results
-------

``make -f dv/engine/engine.mk test-engine`` compares SETUP, PREDICT, GATE,
UPDATE and BIRTH with a NumPy float64 model (relative error within 2e-5 of
the term's scale, 680 checks), once with a free track port and once with the
port not ready in 30% of the cycles. The measurement model answers at the
latency limits of the specification (MODEL 48, RSQRT and SQRT 16, SINCOS 40
cycles). Measured step lengths in cycles:

============= ======== ======
Step          Measured Budget
============= ======== ======
SETUP         57       none
PREDICT       252      240
GATE, 21 cand 100      90 for 32
PICK          5        10
UPDATE, hit   213      240
BIRTH         71       50
============= ======== ======

The UPDATE figure is the longest of three steps with a match. Steps without a
match are not reported separately. The GATE figure includes the testbench's
gate model, which writes the residuals of a batch one lane per cycle before
it offers the batch.

PREDICT, GATE and BIRTH do not meet their budgets yet. GATE runs its batches
one after the other (about 26 cycles each) and BIRTH waits for the full
SINCOS latency before its three dependent FMA operations.
