#!/usr/bin/env python3
import argparse
import itertools
import random
import sys

import softfloatpy as sf

SEED = 20250611
RANDOM_COUNT = 200_000
MAX_IDLE = 3

SIGN = 0x8000_0000
EXP_SHIFT = 23
FRAC_MASK = 0x7F_FFFF
CANONICAL_NAN = 0x7FC0_0000

FLAG_BITS = (
    (sf.ExceptionFlag.INVALID, 3),
    (sf.ExceptionFlag.OVERFLOW, 2),
    (sf.ExceptionFlag.UNDERFLOW, 1),
    (sf.ExceptionFlag.INEXACT, 0),
)

CONTROLS = ((0, 0), (0, 1), (1, 0), (1, 1))


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def make(sign, exponent, fraction):
    return (sign << 31) | (exponent << EXP_SHIFT) | fraction


def reference(a, b, c, negate_product, negate_addend):
    """The sign controls flip the operand signs before the call."""
    sf.set_exception_flags(0)
    result = sf.f32_mul_add(
        to_float(a ^ (SIGN if negate_product else 0)),
        to_float(b),
        to_float(c ^ (SIGN if negate_addend else 0)),
    )
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raised & flag:
            flags |= 1 << bit
    bits = to_bits(result)
    if (bits >> EXP_SHIFT) & 0xFF == 0xFF and bits & FRAC_MASK:
        bits = CANONICAL_NAN
    return bits, flags


# Directed sets


SPECIAL_VALUES = [
    0x0000_0000, 0x8000_0000,  # zeros
    0x0000_0001, 0x8000_0001,  # smallest subnormal
    0x007F_FFFF, 0x8040_0000,  # largest and middle subnormal
    0x0080_0000, 0x8080_0000,  # smallest normal
    0x3F80_0000, 0xBF80_0000,  # one
    0x3FC0_0000, 0x3F80_0001,
    0x1F80_0000, 0x5F80_0000,  # 2**-64 and 2**64
    0x7F7F_FFFF, 0xFF7F_FFFF,  # largest normal
    0x7F80_0000, 0xFF80_0000,  # infinities
    0x7FC0_0000, 0xFFC1_2345, 0x7FFF_FFFF,  # quiet NaNs
    0x7F80_0001, 0xFFA0_0000, 0x7FBF_FFFF,  # signaling NaNs
]


def special_triples():
    return itertools.product(SPECIAL_VALUES, repeat=3)


def cancellation_triples(rng, count):
    """Products minus their rounded value or a neighbour of it."""
    triples = []
    for _ in range(count):
        # Twelve-bit mantissas give exact products
        if rng.getrandbits(1):
            fa, fb = rng.getrandbits(11) << 12, rng.getrandbits(11) << 12
        else:
            fa, fb = rng.getrandbits(23), rng.getrandbits(23)
        ea = rng.randint(100, 154)
        eb = rng.randint(100, 154)
        a = make(rng.getrandbits(1), ea, fa)
        b = make(rng.getrandbits(1), eb, fb)
        product = to_bits(sf.f32_mul(to_float(a), to_float(b)))
        c = (product ^ SIGN) + rng.choice((0, 0, 0, 1, -1, 2))
        triples.append((a, b, c & 0xFFFF_FFFF))
    return triples


def tie_triples(rng, count):
    """Exact sums halfway between two neighbours, with and without a sticky bit."""
    triples = []
    for _ in range(count):
        exponent = rng.randint(30, 220)
        c = make(rng.getrandbits(1), exponent, rng.getrandbits(23))
        half_ulp = exponent - 24
        a = make(0, half_ulp, 0)
        b = 0x3F80_0000 | rng.choice((0, 0, 0x40_0000, 1))
        triples.append((a, b, c))
        # Odd products of 25 significant bits land exactly on a tie
        x = rng.getrandbits(12) | 0x800 | 1
        y = rng.getrandbits(13) | 0x1000 | 1
        while (x * y).bit_length() != 25:
            x = rng.getrandbits(12) | 0x800 | 1
            y = rng.getrandbits(13) | 0x1000 | 1
        ea = rng.randint(64, 190)
        eb = rng.randint(64, 190)
        a = make(rng.getrandbits(1), ea, (x << (23 - 11)) & FRAC_MASK)
        b = make(rng.getrandbits(1), eb, (y << (23 - 12)) & FRAC_MASK)
        triples.append((a, b, rng.choice((0, SIGN, 1, SIGN | 1))))
    return triples


def subnormal_triples(rng, count):
    """Products and sums at the subnormal boundary, ties included."""
    triples = []
    for _ in range(count):
        ea = rng.randint(1, 126)
        eb = max(1, min(254, 126 - ea + rng.randint(-26, 3)))
        a = make(rng.getrandbits(1), ea, rng.getrandbits(23))
        b = make(rng.getrandbits(1), eb, rng.getrandbits(23))
        c_kind = rng.randrange(4)
        if c_kind == 0:
            c = rng.choice((0, SIGN))
        elif c_kind == 1:
            c = make(rng.getrandbits(1), 0, rng.getrandbits(23))
        elif c_kind == 2:
            c = make(rng.getrandbits(1), rng.randint(1, 3), rng.getrandbits(23))
        else:
            # Largest subnormal plus or minus a product near half an ulp
            c = make(rng.getrandbits(1), 0, FRAC_MASK - rng.getrandbits(2))
        triples.append((a, b, c))
    return triples


def overflow_triples(rng, count):
    """Results around the largest normal and past it."""
    triples = []
    for _ in range(count):
        ea = rng.randint(127, 254)
        eb = max(1, min(254, 254 - ea + 127 + rng.randint(-2, 1)))
        a = make(rng.getrandbits(1), ea, rng.getrandbits(23))
        b = make(rng.getrandbits(1), eb, rng.getrandbits(23))
        c = rng.choice((0, 0x7F7F_FFFF, 0xFF7F_FFFF, 0x7300_0000, 0xF300_0000,
                        make(rng.getrandbits(1), rng.randint(200, 254), rng.getrandbits(23))))
        triples.append((a, b, c))
    # Largest normal plus half an ulp rounds to infinity
    triples.append((0x7F7F_FFFF, 0x3F80_0000, 0x7300_0000))
    triples.append((0x7F7F_FFFF, 0x3F80_0000, 0x72FF_FFFF))
    triples.append((0x7F7F_FFFF, 0x3F80_0000, 0x7300_0001))
    return triples


def nan_triples(rng, count):
    """NaN payloads of both kinds in every operand, and the invalid cases."""
    triples = []
    for _ in range(count):
        triple = [rng.getrandbits(32) for _ in range(3)]
        position = rng.randrange(3)
        quiet = rng.getrandbits(1)
        payload = rng.getrandbits(22)
        if not quiet and payload == 0:
            payload = 1
        triple[position] = make(rng.getrandbits(1), 0xFF, (quiet << 22) | payload)
        triples.append(tuple(triple))
    infinities = (0x7F80_0000, 0xFF80_0000)
    zeros = (0x0000_0000, 0x8000_0000)
    addends = (0x3F80_0000, 0x7FC0_0000, 0x7F80_0001, 0x7F80_0000, 0xFF80_0000, 0)
    for inf, zero, c in itertools.product(infinities, zeros, addends):
        triples.append((inf, zero, c))
        triples.append((zero, inf, c))
        triples.append((inf, 0x4000_0000, c))
    return triples


# Random set


def random_operand(rng, low, high):
    return make(rng.getrandbits(1), rng.randint(low, high), rng.getrandbits(23))


def random_triple(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return tuple(rng.getrandbits(32) for _ in range(3))
    if kind == 1:
        # Addend exponent near the product exponent for cancellation
        a = random_operand(rng, 64, 190)
        b = random_operand(rng, 64, 190)
        ec = ((a >> EXP_SHIFT) & 0xFF) + ((b >> EXP_SHIFT) & 0xFF) - 127 + rng.randint(-2, 2)
        ec = max(1, min(254, ec))
        return a, b, make(rng.getrandbits(1), ec, rng.getrandbits(23))
    if kind == 2:
        # Small exponents for subnormal products and addends
        a = random_operand(rng, 0, 100)
        b = random_operand(rng, 0, 154)
        return a, b, random_operand(rng, 0, 30)
    if kind == 3:
        # Large exponents for overflow
        a = random_operand(rng, 150, 254)
        b = random_operand(rng, 100, 254)
        return a, b, random_operand(rng, 150, 254)
    if kind == 4:
        # Moderate values with every alignment distance
        a = random_operand(rng, 100, 154)
        b = random_operand(rng, 100, 154)
        return a, b, random_operand(rng, 40, 220)
    # Mixed with special values
    triple = [random_operand(rng, 1, 254) for _ in range(3)]
    triple[rng.randrange(3)] = rng.choice(SPECIAL_VALUES)
    return tuple(triple)


def main():
    parser = argparse.ArgumentParser(description="binary32 FMA vectors from softfloatpy")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--random", type=int, default=RANDOM_COUNT)
    args = parser.parse_args()

    if sf.get_tininess_mode() != sf.TininessMode.AFTER_ROUNDING:
        sys.exit("softfloatpy does not detect tininess after rounding")
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)

    rng = random.Random(args.seed)
    vectors = []
    directed = list(special_triples())
    directed += cancellation_triples(rng, 2000)
    directed += tie_triples(rng, 2000)
    directed += subnormal_triples(rng, 4000)
    directed += overflow_triples(rng, 2000)
    directed += nan_triples(rng, 1000)
    for triple in directed:
        for controls in CONTROLS:
            vectors.append(triple + controls)
    for _ in range(args.random):
        vectors.append(random_triple(rng) + rng.choice(CONTROLS))

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"{len(vectors)}\n")
        for a, b, c, negate_product, negate_addend in vectors:
            result, flags = reference(a, b, c, negate_product, negate_addend)
            idle = rng.randint(0, MAX_IDLE) if rng.random() < 0.25 else 0
            control = (negate_product << 1) | negate_addend
            out.write(f"{idle:x} {a:08x} {b:08x} {c:08x} {control:x} {result:08x} {flags:x}\n")
    print(f"wrote {len(vectors)} vectors to {args.output}")


if __name__ == "__main__":
    main()
