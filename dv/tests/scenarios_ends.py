import copy
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "model"))
import ovf_model as om  # noqa: E402
import scenarios as sc  # noqa: E402
from scenarios import ScenarioError, World, predicted, sort_dets  # noqa: E402

# Builds at the ends of the parameter ranges, by testbench variant name
BUILDS = {
    "min": om.Config(clients=1, tracks=64, detections=256),
    "mixed": om.Config(clients=4, tracks=64, detections=256),
    "odd": om.Config(clients=3, tracks=100, detections=300),
    "default": om.Config(),
}
LANES = 8
SIZES_MASK = 0x0000FF0F
SHORT_RANGE = 0.5         # below the default R_MIN
NEAR_CLUTTER = (6.0, 50.0)
FAR_CLUTTER = (115.0, 195.0)


# SCENE
class EndScene(sc.Scene):
    def __init__(self, name, seed, variant, latency=(0, 40), stall=20):
        super().__init__(name, seed, latency, stall, BUILDS[variant])
        self.variant = variant
        self.check_sizes()

    def read(self, addr, value, mask=0xFFFFFFFF):
        self.cmds.append(f"apb_read 0x{addr:04x} 0x{value:08x} 0x{mask:08x}")

    def check_sizes(self):
        """The testbench overrides must reach the block's configuration."""
        cfg = self.cfg
        self.comment(f"{cfg.clients} clients, {cfg.tracks} tracks, {cfg.detections} detections")
        self.read(om.REG_SIZES, (LANES << 8) | cfg.clients, SIZES_MASK)
        self.read(om.REG_SIZES2, cfg.tracks | (cfg.detections << 16))
        for c, part in enumerate(self.model.active):
            self.read(om.REG_ACTIVE_BASE + om.REG_PART_STRIDE * c, part.first)
            self.read(om.REG_ACTIVE_BASE + om.REG_PART_STRIDE * c + 4, part.last)

    def _robust(self, res):
        # Leave out pairs that no gate move can admit, which keeps long
        # lists fast and changes no decision.
        near = copy.copy(res)
        near.tested = [p for p in res.tested if p.d2 * (1 - sc.GATE_MARGIN) <= res.gamma]
        return super()._robust(near)

    def expectation(self, mem_path):
        exp = super().expectation(mem_path)
        exp["variant"] = self.variant
        return exp


# STIMULUS
def grid_world(count, r_lo, r_hi, az_lim, rng, speed=2.0):
    """Targets on a range and azimuth grid, far enough apart that no gate
    holds two of them."""
    cols = 4 if count >= 16 else 2
    rows = -(-count // cols)
    w = World()
    for k in range(count):
        r = r_lo + (r_hi - r_lo) * (k // cols) / max(rows - 1, 1)
        az = -az_lim + 2 * az_lim * (k % cols + 0.5) / cols
        w.add_target(r + rng.uniform(-0.3, 0.3), az + rng.uniform(-0.03, 0.03),
                     speed=rng.uniform(0, speed), course=rng.uniform(-math.pi, math.pi))
    return w


def clutter_dets(rng, count, r_lim, az_lim=1.2):
    return [(rng.uniform(*r_lim), rng.uniform(-az_lim, az_lim), rng.uniform(-10, 10))
            for _ in range(count)]


def full_scan(world, total, clutter_range, sigma=(0.05, 0.005, 0.1), short=0):
    """Every visible target plus clutter away from the targets, total
    detections. The first short of them lie below R_MIN and are rejected."""
    def draw(rng):
        dets = world.scan(rng, sigma=sigma)
        dets += [(SHORT_RANGE, rng.uniform(-1, 1), 0.0) for _ in range(short)]
        dets += clutter_dets(rng, total - len(dets), clutter_range)
        return sort_dets(dets)
    return draw


def run_full(s, c, world, frames, total, clutter_range, dt=0.1, cap=None, short=0):
    results = []
    for _ in range(frames):
        ego = world.step(dt)
        results.append(s.frame(c, full_scan(world, total, clutter_range, short=short), dt=dt,
                               ego=ego, cap=cap, retries=40))
    return results


def expect(cond, text):
    if not cond:
        raise ScenarioError(text)


# WINDOWS OF THE ODD BUILD
EDGE_RANGE = 0.6          # range residual of a passing detection, in window widths
PASS_EXTRA = 0.1          # distance of a passing detection above its range term, in GAMMA
FAIL_D2 = (2.5, 5.0)      # distances of the failing detections, in GAMMA
FILL_GAP = 0.2            # clearance of filler detections from a window, in widths
BELOW_GAP = (0.1, 0.02)   # band of the detections just below a window, in widths


def window_det(h, S, y_range, d2):
    """Detection with the given range residual and squared distance. The
    other residuals start at their conditional mean and the radial velocity
    takes the rest of the distance."""
    base = y_range * S[:, 0] / S[0, 0]
    step = np.array([0.0, 0.0, math.sqrt(S[2, 2])])
    inv = np.linalg.inv(S)
    a, b, c = step @ inv @ step, 2 * base @ inv @ step, base @ inv @ base - d2
    t = (-b + math.sqrt(b * b - 4 * a * c)) / (2 * a)
    y = base + t * step
    return tuple(float(v) for v in h + y)


def window_dets(h, S, gamma, width, count, passing, rng):
    """count detections inside the range window, in range order. Only the
    first or the last one passes the gate."""
    inner = np.sort(rng.uniform(-0.5, 0.5, count - 1)) * width
    ranges = list(inner)
    if passing == "first":
        ranges.insert(0, -EDGE_RANGE * width)
    else:
        ranges.append(EDGE_RANGE * width)
    edge = 0 if passing == "first" else count - 1
    dets = []
    for k, y_range in enumerate(ranges):
        d2 = ((y_range / width) ** 2 + PASS_EXTRA) * gamma if k == edge \
            else rng.uniform(*FAIL_D2) * gamma
        dets.append(window_det(h, S, y_range, d2))
    return dets


def filler(lo, hi, count, rng):
    ranges = np.linspace(lo, hi, count + 2)[1:-1]
    return [(float(r), rng.uniform(-1.3, 1.3), rng.uniform(-5, 5)) for r in ranges]


def window_list(s, c, dt, total, plan, rng):
    """A list of total detections that puts the window of each track of the
    client at a given list position. plan holds per track in slot order
    (start, below, inside, passing): the list index of the first detection
    inside the window, how many detections lie just below it, how many lie
    inside and which of them passes. The rest lie between the windows."""
    gamma = om.f32(s.model.params[c][4])
    dets = []
    last = 2.0
    for slot, (start, below, inside, passing) in zip(sorted(s.model.tracks[c].tracks), plan):
        h, S = predicted(s, c, slot, dt)
        width = math.sqrt(gamma * S[0, 0])
        lo = h[0] - width
        dets += filler(last, lo - FILL_GAP * width, start - below - len(dets), rng)
        band = np.linspace(lo - BELOW_GAP[0] * width, lo - BELOW_GAP[1] * width, below)
        dets += [(float(r), h[1] + 0.6, 0.0) for r in band]
        if inside:
            dets += window_dets(h, S, gamma, width, inside, passing, rng)
        last = h[0] + (1 + FILL_GAP) * width
    dets += filler(last, 199.0, total - len(dets), rng)
    if sort_dets(dets) != dets or len(dets) != total:
        raise ScenarioError(f"{s.name}: list out of order or not {total} long")
    return dets


# SCENARIOS
SCENARIOS = {}


def scenario(fn):
    SCENARIOS[fn.__name__] = fn
    return fn


@scenario
def ends_min_full():
    """One client fills all 64 slots from a list of 256 detections, keeps
    them full while clutter births are dropped, and refills slots freed by
    lost targets."""
    s = EndScene("ends_min_full", 501, "min")
    cfg = s.cfg
    rng = np.random.default_rng(502)
    s.setup_client(0)
    w = grid_world(cfg.tracks, 12.0, 100.0, 1.0, rng)
    clutter = FAR_CLUTTER

    s.comment("a full list: 64 births, 192 dropped")
    res = run_full(s, 0, w, 1, cfg.detections, clutter)[0]
    expect(res.births == cfg.tracks and res.dropped == cfg.detections - cfg.tracks,
           f"ends_min_full: births {res.births}, dropped {res.dropped}")

    s.comment("full partition: every target associated, every clutter birth dropped")
    for res in run_full(s, 0, w, 2, cfg.detections, clutter):
        expect(len(res.matches) == cfg.tracks and res.births == 0
               and res.dropped == cfg.detections - cfg.tracks,
               f"ends_min_full: {len(res.matches)} matches, {res.dropped} dropped")

    s.comment("eight targets vanish until their tracks are deleted and reborn from clutter")
    for t in w.targets[::8]:
        t["visible"] = False
    lost = run_full(s, 0, w, 3, cfg.detections, clutter)
    expect(lost[-1].births == 8, f"ends_min_full: {lost[-1].births} births into freed slots")
    for t in w.targets:
        t["visible"] = True

    s.comment("output overflow and the size limits of DET_COUNT and OUT_CAP")
    res = run_full(s, 0, w, 1, cfg.detections, clutter, cap=cfg.tracks // 2)[0]
    expect(res.flags & om.FLAG_OUT_OVERFLOW, "ends_min_full: no overflow")
    ego = w.step(0.1)
    for kw in (dict(det_count=cfg.detections + 1), dict(cap=cfg.tracks + 1)):
        res = s.frame(0, full_scan(w, cfg.detections, clutter), ego=ego, margins=False, **kw)
        expect(res.status == om.STATUS_DESC_ERROR, f"ends_min_full: {kw} accepted")
    run_full(s, 0, w, 1, cfg.detections, clutter, cap=cfg.tracks)
    return s


@scenario
def ends_mixed_full():
    """Four clients of 16 slots each run at once in their own windows, with
    their own parameters. Every client fills its partition and drops
    births, and client 0 and 3 read lists of 256 detections."""
    s = EndScene("ends_mixed_full", 511, "mixed")
    cfg = s.cfg
    rng = np.random.default_rng(512)
    share = cfg.tracks // cfg.clients
    params = {0: None, 1: dict(gamma=12.0), 2: dict(mnk=0x333, var_azimuth=2e-4),
              3: dict(q=0.5, p0_vel=16.0)}
    totals = {0: cfg.detections, 1: 64, 2: 24, 3: cfg.detections}
    worlds = {}
    for c in range(cfg.clients):
        s.setup_client(c, params=params[c])
        worlds[c] = grid_world(share, 15.0 + 3 * c, 100.0, 0.9, rng)
    clutter = FAR_CLUTTER

    s.comment("SLOT RANGE LIMIT: TRACK_LAST of 64 is refused")
    s.disable(3)
    s.stage(3, 48, cfg.tracks, *sc.window(3))
    expect(s.write(om.REG_COMMIT, 3), "ends_mixed_full: TRACK_LAST 64 accepted")
    s.stage(3, 48, cfg.tracks - 1, *sc.window(3))
    expect(not s.write(om.REG_COMMIT, 3), "ends_mixed_full: commit of client 3 refused")
    s.write(sc.client_reg(3, om.REG_CTRL), sc.CTRL_ENABLE)

    s.comment("every client fills its 16 slots")
    for k in range(4):
        for c in range(cfg.clients):
            res = run_full(s, c, worlds[c], 1, totals[c], clutter)[0]
            if k == 0:
                expect(res.births == share and res.dropped == totals[c] - share,
                       f"ends_mixed_full: client {c} births {res.births}")
            else:
                expect(len(res.matches) == share and res.dropped == totals[c] - share,
                       f"ends_mixed_full: client {c} frame {k}: {len(res.matches)} matches")

    s.comment("targets of client 1 and 2 vanish; freed slots are refilled")
    for c in (1, 2):
        for t in worlds[c].targets[::4]:
            t["visible"] = False
    for k in range(3):
        for c in range(cfg.clients):
            run_full(s, c, worlds[c], 1, totals[c], clutter)
    return s


@scenario
def ends_min_far():
    """Targets behind 190 near detections, so that their list indices reach
    255, with two rejected detections in every list."""
    s = EndScene("ends_min_far", 521, "min")
    cfg = s.cfg
    rng = np.random.default_rng(522)
    s.setup_client(0, params=dict(mnk=0x222))
    w = grid_world(cfg.tracks, 60.0, 190.0, 1.1, rng, speed=4.0)
    s.comment("births of every target from a list of targets only")
    res = run_full(s, 0, w, 1, cfg.tracks, NEAR_CLUTTER)[0]
    expect(res.births == cfg.tracks, f"ends_min_far: births {res.births}")
    s.comment("near clutter ahead of the targets, every birth dropped")
    for res in run_full(s, 0, w, 4, cfg.detections, NEAR_CLUTTER, short=2):
        top = max(p.index for p in res.matches.values())
        expect(len(res.matches) == cfg.tracks and res.rejected == 2
               and top == cfg.detections - 1 and res.dropped == cfg.detections - 2 - cfg.tracks,
               f"ends_min_far: {len(res.matches)} matches, highest index {top}")
    return s


@scenario
def ends_mixed_far():
    """Every client of the mixed build reads lists of 256 detections whose
    targets come last, at the same time."""
    s = EndScene("ends_mixed_far", 531, "mixed", latency=(10, 60), stall=25)
    cfg = s.cfg
    rng = np.random.default_rng(532)
    share = cfg.tracks // cfg.clients
    worlds = {}
    for c in range(cfg.clients):
        s.setup_client(c, params=dict(mnk=0x222))
        worlds[c] = grid_world(share, 70.0 + 5 * c, 180.0, 1.0, rng, speed=3.0)
    for c in range(cfg.clients):
        run_full(s, c, worlds[c], 1, share, NEAR_CLUTTER)
    for k in range(3):
        for c in range(cfg.clients):
            res = run_full(s, c, worlds[c], 1, cfg.detections, NEAR_CLUTTER, short=c)[0]
            top = max(p.index for p in res.matches.values())
            expect(len(res.matches) == share and top == cfg.detections - 1,
                   f"ends_mixed_far: client {c}: {len(res.matches)} matches, index {top}")
    return s


@scenario
def bound_load():
    """Four clients of two slots each read lists of 1,024 detections over
    a fast bus, so that the list reads, not the steps, set the frame time."""
    s = EndScene("bound_load", 541, "default", latency=(0, 2), stall=0)
    cfg = s.cfg
    rng = np.random.default_rng(542)
    share = cfg.tracks // cfg.clients
    worlds = {}
    for c in range(cfg.clients):
        s.setup_client(c, first=c * share, last=c * share + 1)
        worlds[c] = grid_world(2, 150.0, 190.0, 0.5, rng)
    for k in range(4):
        for c in range(cfg.clients):
            run_full(s, c, worlds[c], 1, cfg.detections, NEAR_CLUTTER)
    return s


@scenario
def gl_min_short():
    """Three births, then a frame with a hit on each of the three tracks
    and one birth. Short enough for a gate-level run."""
    s = EndScene("gl_min_short", 551, "min", latency=(0, 6), stall=10)
    rng = np.random.default_rng(552)
    s.setup_client(0)
    w = grid_world(4, 20.0, 60.0, 0.8, rng)
    w.targets[3]["visible"] = False
    res = run_full(s, 0, w, 1, 3, FAR_CLUTTER)[0]
    expect(res.births == 3, f"gl_min_short: births {res.births}")
    w.targets[3]["visible"] = True
    res = run_full(s, 0, w, 1, 4, FAR_CLUTTER)[0]
    expect(len(res.matches) == 3 and res.births == 1,
           f"gl_min_short: {len(res.matches)} matches, {res.births} births")
    return s


@scenario
def ends_odd_full():
    """Three clients in the build of 100 tracks and 300 detections, each
    filling its partition of 33 slots. Client 0 reads lists of exactly 300
    with its targets last, client 1 with its targets first, and client 2 a
    list of 289. A list one longer than the buffer is refused, and so is
    an access to the page of client 3."""
    s = EndScene("ends_odd_full", 561, "odd")
    cfg = s.cfg
    rng = np.random.default_rng(562)
    shares = [p.last - p.first + 1 for p in s.model.active]
    worlds = {0: grid_world(shares[0], 60.0, 190.0, 1.1, rng, speed=3.0),
              1: grid_world(shares[1], 12.0, 50.0, 1.0, rng),
              2: grid_world(shares[2], 70.0, 185.0, 1.0, rng, speed=3.0)}
    clutter = {0: NEAR_CLUTTER, 1: (80.0, 195.0), 2: NEAR_CLUTTER}
    for c in range(cfg.clients):
        s.setup_client(c, params=dict(mnk=0x222))

    s.comment("the page of client 3 is not built")
    expect(s.write(sc.client_reg(3, om.REG_CTRL), sc.CTRL_ENABLE),
           "ends_odd_full: write to the page of client 3 accepted")
    s.cmds.append(f"apb_read 0x{sc.client_reg(3, om.REG_STATUS):04x} 0x00000000 0x00000000 1")

    s.comment("births: targets only for client 0 and 2, a full list for client 1")
    for c, total in ((0, shares[0]), (1, cfg.detections), (2, shares[2])):
        res = run_full(s, c, worlds[c], 1, total, clutter[c])[0]
        expect(res.births == shares[c] and res.dropped == total - shares[c],
               f"ends_odd_full: client {c}: {res.births} births, {res.dropped} dropped")

    s.comment("full lists, the targets of client 0 and 2 at the end of the list")
    for c, total in ((0, cfg.detections), (1, cfg.detections), (2, cfg.detections - 11)):
        res = run_full(s, c, worlds[c], 1, total, clutter[c])[0]
        indices = [p.index for p in res.matches.values()]
        got, want = (min(indices), 0) if c == 1 else (max(indices), total - 1)
        expect(len(res.matches) == shares[c] and got == want
               and res.dropped == total - shares[c],
               f"ends_odd_full: client {c}: {len(res.matches)} matches, index {got}")

    s.comment("DET_COUNT of 301 is refused and changes no track")
    ego = worlds[0].step(0.1)
    res = s.frame(0, full_scan(worlds[0], cfg.detections, clutter[0]), ego=ego,
                  det_count=cfg.detections + 1, margins=False)
    expect(res.status == om.STATUS_DESC_ERROR, "ends_odd_full: DET_COUNT 301 accepted")
    res = run_full(s, 0, worlds[0], 1, cfg.detections, clutter[0], dt=0.2)[0]
    expect(len(res.matches) == shares[0], f"ends_odd_full: {len(res.matches)} matches after")
    return s


# List length and, per track, (start, below, inside, passing) of its window
ODD_WINDOW_FRAMES = (
    (300, ((0, 0, 10, "first"), (150, 0, 20, "first"), (270, 0, 18, "last"),
           (289, 1, 11, "last"))),
    (300, ((0, 0, 10, "last"), (150, 3, 20, "last"), (270, 2, 18, "first"),
           (288, 0, 12, "first"))),
    (289, ((0, 0, 10, "first"), (160, 1, 20, "first"), (270, 0, 18, "last"),
           (288, 0, 1, "first"))),
    (299, ((0, 0, 10, "last"), (140, 0, 20, "last"), (256, 0, 32, "first"),
           (296, 8, 3, "last"))),
    (288, ((0, 0, 10, "first"), (150, 0, 20, "first"), (270, 0, 18, "last"),
           (288, 0, 0, None))),
    (300, ((0, 0, 10, "first"), (150, 0, 20, "first"), (258, 2, 30, "last"),
           (289, 1, 11, "first"))),
)


@scenario
def ends_odd_windows():
    """Four tracks of client 1 in the build of 300 detections, each window
    placed at a list position: at the start of the list, across a fence,
    ending at detection 287, and in the last, partial block of 288 to 299,
    ending at the last detection of the list. Only the first or the last
    detection of a window passes the gate, so a scan that starts late or
    stops early loses the match. The partition holds the four tracks only,
    so every other birth is dropped."""
    s = EndScene("ends_odd_windows", 571, "odd")
    rng = np.random.default_rng(572)
    c = 1
    first = s.model.active[c].first
    s.setup_client(c, first=first, last=first + 3)
    dt = 0.1
    targets = [(15.0, -0.6, 0.0), (60.0, -0.2, 0.0), (110.0, 0.2, 0.0), (170.0, 0.6, 0.0)]
    res = s.frame(c, sort_dets(targets), dt=dt)
    expect(res.births == 4, f"ends_odd_windows: {res.births} births")
    for k, (total, plan) in enumerate(ODD_WINDOW_FRAMES):
        s.comment(f"list of {total}, windows at " + ", ".join(
            f"{start}+{inside}" for start, _, inside, _ in plan))
        dets = window_list(s, c, dt, total, plan, rng)
        res = s.frame(c, dets, dt=dt)
        want = {}
        for slot, (start, _, inside, passing) in zip(sorted(s.model.tracks[c].tracks), plan):
            if inside:
                want[slot] = start if passing == "first" else start + inside - 1
        got = {slot: p.index for slot, p in res.matches.items()}
        expect(got == want and res.dropped == total - len(want),
               f"ends_odd_windows: frame {k}: matches {got}, wanted {want}")
    return s


@scenario
def ends_odd_births():
    """Births from the last, partial block of the build of 300 detections.
    The detections ahead of it lie below R_MIN and are rejected, so the
    stored detections of 288 to 299, or 290 to 299, are the only birth
    candidates. The second list goes to the other buffer."""
    s = EndScene("ends_odd_births", 581, "odd")
    cfg = s.cfg
    rng = np.random.default_rng(582)
    c = 2
    s.setup_client(c)
    for valid, span in ((12, (20.0, 90.0)), (10, (110.0, 190.0))):
        short = cfg.detections - valid
        w = grid_world(valid, *span, 1.0, rng)
        s.comment(f"{short} detections below R_MIN, then {valid} targets")
        res = s.frame(c, lambda r: [(SHORT_RANGE, r.uniform(-1, 1), 0.0)] * short
                      + w.scan(r, sigma=(0.05, 0.005, 0.1)), retries=20)
        born = sorted(p.index for p in res.matches.values())
        expect(res.births == valid and res.rejected == short and not born,
               f"ends_odd_births: {res.births} births, {res.rejected} rejected")
    return s


# ENTRY
def main(argv):
    import argparse
    ap = argparse.ArgumentParser(description="Write the scenarios of the parameter ends.")
    ap.add_argument("--out", default="build/ends/scenarios")
    ap.add_argument("names", nargs="*")
    args = ap.parse_args(argv)
    for name, cmd, scene in sc.build(args.names or list(SCENARIOS), args.out, SCENARIOS):
        frames = sum(len(scene.model.frame_results(c)) for c in range(scene.cfg.clients))
        print(f"{name} ({scene.variant}): {frames} frames, closest gate margin "
              f"{scene.min_margin:.3f}, float32 drift {scene.max_drift * 1000:.3f} mm")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
