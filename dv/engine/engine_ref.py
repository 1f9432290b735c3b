#!/usr/bin/env python3
"""Stimulus and float64 reference values for the engine testbench."""
import argparse
import math
import struct

import numpy as np

SEED = 20240611
RTOL = 2e-5
F32_PI = struct.unpack(">f", bytes.fromhex("40490fdb"))[0]
KIND = {"SETUP": 0, "PREDICT": 1, "GATE": 2, "ASSOC": 3, "UPDATE": 4, "BIRTH": 5}


def f32(x):
    return float(np.float32(x))


def bits(x):
    return struct.unpack(">I", struct.pack(">f", f32(x)))[0]


def hex64(x):
    return struct.unpack(">Q", struct.pack(">d", float(x)))[0]


def cov_word(i, j):
    i, j = min(i, j), max(i, j)
    return 10 + i * 6 - i * (i - 1) // 2 + (j - i)


class Frame:
    def __init__(self, dt, psi, tx, ty, ex, ey, q, gamma, var, p0, r_min):
        self.dt, self.cos, self.sin = f32(dt), f32(math.cos(psi)), f32(math.sin(psi))
        self.tx, self.ty, self.ex, self.ey = f32(tx), f32(ty), f32(ex), f32(ey)
        self.q, self.gamma = f32(q), f32(gamma)
        self.var = [f32(v) for v in var]
        self.p0 = [f32(v) for v in p0]
        self.r_min = f32(r_min)

    def words(self):
        return [self.dt, self.cos, self.sin, self.tx, self.ty, self.ex, self.ey, self.q,
                self.gamma, *self.var, *self.p0, self.r_min]

    def transition(self):
        dt = self.dt
        f = np.array([[1, dt, dt * dt / 2], [0, 1, dt], [0, 0, 1]])
        r = np.array([[self.cos, -self.sin], [self.sin, self.cos]])
        return np.kron(r, f)

    def noise(self):
        dt, q = self.dt, self.q
        block = q * np.array([[dt**5 / 20, dt**4 / 8, dt**3 / 6],
                              [dt**4 / 8, dt**3 / 3, dt**2 / 2],
                              [dt**3 / 6, dt**2 / 2, dt]])
        return np.kron(np.eye(2), block)


def model(x, frame):
    px, vx, py, vy = x[0], x[1], x[3], x[4]
    r = math.hypot(px, py)
    az = math.atan2(py, px)
    rvx, rvy = vx - frame.ex, vy - frame.ey
    vr = (px * rvx + py * rvy) / r
    jac = [px / r, py / r, -py / r**2, px / r**2,
           (rvx - vr * px / r) / r, (rvy - vr * py / r) / r]
    return r, az, vr, 1 / r, jac


def h_matrix(jac):
    h = np.zeros((3, 6))
    h[0, 0], h[0, 3] = jac[0], jac[1]
    h[1, 0], h[1, 3] = jac[2], jac[3]
    h[2, 0], h[2, 1], h[2, 3], h[2, 4] = jac[4], jac[0], jac[5], jac[1]
    return h


def random_track(rng, r_lo=10.0, r_hi=150.0):
    r, az = rng.uniform(r_lo, r_hi), rng.uniform(-1.2, 1.2)
    x = np.array([r * math.cos(az), rng.normal(0, 5), rng.normal(0, 1),
                  r * math.sin(az), rng.normal(0, 5), rng.normal(0, 1)])
    a = rng.normal(size=(6, 6)) * np.array([1.0, 2.0, 1.0, 1.0, 2.0, 1.0])
    p = a @ a.T / 6 + np.diag([0.5, 2.0, 1.0, 0.5, 2.0, 1.0])
    x = np.array([f32(v) for v in x])
    p = np.array([[f32(p[min(i, j), max(i, j)]) for j in range(6)] for i in range(6)])
    return x, p


class Bench:
    def __init__(self):
        self.lines = []
        self.checks = 0

    def emit(self, *items):
        self.lines.append(" ".join(str(i) for i in items))

    def ctx(self, client, frame):
        self.emit("ctx", client, *(f"{bits(w):08x}" for w in frame.words()))

    def word(self, client, slot, word, value, raw=False):
        self.emit("mem", client, slot, word, f"{value if raw else bits(value):08x}")

    def record(self, client, slot, x, p):
        for k in range(6):
            self.word(client, slot, 4 + k, x[k])
        for i in range(6):
            for j in range(i, 6):
                self.word(client, slot, cov_word(i, j), p[i, j])
        self.word(client, slot, 31, 0.0)

    def step(self, kind, client, slot, det=0, matched=0, npd=0, below=0):
        self.emit("step", KIND[kind], client, slot, det, matched, npd, below)

    def check(self, what, client, slot, word, value, scale):
        tol = RTOL * (abs(value) + scale)
        self.emit("chk", what, client, slot, word, f"{hex64(value):016x}", f"{hex64(tol):016x}")
        self.checks += 1

    def exact(self, client, slot, word, value):
        self.emit("chkw", client, slot, word, f"{value:08x}")
        self.checks += 1

    def check_record(self, client, slot, x, p):
        sd = np.sqrt(np.abs(np.diag(p)))
        for k in range(6):
            self.check(0, client, slot, 4 + k, x[k], sd[k] + 1e-3)
        for i in range(6):
            for j in range(i, 6):
                self.check(0, client, slot, cov_word(i, j), p[i, j], sd[i] * sd[j])
        self.exact(client, slot, 31, 0)


def setup_expect(bench, client, frame):
    a = frame.transition()
    qm = frame.noise()
    terms = {}
    for ra in range(2):
        for rb in range(2):
            for d in range(3):
                terms[(ra * 2 + rb) * 3 + d] = a[3 * ra, 3 * rb + d]
    qidx = [(0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2)]
    for n, (i, j) in enumerate(qidx):
        terms[12 + n] = qm[i, j]
    terms.update({18: frame.dt, 19: frame.dt**2 / 2, 20: frame.tx, 21: frame.ty,
                  22: frame.ex, 23: frame.ey, 24: math.sqrt(frame.gamma)})
    for idx, value in terms.items():
        bench.check(1, client, 0, idx, value, 1e-30)


def predict_expect(bench, client, slot, frame, x, p, check=True):
    a = frame.transition()
    xp = a @ x + np.array([frame.tx, 0, 0, frame.ty, 0, 0])
    pp = a @ p @ a.T + frame.noise()
    r, az, vr, inv_r, jac = model(xp, frame)
    h = h_matrix(jac)
    s = h @ pp @ h.T + np.diag(frame.var)
    npd = not np.all(np.linalg.eigvalsh(s) > 0)
    below = r < frame.r_min
    flags = int(npd) | (int(below) << 1)
    bench.emit("chkrsp", int(npd), int(below))
    bench.checks += 1
    bench.exact(client, slot, 50, flags)
    if npd or not check:
        return
    bench.check_record(client, slot, xp, pp)
    l = np.linalg.cholesky(s)
    scratch = {32: (r, r), 33: (az, 1.0), 34: (vr, abs(vr) + 1), 35: (inv_r, inv_r)}
    for k in range(6):
        scratch[36 + k] = (jac[k], max(abs(v) for v in jac))
    scratch.update({42: (l[1, 0], l[1, 1]), 43: (l[2, 0], l[2, 2]), 44: (l[2, 1], l[2, 2]),
                    45: (1 / l[0, 0], 1 / l[0, 0]), 46: (1 / l[1, 1], 1 / l[1, 1]),
                    47: (1 / l[2, 2], 1 / l[2, 2])})
    minv = np.linalg.inv(l)
    scratch.update({56: (minv[1, 0], abs(minv[1, 0]) + minv[1, 1]),
                    57: (minv[2, 0], abs(minv[2, 0]) + minv[2, 2]),
                    58: (minv[2, 1], abs(minv[2, 1]) + minv[2, 2])})
    w = math.sqrt(frame.gamma) * l[0, 0]
    scratch.update({48: (r - w, r), 49: (r + w, r)})
    for word, (value, scale) in scratch.items():
        bench.check(0, client, slot, word, value, 10 * scale)


def predicted_track(frame, x, p):
    """Predicted record and scratch rounded to binary32, as UPDATE and GATE read them."""
    a = frame.transition()
    xp = np.array([f32(v) for v in a @ x + np.array([frame.tx, 0, 0, frame.ty, 0, 0])])
    pp = a @ p @ a.T + frame.noise()
    pp = np.array([[f32(pp[min(i, j), max(i, j)]) for j in range(6)] for i in range(6)])
    r, az, vr, inv_r, jac = model(xp, frame)
    jac = [f32(v) for v in jac]
    h = h_matrix(jac)
    s = h @ pp @ h.T + np.diag(frame.var)
    l = np.linalg.cholesky(s)
    fac = [f32(l[1, 0]), f32(l[2, 0]), f32(l[2, 1]),
           f32(1 / l[0, 0]), f32(1 / l[1, 1]), f32(1 / l[2, 2])]
    return xp, pp, (f32(r), f32(az), f32(vr), f32(inv_r)), jac, fac


def write_scratch(bench, client, slot, meas, jac, fac):
    for k, v in enumerate(meas):
        bench.word(client, slot, 32 + k, v)
    for k, v in enumerate(jac):
        bench.word(client, slot, 36 + k, v)
    for k, v in enumerate(fac):
        bench.word(client, slot, 42 + k, v)
    minv = np.linalg.inv(factor_matrix(fac))
    for k, (i, j) in enumerate(((1, 0), (2, 0), (2, 1))):
        bench.word(client, slot, 56 + k, minv[i, j])


def factor_matrix(fac):
    l21, l31, l32, i11, i22, i33 = fac
    return np.array([[1 / i11, 0, 0], [l21, 1 / i22, 0], [l31, l32, 1 / i33]])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    bench = Bench()

    frames = [
        Frame(0.1, 0.02, -1.0, 0.05, 10.0, 0.5, 0.5, 11.34, [0.25, 1e-4, 0.04], [4.0, 25.0, 9.0], 1.0),
        Frame(0.05, -0.013, 0.3, -0.2, -2.0, 1.5, 2.0, 9.21, [0.5, 4e-4, 0.09], [9.0, 16.0, 4.0], 2.0),
    ]
    for c, frame in enumerate(frames):
        bench.ctx(c, frame)

    # SETUP
    for c, frame in enumerate(frames):
        bench.step("SETUP", c, 0)
        setup_expect(bench, c, frame)

    # PREDICT, ordinary tracks of both clients
    for n in range(8):
        c, slot = n % 2, n
        x, p = random_track(rng)
        bench.record(c, slot, x, p)
        bench.step("PREDICT", c, slot)
        predict_expect(bench, c, slot, frames[c], x, p)

    # PREDICT below minimum range and not positive definite
    x, p = random_track(rng)
    x[0], x[3] = f32(0.3), f32(0.2)
    bench.record(0, 8, x, p)
    bench.step("PREDICT", 0, 8)
    predict_expect(bench, 0, 8, frames[0], x, p)
    x, p = random_track(rng)
    p = -p
    bench.record(0, 9, x, p)
    bench.step("PREDICT", 0, 9)
    predict_expect(bench, 0, 9, frames[0], x, p)

    # GATE, 21 candidates, an empty step, then 32 candidates and ASSOC
    x, p = random_track(rng)
    xp, pp, meas, jac, fac = predicted_track(frames[1], x, p)
    write_scratch(bench, 1, 10, meas, jac, fac)
    linv = np.linalg.inv(factor_matrix(fac))
    for counts in ((8, 8, 5), (), (8, 8, 8, 8)):
        for n, count in enumerate(counts):
            mask = (1 << count) - 1
            last = int(n == len(counts) - 1)
            ys = [[f32(rng.normal(0, 0.7)), f32(rng.normal(0, 0.01)), f32(rng.normal(0, 0.3))]
                  for _ in range(count)]
            bench.emit("batch", mask, last, *(f"{bits(v):08x}" for y in ys for v in y))
            for lane, y in enumerate(ys):
                d2 = float(np.sum((linv @ np.array(y)) ** 2))
                bench.emit("chkdist", lane, f"{hex64(d2):016x}", f"{hex64(RTOL * (d2 + 1e-3)):016x}")
                bench.checks += 1
        more, rescan = int(len(counts) == 3), int(len(counts) != 0)
        bench.emit("grsp", 0, 0, more, rescan, 0)
        bench.step("GATE", 1, 10)
        bench.emit("chkgate", more, rescan)
        bench.checks += 1
    bench.emit("grsp", 0, 0, 0, 0, 64)
    bench.step("ASSOC", 1, 10)
    bench.emit("chkassoc", 64)
    bench.checks += 1

    # UPDATE with a match
    for n, c in enumerate((0, 1, 0)):
        slot = 11 + n
        frame = frames[c]
        x, p = random_track(rng)
        xp, pp, meas, jac, fac = predicted_track(frame, x, p)
        bench.record(c, slot, xp, pp)
        write_scratch(bench, c, slot, meas, jac, fac)
        y = np.array([f32(rng.normal(0, 0.5)), f32(rng.normal(0, 0.01)), f32(rng.normal(0, 0.2))])
        bench.emit("batch", 255, 1, *(f"{bits(v):08x}" for _ in range(8) for v in y))
        bench.emit("grsp", 40 + n, f"{bits(1.5 + n):08x}", 0, 0, 0)
        bench.step("UPDATE", c, slot, 0, 1)
        h = h_matrix(jac)
        lm = factor_matrix(fac)
        s = lm @ lm.T
        k = pp @ h.T @ np.linalg.inv(s)
        xn = xp + k @ y
        rm = np.diag(frame.var)
        ikh = np.eye(6) - k @ h
        pn = ikh @ pp @ ikh.T + k @ rm @ k.T
        bench.check_record(c, slot, xn, pn)
        bench.emit("chkfin", 0, 1, 40 + n)
        bench.checks += 1

    # UPDATE without a match leaves the record alone
    x, p = random_track(rng)
    bench.record(0, 14, x, p)
    bench.step("UPDATE", 0, 14, 0, 0)
    bench.check_record(0, 14, x, p)
    bench.emit("chkfin", 0, 0, 0)
    bench.checks += 1

    # BIRTH
    for n, c in enumerate((0, 1)):
        frame = frames[c]
        rng_r, az, dop = f32(rng.uniform(5, 100)), f32(rng.uniform(-1.5, 1.5)), f32(rng.normal(0, 4))
        bench.emit("birth", f"{bits(rng_r):08x}", f"{bits(az):08x}", f"{bits(dop):08x}", 7 + n)
        bench.step("BIRTH", c, 15, 3)
        ca, sa = math.cos(az), math.sin(az)
        v = dop + frame.ex * ca + frame.ey * sa
        xb = np.array([rng_r * ca, v * ca, 0, rng_r * sa, v * sa, 0])
        pb = np.diag([frame.p0[0], frame.p0[1], frame.p0[2]] * 2)
        bench.check_record(c, 15, xb, pb)
        bench.emit("chkfin", 1, 0, 7 + n)
        bench.checks += 1

    bench.emit("finish", bench.checks)
    with open(args.out, "w") as out:
        out.write("\n".join(bench.lines) + "\n")


if __name__ == "__main__":
    main()
