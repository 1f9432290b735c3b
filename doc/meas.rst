Measurement unit
================

The measurement unit serves the engine with one function call at a time and
runs the residual pipeline for the gating unit beside it. A call is accepted
while ``req_ready_o`` is high, and ``rsp_valid_o`` pulses after the fixed
latency of its function. ``rsp_o`` holds its value until the next call is
accepted, and words that a function does not return read as zero.

The functions share one datapath: a multiplier and an adder on a wide
floating-point format (32-bit mantissa, 12-bit exponent), a reciprocal and
square-root unit built from a 256-entry seed table and a cubic series, an
octant stage for atan2 and an argument reduction for sine and cosine. Each
function is a fixed micro-program, so its latency does not depend on the data.
Every result is rounded once to binary32, to nearest even.

.. list-table:: Functions
   :header-rows: 1

   * - Function
     - Operands
     - Results
     - Latency (cycles)
   * - MODEL
     - px, py, vx, vy, and ex, ey, r_min of the client
     - words 0 to 9 in the order of ``ovf_meas_out_e``
     - 43
   * - RSQRT
     - x
     - 1/sqrt(x) in word 0
     - 13
   * - RECIP
     - x
     - 1/x in word 0
     - 13
   * - SQRT
     - x
     - sqrt(x) in word 0
     - 15
   * - SINCOS
     - x
     - cos(x) in word 0, sin(x) in word 1
     - 23

The latency counts from the clock edge that accepts the request to the edge at
which ``rsp_valid_o`` is first sampled high.

MODEL
~~~~~

MODEL returns ``r = sqrt(px^2 + py^2)``, ``atan2(py, px)``,
``vr = (px (vx - ex) + py (vy - ey)) / r``, ``1/r`` and the Jacobian terms
``px/r``, ``py/r``, ``-py/r^2``, ``px/r^2``, ``((vx - ex) - vr px/r)/r`` and
``((vy - ey) - vr py/r)/r``. Intermediate values are kept in the wide format,
so ``px^2 + py^2`` never overflows or underflows for finite operands. The flag
is set when the returned range, compared as a binary32 number, is below
``r_min``.

Special cases are handled as follows:

* If any of px, py, vx, vy, ex or ey is infinite or a NaN, every word is the
  canonical NaN and the flag is clear.
* At ``px = py = 0`` the range is +0, ``1/r`` is +inf, the azimuth follows
  the IEEE 754 rules for atan2 of signed zeros, and the radial velocity and
  the Jacobian terms are NaN.
* A result beyond the binary32 range is returned as a signed infinity, and a
  tiny one is rounded to a subnormal or zero.

Single-operand functions
~~~~~~~~~~~~~~~~~~~~~~~~

Subnormal operands and results are computed exactly like normal ones, and
nothing is flushed to zero.

.. list-table:: Special operands
   :header-rows: 1

   * - Operand
     - RSQRT
     - RECIP
     - SQRT
   * - +0 or -0
     - NaN, flag
     - +inf or -inf
     - +0 or -0
   * - +inf
     - NaN, flag
     - +0
     - +inf
   * - negative, -inf
     - NaN, flag
     - 1/x, -0 for -inf
     - NaN
   * - NaN
     - NaN, flag
     - NaN
     - NaN

Every NaN result is the canonical quiet NaN 0x7FC00000. The flag of RECIP and
SQRT is always clear.

SINCOS is correct for ``|x| <= 4``, which covers [-pi, pi] with margin. For
``|x| > 4``, an infinity or a NaN both words are the canonical NaN and the
flag is set. The reduction subtracts a multiple of pi/2 held to 61 fraction
bits, so results near the zeros of sine and cosine keep their relative
accuracy.

Accuracy
~~~~~~~~

The bounds hold for every finite operand, subnormals included, and for every
result, subnormal results included (the ulp there is 2^-149). No absolute
bound is needed for small results.

.. list-table:: Error bounds
   :header-rows: 1

   * - Result
     - Bound
     - Worst measured
   * - sqrt, SQRT and MODEL range
     - 1 ulp
     - 0.51 ulp
   * - 1/x
     - 1 ulp
     - 0.51 ulp
   * - 1/sqrt(x), MODEL 1/r
     - 2 ulp
     - 0.51 ulp
   * - atan2 (MODEL azimuth)
     - 2 ulp
     - 0.51 ulp
   * - sine and cosine on [-4, 4]
     - 2 ulp
     - 0.51 ulp
   * - MODEL px/r, py/r, -py/r^2, px/r^2
     - 2 ulp
     - 0.52 ulp

The radial velocity and the last two Jacobian terms subtract nearly equal
quantities for many geometries. Their error is bounded by 2 ulp or by
``2^-25`` times the sum of the magnitudes of the terms, whichever is larger.

Residual pipeline
~~~~~~~~~~~~~~~~~

The pipeline accepts one request per cycle and returns it exactly
``ResidualLatency`` (6) cycles later with ``lane`` and ``all_lanes``
unchanged. It has no back-pressure.

* ``y0 = z0 - h0`` and ``y2 = z2 - h2``, each one binary32 subtraction
  rounded to nearest even.
* ``y1``: with ``d = z1 - h1`` rounded, ``d - 2pi`` if ``d >= pi``,
  ``d + 2pi`` if ``d < -pi``, and ``d`` otherwise. Here pi is 0x40490FDB and
  2pi is 0x40C90FDB, and the correction is a second rounded addition.
* Subnormals are kept, an exact zero difference is +0 (``-0 - +0`` gives
  -0), and every NaN is 0x7FC00000. An infinite ``d`` is not wrapped into
  range (``+inf - 2pi`` is +inf).

Verification
~~~~~~~~~~~~

The testbench in ``dv/meas`` drives calls and residuals at the same time with
random gaps. Expected values come from a NumPy model in float64 for the
calls and in float32 arithmetic for the residuals, which must match bit for
bit. The stimulus holds a fixed-seed random set, every power of two, random
subnormals, the largest finite number, atan2 on both axes, both diagonals and
near-axis angles in every quadrant, sine and cosine on both sides of every
multiple of pi/4 up to 4, and azimuth differences just inside and outside plus
and minus pi. Run it with ``make -f dv/meas/meas.mk test-meas``.
