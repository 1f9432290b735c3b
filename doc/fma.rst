Fused multiply-add
==================

The FMA computes ``(a*b) + c`` on IEEE 754-2008 binary32 operands with a
single rounding, in round to nearest even. Subnormal operands and results are
handled in full and never flushed to zero. Two sign controls negate the product
or the addend before the addition, so one unit serves ``a*b + c``,
``-(a*b) + c``, ``a*b - c`` and ``-(a*b) - c``.

The unit takes one operation a cycle and never stalls. Every operation leaves
exactly four cycles after it enters, so ``valid_o`` is ``valid_i`` delayed by
four cycles. Result and flags are valid in the cycle ``valid_o`` is asserted
and hold their value until the next result.

Ports
-----

==================== ====== ===== ==============================================
Port                 Dir    Width Description
==================== ====== ===== ==============================================
``clk_i``            in     1     Clock
``rst_ni``           in     1     Asynchronous reset, active low
``valid_i``          in     1     Operands are present
``a_i``              in     32    Multiplicand
``b_i``              in     32    Multiplier
``c_i``              in     32    Addend
``negate_product_i`` in     1     Use ``-(a*b)`` in place of ``a*b``
``negate_addend_i``  in     1     Use ``-c`` in place of ``c``
``valid_o``          out    1     Result and flags are present
``result_o``         out    32    Rounded result
``flags_o``          out    4     ``{invalid, overflow, underflow, inexact}``
==================== ====== ===== ==============================================

Only the valid pipeline is reset. The data registers load only
when their stage holds a valid operation, so their contents are undefined
after reset and between operations.

Results and flags
-----------------

Results and flags match softfloat's ``f32_mulAdd`` in round to nearest even
when the sign bits of ``a`` and ``c`` are flipped according to the sign controls
beforehand. The only exception is that every NaN result is the canonical NaN
described below.

======================= ==========================================================
Flag                    Raised when
======================= ==========================================================
invalid                 one of the cases listed under NaN results occurs
overflow                the rounded result exceeds the largest finite number and
                        is replaced by an infinity of the result sign
underflow               the result is tiny and inexact
inexact                 the returned result differs from the exact value,
                        including on overflow
======================= ==========================================================

Tininess is detected after rounding, as softfloat does by default. A nonzero
result is tiny when rounding it to 24 significant bits with an unbounded
exponent range gives a magnitude below 2\ :sup:`-126`. A result that rounds up
to the smallest normal number can therefore still raise underflow.

An exact zero sum of nonzero terms is ``+0``. When the product and the addend
are both zeros, the result is ``-0`` only if both are negative after the sign
controls. A zero product plus a nonzero addend returns the addend exactly.

NaN results
-----------

Every NaN result is the canonical quiet NaN ``0x7FC00000``, whatever the
payloads and signs of the input NaNs. The result is this NaN when any operand
is a NaN or when the operation is invalid.

The invalid flag is raised in exactly these cases:

- any operand is a signaling NaN,
- one factor is an infinity and the other is a zero, whatever the addend,
  including a quiet NaN addend,
- the product is an infinity and the addend is an infinity of the opposite
  sign after the sign controls.

A quiet NaN operand alone does not raise invalid, and neither does a zero or
infinite factor multiplied by a quiet NaN.

Pipeline
--------

The product is kept in carry-save form until the addend joins it. The addend
is aligned in a 76-bit field, above the 48-bit product when its exponent is
larger and shifted right otherwise. Addend bits shifted out of the field only
set a sticky bit.

===== =============================================================================
Stage Work
===== =============================================================================
1     Classify operands, pick the special result, compute the alignment shift and
      the exponent, align the addend, reduce the 24x24 partial products to a sum
      and a carry (3:2 tree)
2     Add the carry-save product and the aligned addend in one 77-bit adder
3     Take the magnitude of a negative difference, count leading zeros with the
      subnormal limit folded in, normalize
4     Round, pack, detect overflow and tininess, select the special result
===== =============================================================================

The leading-zero count is stopped where the result exponent would fall below
the smallest normal exponent, so a subnormal result leaves stage 3 already
aligned and rounds like a normal one.

Verification
------------

``make test-fma`` generates vectors with softfloatpy into ``build/fma`` and runs
them through a Verilator testbench. The testbench drives one operation a cycle
with random idle gaps and compares result and flags bit for bit. The vector
set holds

- 200,000 random vectors from a fixed seed, mixing uniform bit patterns, close
  product and addend exponents, small exponents, large exponents, every
  alignment distance and special operands, with random sign controls,
- every combination of 24 special operands (zeros, subnormals, smallest and
  largest normals, infinities, quiet and signaling NaNs with several payloads),
- exact and near cancellations, round-to-even ties with and without a sticky
  bit, results around the subnormal boundary and around the largest normal,
  NaN payloads in every operand and the invalid cases,

and every directed vector is run with all four sign-control settings.
