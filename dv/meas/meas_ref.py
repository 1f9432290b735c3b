#!/usr/bin/env python3
"""Stimulus and float64 expected values for the measurement unit testbench."""
import math
import sys

import numpy as np

SEED = 20240611
F32_MAX = float(np.finfo(np.float32).max)
PI32 = np.float32(np.uint32(0x40490FDB).view(np.float32))
TWO_PI32 = np.float32(np.uint32(0x40C90FDB).view(np.float32))
CANONICAL_NAN = 0x7FC00000
DONT_CARE = 2

# Categories, also the order of the summary printed by the testbench
CAT = {"recip": 1, "sqrt": 2, "rsqrt": 3, "cos": 4, "sin": 5, "range": 6, "azimuth": 7,
       "doppler": 8, "inv_range": 9, "jac0": 10, "jac1": 11, "jac2": 12, "jac3": 13,
       "jac4": 14, "jac5": 15}
FUNC = {"model": 0, "rsqrt": 1, "recip": 2, "sqrt": 3, "sincos": 4}

rng = np.random.default_rng(SEED)


def bits32(value):
    return int(np.float32(value).view(np.uint32))


def f32(bits):
    return np.uint32(bits).view(np.float32)


def bits64(value):
    return int(np.float64(value).view(np.uint64))


def random_finite(count, lo_exp=-149, hi_exp=127):
    """Random binary32 values spread over the given binary exponents."""
    out = []
    while len(out) < count:
        words = rng.integers(0, 2**32, 2 * count + 8, dtype=np.uint64).astype(np.uint32)
        with np.errstate(all="ignore"):
            values = words.view(np.float32).astype(np.float64)
            exps = np.floor(np.log2(np.abs(values)))
        keep = np.isfinite(values) & ((values == 0) | ((exps >= lo_exp) & (exps <= hi_exp)))
        out += [int(w) for w in words[keep]]
    return out[:count]


def log_uniform(count, lo_exp, hi_exp, signed=True):
    mags = 2.0 ** rng.uniform(lo_exp, hi_exp, count)
    signs = rng.choice([-1.0, 1.0], count) if signed else np.ones(count)
    return [bits32(s * m) for s, m in zip(signs, mags)]


def edge_values():
    words = []
    for e in range(-149, 128):
        words.append(bits32(2.0**e))
    words += [0x00000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF, 0x3F800000, 0x3F800001,
              0x3FFFFFFF, 0x40000000, 0x3F7FFFFF, 0x00400000, 0x00000003]
    words += [int(w) for w in rng.integers(1, 0x00800000, 300)]
    return words


class Writer:
    def __init__(self, path):
        self.handle = open(path, "w")
        self.count = 0

    def call(self, func, operands, ctx, client, flag, expected):
        """expected: list of (reference float64, absolute tolerance, category)."""
        expected = expected + [(0.0, 0.0, 0)] * (10 - len(expected))
        fields = [f"{FUNC[func]:x}", f"{client:x}"]
        fields += [f"{w:08x}" for w in operands + [0] * (4 - len(operands))]
        fields += [f"{w:08x}" for w in ctx]
        fields.append(f"{flag:x}")
        for ref, tol, cat in expected:
            fields += [f"{bits64(ref):016x}", f"{bits64(tol):016x}", f"{cat:x}"]
        self.handle.write(" ".join(fields) + "\n")
        self.count += 1


def default_ctx():
    return [bits32(rng.uniform(-50, 50)), bits32(rng.uniform(-50, 50)),
            bits32(rng.uniform(0, 100))]


def single_calls(out):
    words = random_finite(6000) + edge_values()
    words += [w | 0x80000000 for w in edge_values()[::7]]
    specials = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                0xFFC12345, 0xBF800000, 0x80000001]
    for word in words + specials:
        x = float(f32(word))
        client = int(rng.integers(0, 4))
        ctx = default_ctx()
        with np.errstate(all="ignore"):
            recip = 1.0 / x if x != 0 else math.copysign(math.inf, x)
            root = np.sqrt(np.float64(x)) if not x < 0 else math.nan
            positive = np.isfinite(x) and x > 0
            rsqrt = 1.0 / math.sqrt(x) if positive else math.nan
        out.call("recip", [word], ctx, client, 0, [(recip, 0.0, CAT["recip"])])
        out.call("sqrt", [word], ctx, client, 0, [(float(root), 0.0, CAT["sqrt"])])
        out.call("rsqrt", [word], ctx, client, 0 if positive else 1,
                 [(rsqrt, 0.0, CAT["rsqrt"])])


def sincos_calls(out):
    words = [bits32(v) for v in rng.uniform(-math.pi, math.pi, 4000)]
    words += [bits32(v) for v in rng.uniform(-4, 4, 2000)]
    words += log_uniform(1000, -149, -2)
    for k in range(-5, 6):
        centre = np.float32(k * math.pi / 4)
        for step in range(-3, 4):
            value = centre
            for _ in range(abs(step)):
                value = np.nextafter(value, np.float32(math.copysign(10, step)))
            words.append(bits32(value))
    words += [bits32(PI32), bits32(-PI32), 0x00000000, 0x80000000, 0x00000001, 0x80000001,
              0x40800000, 0xC0800000, 0x407FFFFF, 0x3C000000, 0x3BFFFFFF, 0x3C000001]
    words += [w for w in edge_values() if f32(w) <= 4][::3]
    out_of_range = [0x40800001, 0xC0800001, 0x42C80000, 0x7F800000, 0xFF800000, 0x7FC00000]
    for word in words + out_of_range:
        x = float(f32(word))
        bad = not (np.isfinite(x) and abs(x) <= 4)
        if bad:
            expected = [(math.nan, 0.0, CAT["cos"]), (math.nan, 0.0, CAT["sin"])]
        else:
            expected = [(math.cos(x), 0.0, CAT["cos"]), (math.sin(x), 0.0, CAT["sin"])]
        out.call("sincos", [word], default_ctx(), int(rng.integers(0, 4)), int(bad), expected)


def model_expected(px, py, vx, vy, ex, ey, r_min):
    with np.errstate(all="ignore"):
        p = np.array([px, py, vx, vy, ex, ey], dtype=np.float64)
        px, py, vx, vy, ex, ey = p
        r = math.hypot(px, py)
        dvx = vx - ex
        dvy = vy - ey
        u = 1.0 / r if r != 0 else math.inf
        vr = (px * dvx + py * dvy) * u if r != 0 else math.nan
        j0 = px * u if r != 0 else math.nan
        j1 = py * u if r != 0 else math.nan
        j2 = -py * u * u if r != 0 else math.nan
        j3 = px * u * u if r != 0 else math.nan
        j4 = (dvx - vr * j0) * u if r != 0 else math.nan
        j5 = (dvy - vr * j1) * u if r != 0 else math.nan
        az = math.atan2(py, px)
        eps = 2.0**-25
        if r != 0:
            vr_scale = (abs(px) * (abs(vx) + abs(ex)) + abs(py) * (abs(vy) + abs(ey))) * u
            j4_scale = ((abs(vx) + abs(ex)) + vr_scale * abs(j0)) * u
            j5_scale = ((abs(vy) + abs(ey)) + vr_scale * abs(j1)) * u
        else:
            vr_scale = j4_scale = j5_scale = 0.0
    expected = [(r, 0.0, CAT["range"]), (az, 0.0, CAT["azimuth"]),
                (vr, eps * vr_scale, CAT["doppler"]), (u, 0.0, CAT["inv_range"]),
                (j0, 0.0, CAT["jac0"]), (j1, 0.0, CAT["jac1"]), (j2, 0.0, CAT["jac2"]),
                (j3, 0.0, CAT["jac3"]), (j4, eps * j4_scale, CAT["jac4"]),
                (j5, eps * j5_scale, CAT["jac5"])]
    r32 = float(np.float32(r)) if r < F32_MAX else math.inf
    flag = int(r32 < r_min)
    if abs(r - r_min) <= 2.0**-21 * r_min:
        flag = DONT_CARE
    return expected, flag


def model_call(out, pos, vel, ego, r_min_word):
    r_min = float(f32(r_min_word))
    values = [float(f32(w)) for w in pos + vel + ego]
    expected, flag = model_expected(*values, r_min)
    client = int(rng.integers(0, 4))
    out.call("model", pos + vel, ego + [r_min_word], client, flag, expected)


def model_calls(out):
    def vel():
        return [bits32(v) for v in rng.uniform(-100, 100, 2)]

    def ego():
        return [bits32(v) for v in rng.uniform(-50, 50, 2)]

    for _ in range(3000):
        pos = [bits32(v) for v in rng.uniform(-2000, 2000, 2)]
        model_call(out, pos, vel(), ego(), bits32(rng.uniform(0, 100)))
    for _ in range(2000):
        model_call(out, log_uniform(2, -149, 127), vel(), ego(), bits32(rng.uniform(0, 10)))
    for _ in range(1000):
        model_call(out, log_uniform(2, -20, 20), log_uniform(2, -20, 20),
                   log_uniform(2, -20, 20), bits32(rng.uniform(0, 1)))
    # axes, diagonals and near-axis angles in every quadrant
    mags = [2.0**e for e in (-149, -140, -126, -60, -1, 0, 7, 60, 126, 127)] + [F32_MAX]
    zeros = [0x00000000, 0x80000000]
    for m in mags:
        for sx in (1.0, -1.0):
            for z in zeros:
                model_call(out, [bits32(sx * m), z], vel(), ego(), bits32(1.0))
                model_call(out, [z, bits32(sx * m)], vel(), ego(), bits32(1.0))
            for sy in (1.0, -1.0):
                model_call(out, [bits32(sx * m), bits32(sy * m)], vel(), ego(), bits32(1.0))
                for ratio in (2.0**-24, 2.0**-12, 0.999, 1.001, 2.0**12):
                    other = min(m * ratio, F32_MAX)
                    model_call(out, [bits32(sx * m), bits32(sy * other)], vel(), ego(),
                               bits32(0.5))
    for zx in zeros:
        for zy in zeros:
            model_call(out, [zx, zy], vel(), ego(), bits32(1.0))
            model_call(out, [zx, zy], vel(), ego(), bits32(0.0))
    # range on both sides of r_min
    for _ in range(200):
        pos = [bits32(v) for v in rng.uniform(-10, 10, 2)]
        r = math.hypot(float(f32(pos[0])), float(f32(pos[1])))
        model_call(out, pos, vel(), ego(), bits32(r * (1 + rng.choice([-1e-5, 1e-5]))))
    # non-finite operands give NaN everywhere
    for bad in (0x7F800000, 0xFF800000, 0x7FC00000):
        nan_expected = [(math.nan, 0.0, c) for c in range(CAT["range"], CAT["jac5"] + 1)]
        for slot in range(4):
            operands = [bits32(3.0), bits32(4.0), bits32(1.0), bits32(1.0)]
            operands[slot] = bad
            out.call("model", operands, default_ctx(), 1, 0, nan_expected)


def wrap(d):
    if np.isnan(d):
        return d
    if d >= PI32:
        return np.float32(d - TWO_PI32)
    if d < -PI32:
        return np.float32(d + TWO_PI32)
    return d


def canonical(value):
    return CANONICAL_NAN if np.isnan(value) else bits32(value)


def residuals(path):
    rows = []
    specials = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001,
                0x80000001, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000]
    for i in range(20000):
        kind = i % 4
        if kind == 0:
            z = [rng.uniform(0, 2000), rng.uniform(-math.pi, math.pi), rng.uniform(-100, 100)]
            h = [rng.uniform(0, 2000), rng.uniform(-math.pi, math.pi), rng.uniform(-100, 100)]
            zw = [bits32(v) for v in z]
            hw = [bits32(v) for v in h]
        elif kind == 1:
            zw = random_finite(3)
            hw = random_finite(3)
            for j in range(3):
                if rng.random() < 0.5:
                    hw[j] = (zw[j] & 0xFF800000) | int(rng.integers(0, 2**23))
        elif kind == 2:
            zw = [int(rng.choice(specials + random_finite(1))) for _ in range(3)]
            hw = [int(rng.choice(specials + random_finite(1))) for _ in range(3)]
        else:
            # azimuth differences just inside and outside plus and minus pi
            h1 = np.float32(rng.uniform(-math.pi, math.pi))
            target = PI32 if rng.random() < 0.5 else -PI32
            z1 = np.float32(h1 + target)
            for _ in range(int(rng.integers(0, 4))):
                z1 = np.nextafter(z1, np.float32(rng.choice([-10, 10])))
            zw = [bits32(rng.uniform(0, 100)), bits32(z1), bits32(rng.uniform(-9, 9))]
            hw = [bits32(rng.uniform(0, 100)), bits32(h1), bits32(rng.uniform(-9, 9))]
        with np.errstate(all="ignore"):
            y = [f32(zw[j]) - f32(hw[j]) for j in range(3)]
            y[1] = wrap(y[1])
        lane = int(rng.integers(0, 8))
        all_lanes = int(rng.random() < 0.1)
        rows.append(zw + hw + [lane, all_lanes] + [canonical(v) for v in y])
    rows.append([0, bits32(PI32), 0, 0, 0, 0, 0, 0] + [0, canonical(wrap(PI32)), 0])
    with open(path, "w") as handle:
        for row in rows:
            handle.write(" ".join(f"{w:08x}" for w in row) + "\n")
    return len(rows)


def main():
    out_dir = sys.argv[1]
    writer = Writer(f"{out_dir}/calls.txt")
    single_calls(writer)
    sincos_calls(writer)
    model_calls(writer)
    writer.handle.close()
    count = residuals(f"{out_dir}/residuals.txt")
    print(f"meas_ref: {writer.count} calls, {count} residuals")


if __name__ == "__main__":
    main()
